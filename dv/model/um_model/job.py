# Job model

import math
from dataclasses import dataclass, field, replace
from fractions import Fraction

import numpy as np

from . import evd, fp, gmd, qrd, sqrd

BEAT_BYTES = 32
DESC_BYTES = 32
RECORD_BYTES = 16
PAGE_BYTES = 4096
ADDR_W = 40

MODE_QRD, MODE_SQRD, MODE_EVD, MODE_GMD = 0, 1, 2, 3
IN_B16, IN_B32, IN_FIXED = 0, 1, 2
OUT_B16, OUT_B32 = 0, 1

ST_OK = 0
ST_BAD_MODE = 1
ST_BAD_ORDER = 2
ST_BAD_ITER_CAP = 3
ST_MISALIGNED = 4
ST_WINDOW = 5
ST_NONFINITE = 6
ST_NOT_HERMITIAN = 7
ST_READ_ERROR = 8
ST_DESC_ERROR = 9
ST_WRITE_ERROR = 10
ST_ABORTED = 11
ST_UNSUPPORTED = 12

STATUS_NAMES = {
    ST_OK: 'ST_OK', ST_BAD_MODE: 'ST_BAD_MODE', ST_BAD_ORDER: 'ST_BAD_ORDER',
    ST_BAD_ITER_CAP: 'ST_BAD_ITER_CAP', ST_MISALIGNED: 'ST_MISALIGNED',
    ST_WINDOW: 'ST_WINDOW', ST_NONFINITE: 'ST_NONFINITE',
    ST_NOT_HERMITIAN: 'ST_NOT_HERMITIAN', ST_READ_ERROR: 'ST_READ_ERROR',
    ST_DESC_ERROR: 'ST_DESC_ERROR', ST_WRITE_ERROR: 'ST_WRITE_ERROR',
    ST_ABORTED: 'ST_ABORTED', ST_UNSUPPORTED: 'ST_UNSUPPORTED',
}

FLAG_ZERO_LINE = 0
FLAG_RANK_FALLBACK = 1
FLAG_ITER_CAP = 2
FLAG_ROUND_CAP = 3
FLAG_SATURATED = 4
FLAG_UNDERFLOW = 5

SUPPORTED_MODES = frozenset({MODE_QRD, MODE_SQRD, MODE_EVD, MODE_GMD})
# GMD orders this build runs, the others end ST_UNSUPPORTED
SUPPORTED_GMD_ORDERS = frozenset(range(2, 9))
HERM_SHIFT_RESET = 12
DEFL_SHIFT_RESET = 18
RANK_SHIFT_RESET = 13


class AxiError(Exception):
    """Raised by a memory-read callback for a SLVERR or DECERR response."""


def _field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


@dataclass
class Descriptor:
    in_addr: int = 0
    out_addr: int = 0
    tag: int = 0
    mode: int = MODE_QRD
    order: int = 4
    in_fmt: int = IN_B32
    out_fmt: int = OUT_B32
    shift_sel: int = 0
    iter_cap: int = 0
    block_exp: int = 0

    def to_bytes(self, reserved_ones=False):
        """32 descriptor bytes; reserved_ones sets every reserved bit to test that it is ignored."""
        value = (self.in_addr & ((1 << ADDR_W) - 1)) \
            | (self.out_addr & ((1 << ADDR_W) - 1)) << 64 \
            | (self.tag & 0xFFFFFFFF) << 128 \
            | (self.mode & 0xF) << 160 \
            | (self.order & 0xF) << 164 \
            | (self.in_fmt & 0x3) << 168 \
            | (self.out_fmt & 0x1) << 170 \
            | (self.shift_sel & 0x1) << 171 \
            | (self.iter_cap & 0x7F) << 176 \
            | (self.block_exp & 0xFF) << 184
        if reserved_ones:
            reserved = ((1 << 24) - 1) << 40 | ((1 << 24) - 1) << 104 \
                | 0xF << 172 | 1 << 183 | ((1 << 64) - 1) << 192
            value |= reserved
        return value.to_bytes(DESC_BYTES, 'little')

    @classmethod
    def from_bytes(cls, data):
        value = int.from_bytes(bytes(data[:DESC_BYTES]), 'little')
        return cls(in_addr=_field(value, 0, ADDR_W), out_addr=_field(value, 64, ADDR_W),
                   tag=_field(value, 128, 32), mode=_field(value, 160, 4),
                   order=_field(value, 164, 4), in_fmt=_field(value, 168, 2),
                   out_fmt=_field(value, 170, 1), shift_sel=_field(value, 171, 1),
                   iter_cap=_field(value, 176, 7), block_exp=_field(value, 184, 8))


