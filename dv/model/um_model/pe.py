# Processing elements

import math
from collections import namedtuple

from . import fp

FIX_W = 26
FIX_FRAC = 22
WIDE_W = 32
ITERS = 20
DIR_W = ITERS + 1
QUAD_BIT = ITERS
DIR_MASK = (1 << ITERS) - 1

KINV = 10188014
HGAIN = 10129220
HINV = 5064610
PI = 13176795
HALF_PI = 6588397
LN2 = 2907270
INVLN2 = 24204406

ATAN = [3294199, 1944679, 1027515, 521583, 261803, 131029, 65531, 32767,
        16384, 8192, 4096, 2048, 1024, 512, 256, 128, 64, 32, 16, 8]
HYP_SHIFT = [1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16, 17, 18]
ATANH = [2303957, 1071279, 527045, 262486, 262486, 131115, 65541, 32769,
         16384, 8192, 4096, 2048, 1024, 512, 512, 256, 128, 64, 32, 16]

OPS = ('CVEC', 'CROT', 'CROTA', 'HLOG', 'HGM', 'HEXP', 'PRE', 'COPY')

Result = namedtuple('Result', 'x y z dir')
ZERO_RESULT = Result(0, 0, 0, 0)

# Raise on a fixed-point wrap instead of wrapping (self-test only)
STRICT = False


class FixedOverflow(ArithmeticError):
    pass


FIX_LOW = -(1 << (FIX_W - 1))
FIX_HIGH = (1 << (FIX_W - 1)) - 1


def _fix(value, width=FIX_W):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if low <= value <= high:
        return value
    if STRICT:
        raise FixedOverflow(f"{value} outside {width}-bit range")
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def align(word, reference, quadrant=0):
    """Aligned signed fixed-point operand for reference exponent R."""
    sign, exponent, fraction = fp.unpack(word)
    if exponent == 0:
        return 0
    scaled = (fp.HIDDEN | fraction) << 4
    shift = reference - exponent
    if shift >= 24:
        magnitude = 0
    elif shift > 0:
        magnitude = (scaled + (1 << (shift - 1))) >> shift
    else:
        magnitude = scaled << -shift
    value = -magnitude if sign ^ quadrant else magnitude
    return value if FIX_LOW <= value <= FIX_HIGH else _fix(value)


