# Number formats

import math

FLT_W = 27
EXP_W = 8
FRAC_W = 18
BIAS = 127
EXP_MAX = (1 << EXP_W) - 1
FRAC_MASK = (1 << FRAC_W) - 1
HIDDEN = 1 << FRAC_W
SIGN_BIT = FLT_W - 1
FLT_MASK = (1 << FLT_W) - 1

ZERO = 0
ONE = BIAS << FRAC_W


def pack(sign, exponent, fraction):
    if exponent == 0:
        return 0
    return (sign << SIGN_BIT) | (exponent << FRAC_W) | fraction


def unpack(word):
    return (word >> SIGN_BIT) & 1, (word >> FRAC_W) & EXP_MAX, word & FRAC_MASK


def significand(word):
    _, exponent, fraction = unpack(word)
    return 0 if exponent == 0 else HIDDEN | fraction


def is_zero(word):
    return unpack(word)[1] == 0


def rne_shift(magnitude, shift):
    """Shift a magnitude right, rounding to nearest, ties to even."""
    if shift <= 0:
        return magnitude << -shift
    quotient = magnitude >> shift
    remainder = magnitude - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def round_half_up_shift(magnitude, shift):
    if shift <= 0:
        return magnitude << -shift
    return (magnitude + (1 << (shift - 1))) >> shift


def from_significand(sign, significand_value, exponent):
    """Build a word from an exact 19-bit significand, flushing or saturating."""
    if significand_value == 0 or exponent < 1:
        return 0
    if exponent > EXP_MAX:
        return pack(sign, EXP_MAX, FRAC_MASK)
    return pack(sign, exponent, significand_value - HIDDEN)


def to_float(word):
    sign, exponent, fraction = unpack(word)
    if exponent == 0:
        return 0.0
    value = math.ldexp(HIDDEN | fraction, exponent - BIAS - FRAC_W)
    return -value if sign else value


def from_float(value):
    """Round a float to the internal format (nearest even, flush below, saturate above)."""
    value = float(value)
    if math.isnan(value) or math.isinf(value):
        raise ValueError("internal float has no NaN or infinity")
    if value == 0.0:
        return 0
    sign = 1 if value < 0 else 0
    mantissa, exponent = math.frexp(abs(value))
    wide = int(math.ldexp(mantissa, 53))
    rounded = rne_shift(wide, 53 - (FRAC_W + 1))
    exponent = exponent - 1 + BIAS
    if rounded >> (FRAC_W + 1):
        rounded >>= 1
        exponent += 1
    return from_significand(sign, rounded, exponent)


def from_b32(bits):
    """binary32 part to internal float, returning (word, nonfinite)."""
    bits &= 0xFFFFFFFF
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0xFF:
        return 0, True
    if exponent == 0:
        return 0, False
    rounded = rne_shift((1 << 23) | fraction, 23 - FRAC_W)
    if rounded >> (FRAC_W + 1):
        rounded >>= 1
        exponent += 1
    return pack(sign, exponent, rounded - HIDDEN), False


def from_b16(bits):
    """binary16 part to internal float, returning (word, nonfinite)."""
    bits &= 0xFFFF
    sign = bits >> 15
    exponent = (bits >> 10) & 0x1F
    fraction = bits & 0x3FF
    if exponent == 0x1F:
        return 0, True
    if exponent == 0:
        if fraction == 0:
            return 0, False
        lead = fraction.bit_length() - 1
        return pack(sign, lead - 24 + BIAS,
                    (fraction - (1 << lead)) << (FRAC_W - lead)), False
    return pack(sign, exponent - 15 + BIAS, fraction << (FRAC_W - 10)), False


def signed_block_exp(block_exp):
    """Descriptor block exponent (8-bit two's complement or a signed int)."""
    if 128 <= block_exp <= 255:
        return block_exp - 256
    if not -128 <= block_exp <= 127:
        raise ValueError("block exponent out of range")
    return block_exp


def from_fixed(bits16, block_exp):
    """Q1.15 part times 2^block_exp, returning (word, nonfinite); always exact.

    Raises OverflowError when the exact value lies outside the internal
    exponent range. The job model avoids this by converting with a block
    exponent of 0 and adding the block exponent to the scale.
    """
    bits16 &= 0xFFFF
    value = bits16 - 0x10000 if bits16 & 0x8000 else bits16
    if value == 0:
        return 0, False
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    lead = magnitude.bit_length() - 1
    exponent = lead - 15 + signed_block_exp(block_exp) + BIAS
    if not 1 <= exponent <= EXP_MAX:
        raise OverflowError("fixed input outside the internal exponent range")
    return pack(sign, exponent, (magnitude - (1 << lead)) << (FRAC_W - lead)), False


def to_b32(word, scale=0):
    """Internal float plus scale to binary32, returning (bits, saturated, underflow)."""
    sign, exponent, fraction = unpack(word)
    if exponent == 0:
        return 0, False, False
    exponent += scale
    if exponent > 254:
        return (sign << 31) | 0x7F7FFFFF, True, False
    if exponent < 1:
        return sign << 31, False, True
    return (sign << 31) | (exponent << 23) | (fraction << (23 - FRAC_W)), False, False


def to_b16(word, scale=0):
    """Internal float plus scale to binary16, returning (bits, saturated, underflow)."""
    sign, exponent, fraction = unpack(word)
    if exponent == 0:
        return 0, False, False
    rounded = rne_shift(HIDDEN | fraction, FRAC_W - 10)
    if rounded >> 11:
        rounded >>= 1
        exponent += 1
    exponent = exponent + scale - BIAS + 15
    if exponent > 30:
        return (sign << 15) | 0x7BFF, True, False
    if exponent < 1:
        return sign << 15, False, True
    return (sign << 15) | (exponent << 10) | (rounded - 1024), False, False


def _parts(words):
    if isinstance(words, int):
        yield words
    else:
        for item in words:
            yield from _parts(item)


def _rescale(words, scale):
    if isinstance(words, int):
        sign, exponent, fraction = unpack(words)
        if exponent == 0:
            return 0
        exponent -= scale
        if exponent < 1:
            return 0
        return pack(sign, exponent, fraction)
    rebuilt = [_rescale(item, scale) for item in words]
    return tuple(rebuilt) if isinstance(words, tuple) else rebuilt


def normalize_matrix(words):
    """Block-exponent normalization: returns (words, scale) with scale S = E - 127.

    Accepts any nesting of lists and complex (re, im) tuples and keeps it.
    """
    largest = max((unpack(part)[1] for part in _parts(words)), default=0)
    scale = largest - BIAS if largest else 0
    return _rescale(words, scale), scale


def cpx_from_complex(value):
    value = complex(value)
    return from_float(value.real), from_float(value.imag)


def cpx_to_complex(word):
    return complex(to_float(word[0]), to_float(word[1]))


def cpx_is_zero(word):
    return is_zero(word[0]) and is_zero(word[1])