@dataclass
class Record:
    tag: int = 0
    index: int = 0
    status: int = ST_OK
    flags: int = 0
    perm: int = 0
    iterations: int = 0

    def to_bytes(self):
        value = (self.tag & 0xFFFFFFFF) | (self.index & 0xFFFF) << 32 \
            | (self.status & 0xFF) << 48 | (self.flags & 0xFF) << 56 \
            | (self.perm & 0xFFFFFF) << 64 | (self.iterations & 0xFF) << 88
        return value.to_bytes(RECORD_BYTES, 'little')

    @classmethod
    def from_bytes(cls, data):
        value = int.from_bytes(bytes(data[:RECORD_BYTES]), 'little')
        if value >> 96:
            raise ValueError("record bits 127:96 are not zero")
        return cls(tag=_field(value, 0, 32), index=_field(value, 32, 16),
                   status=_field(value, 48, 8), flags=_field(value, 56, 8),
                   perm=_field(value, 64, 24), iterations=_field(value, 88, 8))

    def __str__(self):
        name = STATUS_NAMES.get(self.status, str(self.status))
        return (f"index {self.index} tag 0x{self.tag:08x} {name} flags 0x{self.flags:02x}"
                f" perm 0x{self.perm:06x} iterations {self.iterations}")


def failed_record(tag, index, status):
    """Record of a job that ends without factors: no flags, perm or iterations."""
    return Record(tag=0 if status == ST_DESC_ERROR else tag, index=index & 0xFFFF, status=status)


# Sizes

def in_element_bytes(in_fmt):
    return 8 if in_fmt == IN_B32 else 4


def out_element_bytes(out_fmt):
    return 8 if out_fmt == OUT_B32 else 4