def norm(value, reference):
    """Fixed value with 22 fraction bits at reference exponent R to internal float."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    lead = magnitude.bit_length() - 1
    exponent = reference + lead - FIX_FRAC
    rounded = fp.rne_shift(magnitude, lead - fp.FRAC_W)
    if rounded >> (fp.FRAC_W + 1):
        rounded >>= 1
        exponent += 1
    return fp.from_significand(sign, rounded, exponent)


def _t(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def _gain(value):
    value = (value * KINV + (1 << 23)) >> 24
    return value if FIX_LOW <= value <= FIX_HIGH else _fix(value)


def _hgain(value):
    return _fix((value * HGAIN + (1 << 23)) >> 24)


def _circular_stage(x, y, z, i, d):
    tx, ty = _t(x, i), _t(y, i)
    if d:
        return _fix(x + ty), _fix(y - tx), _fix(z + ATAN[i])
    return _fix(x - ty), _fix(y + tx), _fix(z - ATAN[i])


ROUND = [0] + [1 << (i - 1) for i in range(1, ITERS)]


def _circular_rotate(x, y, dirs):
    """The twenty stages of _circular_stage on x and y alone, for the rotation paths.

    The angle is left out because a rotation does not return it, and it cannot
    wrap (the sum of ATAN is far inside FIX_W bits). The range check is inlined
    for speed and calls _fix only on a wrap, so STRICT still raises.
    """
    for i in range(ITERS):
        if i:
            half = ROUND[i]
            tx = (x + half) >> i
            ty = (y + half) >> i
        else:
            tx, ty = x, y
        if (dirs >> i) & 1:
            x, y = x + ty, y - tx
        else:
            x, y = x - ty, y + tx
        if not FIX_LOW <= x <= FIX_HIGH:
            x = _fix(x)
        if not FIX_LOW <= y <= FIX_HIGH:
            y = _fix(y)
    return x, y


def _hyperbolic_stage(x, y, z, j, d):
    shift = HYP_SHIFT[j]
    tx, ty = _t(x, shift), _t(y, shift)
    if d:
        return _fix(x - ty), _fix(y - tx), _fix(z + ATANH[j])
    return _fix(x + ty), _fix(y + tx), _fix(z - ATANH[j])


def _reference(x, y):
    return max(fp.unpack(x)[1], fp.unpack(y)[1])


def direction_angle(dir_word, mirror=False):
    """Rotation angle in radians that a direction word applies (clockwise positive)."""
    angle = 0.0
    for i in range(ITERS):
        bit = (dir_word >> i) & 1
        if mirror:
            bit ^= 1
        angle += math.atan(2.0 ** -i) if bit else -math.atan(2.0 ** -i)
    if (dir_word >> QUAD_BIT) & 1:
        angle += math.pi
    return angle


def _cvec(x, y):
    reference = _reference(x, y)
    sign_x, exp_x, _ = fp.unpack(x)
    quadrant = 1 if sign_x and exp_x else 0

    # Handle zero operands
    # Outputs are forced to zero. The direction word is what the datapath
    # gives for X = Y = 0 (every d_i = 1, q = 0).
    if reference == 0:
        return Result(0, 0, 0, DIR_MASK)

    fx = align(x, reference, quadrant)
    fy = align(y, reference, quadrant)
    z = 0
    dirs = 0
    for i in range(ITERS):
        d = 1 if fy >= 0 else 0
        dirs |= d << i
        fx, fy, z = _circular_stage(fx, fy, z, i, d)
    dirs |= quadrant << QUAD_BIT
    angle = _fix(z + quadrant * PI)
    return Result(norm(_gain(fx), reference), norm(_gain(fy), reference),
                  norm(angle, fp.BIAS), dirs)


def _crot(x, y, dir_word, mirror):
    reference = _reference(x, y)
    if reference == 0:
        return ZERO_RESULT
    quadrant = (dir_word >> QUAD_BIT) & 1
    dirs = dir_word & DIR_MASK
    if mirror:
        dirs ^= DIR_MASK
    fx, fy = _circular_rotate(align(x, reference, quadrant), align(y, reference, quadrant),
                              dirs)
    return Result(norm(_gain(fx), reference), norm(_gain(fy), reference), 0, 0)


def _crota(x, y, z_word):
    # Reduce the angle into [-pi/2, pi/2]
    angle = align(z_word, fp.BIAS)
    quadrant = 0
    if angle > HALF_PI:
        angle, quadrant = _fix(angle - PI), 1
    elif angle < -HALF_PI:
        angle, quadrant = _fix(angle + PI), 1

    # Derive directions from the angle
    # They are produced even for zero x and y, because lockstep rotations
    # of the same step still need them.
    dirs = 0
    z = angle
    for i in range(ITERS):
        dirs |= (1 if z < 0 else 0) << i
        z = _fix(z + ATAN[i] if z < 0 else z - ATAN[i])
    dirs |= quadrant << QUAD_BIT

    result = _crot(x, y, dirs, False)
    return Result(result.x, result.y, 0, dirs)


def _hlog(x):
    sign, exponent, _ = fp.unpack(x)
    if sign or exponent == 0:
        return ZERO_RESULT
    scaled = fp.significand(x) << 4
    fx = _fix(scaled + (1 << FIX_FRAC))
    fy = _fix(scaled - (1 << FIX_FRAC))
    z = 0
    for j in range(ITERS):
        fx, fy, z = _hyperbolic_stage(fx, fy, z, j, 1 if fy >= 0 else 0)
    total = _fix(2 * z + (exponent - fp.BIAS) * LN2, WIDE_W)
    return Result(0, 0, norm(total, fp.BIAS), 0)


def _hgm(x, y):
    sign_x, exp_x, _ = fp.unpack(x)
    sign_y, exp_y, _ = fp.unpack(y)
    if sign_x or sign_y or exp_x == 0 or exp_y == 0:
        return ZERO_RESULT
    total = exp_x + exp_y - 2 * fp.BIAS
    base = fp.significand(x) << 4
    if total & 1:
        base <<= 1
        total -= 1
    other = fp.significand(y) << 4
    fx = _fix(base + other)
    fy = _fix(base - other)
    z = 0
    for j in range(ITERS):
        fx, fy, z = _hyperbolic_stage(fx, fy, z, j, 1 if fy >= 0 else 0)
    return Result(norm(_hgain(fx), fp.BIAS + total // 2), 0, 0, 0)


def _to_wide(word):
    """Internal float to 32-bit fixed point with 22 fraction bits (half up, saturating)."""
    sign, exponent, _ = fp.unpack(word)
    if exponent == 0:
        return 0
    magnitude = fp.round_half_up_shift(fp.significand(word),
                                       fp.FRAC_W - FIX_FRAC - (exponent - fp.BIAS))
    value = -magnitude if sign else magnitude
    return max(-(1 << (WIDE_W - 1)), min((1 << (WIDE_W - 1)) - 1, value))


def _hexp(x):
    wide = _to_wide(x)
    k = (wide * INVLN2 + (1 << 45)) >> 46
    remainder = _fix(wide - k * LN2)
    fx, fy, z = HINV, 0, remainder
    for j in range(ITERS):
        fx, fy, z = _hyperbolic_stage(fx, fy, z, j, 1 if z < 0 else 0)
    return Result(norm(_fix(fx + fy), fp.BIAS + k), 0, 0, 0)


def _pre(x, y, half):
    reference = _reference(x, y)
    if reference == 0:
        return ZERO_RESULT
    fx = align(x, reference)
    fy = align(y, reference)
    total = _fix(fx + fy)
    difference = _fix(fx - fy)
    if half:
        total = (total + 1) >> 1
        difference = (difference + 1) >> 1
    return Result(norm(total, reference), norm(difference, reference), 0, 0)


def vpe(op, x, y, z=0, dir_word=0, mirror=False, half=False):
    """Value PE. Results are 27-bit words; dir is meaningful for CVEC and CROTA."""
    if op == 'CVEC':
        return _cvec(x, y)
    if op == 'CROT':
        return _crot(x, y, dir_word, mirror)
    if op == 'CROTA':
        return _crota(x, y, z)
    if op == 'HLOG':
        return _hlog(x)
    if op == 'HGM':
        return _hgm(x, y)
    if op == 'HEXP':
        return _hexp(x)
    if op == 'PRE':
        return _pre(x, y, half)
    if op == 'COPY':
        return Result(x, y, 0, 0)
    raise ValueError(f"unknown PE operation {op!r}")


def bpe(x, y, dir_word, mirror):
    """Basis PE: replayed circular rotation."""
    result = _crot(x, y, dir_word, mirror)
    return result.x, result.y


# Constants of the SCALE operation by order, 2^(L - 1) / N x 2^24 with
# L = ceil(log2 N)
SCALE_CONSTANTS = {3: 11184811, 5: 13421773, 6: 11184811, 7: 9586981}


def scale(x, y, order):
    """SCALE: (x + y) times 2^(L - 1) / N through the gain multiplier (N = 3, 5, 6, 7)."""
    constant = SCALE_CONSTANTS[order]
    reference = _reference(x, y)
    if reference == 0:
        return ZERO_RESULT
    total = _fix(align(x, reference) + align(y, reference))
    scaled = _fix((total * constant + (1 << 23)) >> 24)
    return Result(norm(scaled, reference), 0, 0, 0)


def crotz(x, y, dir_word, mirror=False):
    """CROTZ: CROT that passes its aligned operands when the source vectored two zeros."""
    if dir_word != DIR_MASK:
        return _crot(x, y, dir_word, mirror)
    reference = _reference(x, y)
    if reference == 0:
        return ZERO_RESULT
    return Result(norm(align(x, reference), reference), norm(align(y, reference), reference),
                  0, 0)