def round_up(value, unit=BEAT_BYTES):
    return -(-value // unit) * unit


def input_size(order, in_fmt):
    """Bytes read for the input, whole beats."""
    return round_up(order * order * in_element_bytes(in_fmt))


def matrix_bytes(order, out_fmt):
    """A: one output matrix rounded up to a beat."""
    return round_up(order * order * out_element_bytes(out_fmt))


def region_size(mode, order, out_fmt):
    return matrix_bytes(order, out_fmt) * (3 if mode == MODE_GMD else 2)


def split_bursts(addr, length):
    """(address, bytes) bursts of a transfer, split at 4 KB boundaries."""
    bursts = []
    while length > 0:
        chunk = min(length, PAGE_BYTES - addr % PAGE_BYTES)
        bursts.append((addr, chunk))
        addr += chunk
        length -= chunk
    return bursts


# Validation

def validate(desc, win_base, win_limit, supported_modes=SUPPORTED_MODES,
             supported_gmd_orders=SUPPORTED_GMD_ORDERS):
    """Status of the job queue's checks, in precedence order; ST_OK when the job goes ahead."""
    if desc.mode > MODE_GMD or desc.in_fmt == 3:
        return ST_BAD_MODE
    if not 2 <= desc.order <= 8:
        return ST_BAD_ORDER
    if desc.mode == MODE_EVD and not 1 <= desc.iter_cap <= 64:
        return ST_BAD_ITER_CAP
    if desc.in_addr % BEAT_BYTES or desc.out_addr % BEAT_BYTES:
        return ST_MISALIGNED
    ranges = ((desc.in_addr, input_size(desc.order, desc.in_fmt)),
              (desc.out_addr, region_size(desc.mode, desc.order, desc.out_fmt)))
    for start, length in ranges:
        end = start + length
        if end > 1 << ADDR_W or start < win_base or end > win_limit:
            return ST_WINDOW
    if desc.mode not in supported_modes:
        return ST_UNSUPPORTED
    if desc.mode == MODE_GMD and desc.order not in supported_gmd_orders:
        return ST_UNSUPPORTED
    return ST_OK


# Input conversion and screening

def _parts(data, order, in_fmt):
    count = 2 * order * order
    if in_fmt == IN_B32:
        return [int.from_bytes(data[4 * i:4 * i + 4], 'little') for i in range(count)]
    return [int.from_bytes(data[2 * i:2 * i + 2], 'little') for i in range(count)]


def convert_input(data, order, in_fmt, block_exp=0):
    """Convert input bytes: returns (words, nonfinite, exponent_offset).

    A fixed input is converted with block exponent 0 and the block exponent is
    returned as exponent_offset, to be added to the block scale. This gives the
    exact conversion of the specification for every block exponent.
    """
    raw = _parts(data, order, in_fmt)
    nonfinite = False
    words = []
    for bits in raw:
        if in_fmt == IN_B32:
            word, bad = fp.from_b32(bits)
        elif in_fmt == IN_B16:
            word, bad = fp.from_b16(bits)
        else:
            word, bad = fp.from_fixed(bits, 0)
        nonfinite |= bad
        words.append(word)
    matrix = [[(words[2 * (r * order + c)], words[2 * (r * order + c) + 1])
               for c in range(order)] for r in range(order)]
    offset = fp.signed_block_exp(block_exp) if in_fmt == IN_FIXED else 0
    return matrix, nonfinite, offset


def has_zero_line(words):
    order = len(words)
    for i in range(order):
        if all(fp.cpx_is_zero(words[i][c]) for c in range(order)):
            return True
        if all(fp.cpx_is_zero(words[r][i]) for r in range(order)):
            return True
    return False


def _exact(word):
    sign, exponent, fraction = fp.unpack(word)
    if exponent == 0:
        return Fraction(0)
    value = Fraction(fp.HIDDEN | fraction) * Fraction(2) ** (exponent - fp.BIAS - fp.FRAC_W)
    return -value if sign else value


def is_hermitian(words, herm_shift):
    """EVD screening on normalized words, with exact comparisons against 2^-h."""
    limit = Fraction(1, 2 ** herm_shift)
    order = len(words)
    for r in range(order):
        if abs(_exact(words[r][r][1])) > limit:
            return False
        for c in range(r + 1, order):
            upper, lower = words[r][c], words[c][r]
            if abs(_exact(upper[0]) - _exact(lower[0])) > limit:
                return False
            if abs(_exact(upper[1]) + _exact(lower[1])) > limit:
                return False
    return True


def hermitian_part(words):
    order = len(words)
    out = [[None] * order for _ in range(order)]
    for r in range(order):
        out[r][r] = (words[r][r][0], 0)
        for c in range(r + 1, order):
            re, im = words[r][c]
            out[r][c] = (re, im)
            out[c][r] = (re, 0 if fp.is_zero(im) else im ^ (1 << fp.SIGN_BIT))
    return out


@dataclass
class Load:
    status: int
    flags: int = 0
    words: list = None
    scale: int = 0


def load(desc, data, herm_shift=HERM_SHIFT_RESET):
    """Load-unit outcome for input bytes that arrived without a read error."""
    converted, nonfinite, offset = convert_input(data, desc.order, desc.in_fmt, desc.block_exp)
    if nonfinite:
        return Load(ST_NONFINITE)
    words, scale = fp.normalize_matrix(converted)
    if desc.mode == MODE_EVD and not is_hermitian(words, herm_shift):
        return Load(ST_NOT_HERMITIAN)
    if desc.mode == MODE_EVD:
        words = hermitian_part(words)
    flags = 1 << FLAG_ZERO_LINE if has_zero_line(words) else 0
    return Load(ST_OK, flags, words, scale + offset)


# Output conversion

def encode_matrix_words(words, out_fmt, scale):
    """Bytes of one output matrix padded to a beat, and (saturated, underflow)."""
    convert = fp.to_b32 if out_fmt == OUT_B32 else fp.to_b16
    width = 4 if out_fmt == OUT_B32 else 2
    out = bytearray()
    saturated = underflow = False
    for row in words:
        for word in row:
            for part in word:
                bits, sat, under = convert(part, scale)
                saturated |= sat
                underflow |= under
                out += bits.to_bytes(width, 'little')
    out += bytes(round_up(len(out)) - len(out))
    return bytes(out), saturated, underflow


def store_region(matrices, out_fmt, scale):
    """Output region bytes: the value matrix scaled by S, then the bases; returns (bytes, flags)."""
    region = bytearray()
    flags = 0
    for position, words in enumerate(matrices):
        data, saturated, underflow = encode_matrix_words(words, out_fmt, scale if position == 0 else 0)
        region += data
        flags |= (saturated << FLAG_SATURATED) | (underflow << FLAG_UNDERFLOW)
    return bytes(region), flags


# Job

@dataclass
class JobResult:
    desc: Descriptor
    index: int
    status: int
    flags: int = 0
    words: list = None
    scale: int = 0
    factors: dict = field(default_factory=dict)
    region: bytes = None
    reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    record: Record = None

    def with_status(self, status):
        """The same job ending with another status (ST_ABORTED, ST_WRITE_ERROR)."""
        keep_writes = status == ST_WRITE_ERROR
        return replace(self, status=status, flags=0,
                       writes=self.writes if keep_writes else [],
                       region=self.region if keep_writes else None,
                       record=failed_record(self.desc.tag if self.desc else 0, self.index, status))


def _read_input(desc, read):
    """Input bursts, their bytes and whether any burst returned an error."""
    reads = split_bursts(desc.in_addr, input_size(desc.order, desc.in_fmt))
    data = bytearray()
    read_error = False
    for addr, length in reads:
        try:
            chunk = bytes(read(addr, length))
        except AxiError:
            read_error = True
            chunk = bytes(length)
        if len(chunk) != length:
            raise ValueError(f"read callback returned {len(chunk)} bytes for {length}")
        data += chunk
    return reads, bytes(data), read_error


def permutation_matrix(column_map):
    """P of the GMD fallback: element (m[j], j) is one."""
    n = len(column_map)
    return tuple(tuple((fp.ONE if r == column_map[c] else 0, 0) for c in range(n))
                 for r in range(n))


@dataclass
class _GmdOutcome:
    status: int
    matrices: list = None
    scale: int = 0
    flags: int = 0
    perm: int = 0
    rounds: int = 0
    reads: list = field(default_factory=list)
    factors: dict = field(default_factory=dict)


def _gmd(desc, loaded, read, rank_shift):
    """GMD of a loaded job, with the re-read of the rank fallback."""
    n = desc.order
    result = gmd.run(loaded.words, n, rank_shift)
    if not result.flags & 1 << FLAG_RANK_FALLBACK:
        flags = loaded.flags | result.flags
        factors = {'R': result.r, 'Q': result.q, 'P': result.p, 'rounds': result.rounds}
        if flags & 1 << FLAG_ZERO_LINE:
            flags |= 1 << FLAG_RANK_FALLBACK
            factors['map'] = sqrd.decode_perm(result.perm, n)
        return _GmdOutcome(ST_OK, [result.r, result.q, result.p], loaded.scale, flags,
                           result.perm, result.rounds, [], factors)

    # Restart as sorted QRD on the second read, screened for errors and non-finite parts only
    reads, data, read_error = _read_input(desc, read)
    if read_error:
        return _GmdOutcome(ST_READ_ERROR, reads=reads)
    converted, nonfinite, offset = convert_input(data, n, desc.in_fmt, desc.block_exp)
    if nonfinite:
        return _GmdOutcome(ST_NONFINITE, reads=reads)
    words, scale = fp.normalize_matrix(converted)
    sorted_result = sqrd.run(words, n)
    p_words = permutation_matrix(sorted_result.column_map)
    factors = {'R': sorted_result.r, 'Q': sorted_result.left, 'P': p_words, 'rounds': 0,
               'map': sorted_result.column_map, 'reread_words': words}
    return _GmdOutcome(ST_OK, [sorted_result.r, sorted_result.left, p_words], scale + offset,
                       1 << FLAG_RANK_FALLBACK, sorted_result.perm, 0, reads, factors)


def run_job(desc, read, win_base, win_limit, index=0, herm_shift=HERM_SHIFT_RESET,
            rank_shift=RANK_SHIFT_RESET, defl_shift=DEFL_SHIFT_RESET):
    """Whole job: validation, input read, screening, decomposition, store and record.

    read(addr, length) returns bytes and raises AxiError for an error response.
    It is called once per input burst, and again for the re-read of a GMD job
    that fails the rank test. desc may be a Descriptor or its bytes.
    """
    if not isinstance(desc, Descriptor):
        desc = Descriptor.from_bytes(desc)
    index &= 0xFFFF

    status = validate(desc, win_base, win_limit)
    if status != ST_OK:
        return JobResult(desc, index, status, record=failed_record(desc.tag, index, status))

    # Read the input in bursts
    reads, data, read_error = _read_input(desc, read)
    if read_error:
        return JobResult(desc, index, ST_READ_ERROR, reads=reads,
                         record=failed_record(desc.tag, index, ST_READ_ERROR))

    loaded = load(desc, data, herm_shift)
    if loaded.status != ST_OK:
        return JobResult(desc, index, loaded.status, reads=reads,
                         record=failed_record(desc.tag, index, loaded.status))

    # Decompose
    perm = 0
    iterations = 0
    scale = loaded.scale
    factors = {}
    flags = loaded.flags
    if desc.mode == MODE_GMD:
        outcome = _gmd(desc, loaded, read, rank_shift)
        reads = reads + outcome.reads
        if outcome.status != ST_OK:
            return JobResult(desc, index, outcome.status, reads=reads,
                             record=failed_record(desc.tag, index, outcome.status))
        matrices, scale, flags = outcome.matrices, outcome.scale, outcome.flags
        perm, iterations, factors = outcome.perm, outcome.rounds, outcome.factors
    elif desc.mode == MODE_EVD:
        result = evd.run(loaded.words, desc.order, desc.shift_sel, desc.iter_cap, defl_shift)
        matrices = [result.value, result.left]
        flags |= result.flags
        iterations = result.iterations
        decisions = [entry for entry in result.trace if isinstance(entry, evd.Decision)]
        factors = {'V': result.value, 'U': result.left, 'iterations': result.iterations,
                   'decisions': decisions}
    elif desc.mode == MODE_SQRD:
        sorted_result = sqrd.run(loaded.words, desc.order)
        matrices = [sorted_result.r, sorted_result.left]
        perm = sorted_result.perm
        factors = {'map': sorted_result.column_map, 'R': matrices[0], 'Q': matrices[1]}
    else:
        matrices = list(qrd.qrd(loaded.words, desc.order))
        factors = {'R': matrices[0], 'Q': matrices[1]}

    region, store_flags = store_region(matrices, desc.out_fmt, scale)
    flags |= store_flags
    writes = []
    offset = 0
    for addr, length in split_bursts(desc.out_addr, len(region)):
        writes.append((addr, region[offset:offset + length]))
        offset += length
    return JobResult(desc, index, ST_OK, flags, loaded.words, loaded.scale,
                     factors, region, reads, writes,
                     Record(tag=desc.tag, index=index, status=ST_OK, flags=flags, perm=perm,
                            iterations=iterations))


# Test-input helpers

def block_exp_for(matrix):
    """Smallest block exponent B with every part below 2^B."""
    matrix = np.asarray(matrix)
    largest = max(np.max(np.abs(matrix.real)), np.max(np.abs(matrix.imag)))
    if largest == 0:
        return 0
    return int(math.floor(math.log2(largest))) + 1


def encode_input(matrix, in_fmt, block_exp=0):
    """Input bytes of a NumPy matrix (row-major, real part first), padded to whole beats."""
    matrix = np.asarray(matrix, dtype=np.complex128)
    parts = np.stack([matrix.real, matrix.imag], axis=-1).reshape(-1)
    if in_fmt == IN_B32:
        data = parts.astype('<f4').tobytes()
    elif in_fmt == IN_B16:
        data = parts.astype('<f2').tobytes()
    elif in_fmt == IN_FIXED:
        scaled = np.rint(parts * 2.0 ** (15 - fp.signed_block_exp(block_exp)))
        data = np.clip(scaled, -32768, 32767).astype('<i2').tobytes()
    else:
        raise ValueError(f"no input format {in_fmt}")
    return data + bytes(round_up(len(data)) - len(data))


def make_job(matrix, in_fmt=IN_B32, out_fmt=OUT_B32, in_addr=0, out_addr=0, tag=0,
             mode=MODE_QRD, block_exp=None, iter_cap=0, shift_sel=0):
    """(Descriptor, input bytes) for a NumPy matrix; B is chosen for fixed input when not given."""
    matrix = np.asarray(matrix)
    if block_exp is None:
        block_exp = block_exp_for(matrix) if in_fmt == IN_FIXED else 0
    desc = Descriptor(in_addr=in_addr, out_addr=out_addr, tag=tag, mode=mode,
                      order=matrix.shape[0], in_fmt=in_fmt, out_fmt=out_fmt,
                      shift_sel=shift_sel, iter_cap=iter_cap, block_exp=block_exp & 0xFF)
    return desc, encode_input(matrix, in_fmt, block_exp)


def decode_region(region, mode, order, out_fmt):
    """NumPy matrices of an output region: [value, left] or [value, left, right]."""
    dtype = '<f4' if out_fmt == OUT_B32 else '<f2'
    size = matrix_bytes(order, out_fmt)
    count = 3 if mode == MODE_GMD else 2
    matrices = []
    for position in range(count):
        chunk = region[position * size:position * size + order * order * out_element_bytes(out_fmt)]
        parts = np.frombuffer(chunk, dtype=dtype).astype(np.float64)
        matrices.append((parts[0::2] + 1j * parts[1::2]).reshape(order, order))
    return matrices


def words_to_numpy(words, scale=0):
    return np.array([[math.ldexp(1.0, scale) * fp.cpx_to_complex(w) for w in row] for row in words])
