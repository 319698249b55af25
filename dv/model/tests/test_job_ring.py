# Job and ring model checks

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))

from um_model import fp, job, ring  # noqa: E402

SEED = 4711
WINDOW = (0x10000, 0x80000)
# Outcome of validation rule 6 for GMD of order 3 and for EVD under this build's constants
GMD3_STATUS = job.ST_OK if 3 in job.SUPPORTED_GMD_ORDERS else job.ST_UNSUPPORTED
EVD_STATUS = job.ST_OK if job.MODE_EVD in job.SUPPORTED_MODES else job.ST_UNSUPPORTED


class Memory:
    """Byte-addressed memory with error ranges, as a read callback."""

    def __init__(self):
        self.data = {}
        self.error_ranges = []
        self.reads = []

    def write(self, addr, data):
        for offset, byte in enumerate(data):
            self.data[addr + offset] = byte

    def read(self, addr, length):
        self.reads.append((addr, length))
        for start, end in self.error_ranges:
            if addr < end and start < addr + length:
                raise job.AxiError()
        return bytes(self.data.get(addr + i, 0) for i in range(length))


def no_access(addr, length):
    raise AssertionError(f"memory access at 0x{addr:x} for a rejected job")


def gaussian(generator, n):
    return (generator.standard_normal((n, n)) + 1j * generator.standard_normal((n, n))) / math.sqrt(2)


def test_packing():
    print("packing: descriptor and record round trips with reserved bits set")
    desc = job.Descriptor(in_addr=0xFF_FFFF_FFE0, out_addr=0x12_3456_7880, tag=0xCAFEF00D,
                          mode=3, order=8, in_fmt=2, out_fmt=1, shift_sel=1, iter_cap=64,
                          block_exp=0x85)
    assert job.Descriptor.from_bytes(desc.to_bytes(reserved_ones=True)) == desc
    raw = int.from_bytes(desc.to_bytes(), 'little')
    assert raw & 0xFF_FFFF_FFFF == desc.in_addr and (raw >> 160) & 0xF == 3
    assert (raw >> 184) & 0xFF == 0x85 and (raw >> 176) & 0x7F == 64
    record = job.Record(tag=0x01020304, index=0xBEEF, status=11, flags=0x30, perm=0xFAC688, iterations=9)
    data = record.to_bytes()
    assert data[:4] == bytes([4, 3, 2, 1]) and data[4:6] == bytes([0xEF, 0xBE]) and data[6] == 11
    assert data[7] == 0x30 and data[11] == 9 and data[12:] == bytes(4)
    assert job.Record.from_bytes(data) == record


def test_validation_precedence():
    print("validation: precedence, no memory access for rejected jobs")
    base = dict(in_addr=0x10000, out_addr=0x20000, order=3, in_fmt=job.IN_B32, out_fmt=job.OUT_B32)
    cases = [
        (dict(mode=4, order=9, in_addr=0x10001), job.ST_BAD_MODE),
        (dict(in_fmt=3, order=1), job.ST_BAD_MODE),
        (dict(order=9, in_addr=0x10010), job.ST_BAD_ORDER),
        (dict(order=1), job.ST_BAD_ORDER),
        (dict(mode=job.MODE_EVD, iter_cap=0, in_addr=0x10010), job.ST_BAD_ITER_CAP),
        (dict(mode=job.MODE_EVD, iter_cap=65), job.ST_BAD_ITER_CAP),
        (dict(mode=job.MODE_QRD, iter_cap=0), job.ST_OK),
        (dict(in_addr=0x10010, out_addr=0x9_0000), job.ST_MISALIGNED),
        (dict(out_addr=0x20008), job.ST_MISALIGNED),
        (dict(in_addr=0x8000), job.ST_WINDOW),
        (dict(in_addr=WINDOW[1] - 96), job.ST_OK),
        (dict(in_addr=WINDOW[1] - 64), job.ST_WINDOW),
        (dict(out_addr=WINDOW[1] - 2 * 96), job.ST_OK),
        (dict(out_addr=WINDOW[1] - 2 * 96 + 32), job.ST_WINDOW),
        (dict(mode=job.MODE_GMD, out_addr=WINDOW[1] - 2 * 96), job.ST_WINDOW),
        (dict(mode=job.MODE_GMD, out_addr=WINDOW[1] - 3 * 96), GMD3_STATUS),
        (dict(mode=job.MODE_SQRD), job.ST_OK),
        (dict(mode=job.MODE_EVD, iter_cap=1), EVD_STATUS),
        (dict(mode=job.MODE_SQRD, in_addr=0x8000), job.ST_WINDOW),
    ]
    for overrides, expected in cases:
        desc = job.Descriptor(**{**base, **overrides})
        status = job.validate(desc, *WINDOW)
        assert status == expected, (overrides, status, expected)
        if status != job.ST_OK:
            result = job.run_job(desc, no_access, *WINDOW, index=0x1234)
            assert result.record == job.Record(tag=desc.tag, index=0x1234, status=expected)
            assert result.reads == [] and result.writes == []

    # Reject a range that passes 2^40 even with an all-covering window
    desc = job.Descriptor(in_addr=(1 << 40) - 32, out_addr=0, order=3, in_fmt=job.IN_B32)
    assert job.validate(desc, 0, 1 << 41) == job.ST_WINDOW
    assert job.input_size(3, job.IN_B32) == 96 and job.input_size(2, job.IN_B16) == 32
    assert job.region_size(job.MODE_QRD, 3, job.OUT_B16) == 128


def run(memory, matrix, in_fmt, out_fmt, **kwargs):
    desc, data = job.make_job(matrix, in_fmt, out_fmt, in_addr=0x10000, out_addr=0x20000, tag=5, **kwargs)
    memory.write(0x10000, data)
    return job.run_job(desc.to_bytes(), memory.read, *WINDOW, index=9)


def test_screening():
    print("screening: read error first, then non-finite, zero lines flagged")
    generator = np.random.default_rng(SEED)
    matrix = gaussian(generator, 4)

    bad = matrix.copy()
    bad[2, 1] = complex(np.nan, 0)
    memory = Memory()
    assert run(memory, bad, job.IN_B32, job.OUT_B32).status == job.ST_NONFINITE
    bad[2, 1] = complex(0, np.inf)
    assert run(Memory(), bad, job.IN_B16, job.OUT_B32).status == job.ST_NONFINITE

    memory = Memory()
    memory.error_ranges.append((0x10020, 0x10040))
    result = run(memory, bad, job.IN_B32, job.OUT_B32)
    assert result.status == job.ST_READ_ERROR and result.writes == []
    assert result.record == job.Record(tag=5, index=9, status=job.ST_READ_ERROR)

    zero_row = matrix.copy()
    zero_row[1, :] = 0
    result = run(Memory(), zero_row, job.IN_B32, job.OUT_B32)
    assert result.status == job.ST_OK and result.flags & (1 << job.FLAG_ZERO_LINE)

    # A part that normalization flushes counts as zero
    tiny_column = matrix.copy() * 1e30
    tiny_column[:, 3] = 1e-30
    result = run(Memory(), tiny_column, job.IN_B32, job.OUT_B32)
    assert result.flags & (1 << job.FLAG_ZERO_LINE)
    assert run(Memory(), matrix, job.IN_B32, job.OUT_B32).flags == 0


def test_formats_and_region():
    print("store: every input and output format against NumPy QR")
    generator = np.random.default_rng(SEED + 1)
    for n in range(2, 9):
        for in_fmt in (job.IN_B16, job.IN_B32, job.IN_FIXED):
            for out_fmt in (job.OUT_B16, job.OUT_B32):
                matrix = gaussian(generator, n) * 2.0 ** generator.integers(-6, 7)
                result = run(Memory(), matrix, in_fmt, out_fmt)
                assert result.status == job.ST_OK
                value, left = job.decode_region(result.region, job.MODE_QRD, n, out_fmt)
                size = job.matrix_bytes(n, out_fmt)
                used = n * n * job.out_element_bytes(out_fmt)
                assert len(result.region) == 2 * size
                assert result.region[used:size] == bytes(size - used)
                assert result.region[size + used:] == bytes(size - used)
                exact = job.words_to_numpy(result.factors['R'], result.scale)
                if out_fmt == job.OUT_B32:
                    assert np.array_equal(value, exact)
                tolerance = 2.0 ** -9 if out_fmt == job.OUT_B16 or in_fmt == job.IN_B16 else 2.0 ** -12
                error = np.linalg.norm(matrix - left @ value) / np.linalg.norm(matrix)
                assert error < tolerance, (n, in_fmt, out_fmt, error)
                assert result.writes == [(0x20000, result.region)]


def test_fixed_block_exponent():
    print("load: fixed input at block exponents -128 and 127")
    generator = np.random.default_rng(SEED + 2)
    matrix = gaussian(generator, 3) / 8
    for block_exp in (-128, 127, -1):
        desc, data = job.make_job(matrix, job.IN_FIXED, job.OUT_B32, block_exp=0)
        desc.block_exp = block_exp & 0xFF
        loaded = job.load(desc, data)
        reference = job.load(job.Descriptor(order=3, in_fmt=job.IN_FIXED), data)
        assert loaded.words == reference.words and loaded.scale == reference.scale + block_exp
        word, _ = fp.from_fixed(0x4000, 0)
        assert fp.to_float(word) == 0.5


def test_saturation_and_underflow():
    print("store: saturation and underflow flags")
    generator = np.random.default_rng(SEED + 3)
    matrix = gaussian(generator, 4)
    big = run(Memory(), matrix * 60000, job.IN_B32, job.OUT_B16)
    assert big.status == job.ST_OK and big.flags & (1 << job.FLAG_SATURATED)
    value = job.decode_region(big.region, job.MODE_QRD, 4, job.OUT_B16)[0]
    assert np.max(np.abs(value.real)) == 65504
    largest = max(np.max(np.abs(matrix.real)), np.max(np.abs(matrix.imag)))
    huge = run(Memory(), matrix / largest * 3e38, job.IN_B32, job.OUT_B32)
    assert huge.status == job.ST_OK and huge.flags & (1 << job.FLAG_SATURATED)
    small = run(Memory(), matrix * 1e-6, job.IN_B32, job.OUT_B16)
    assert small.flags & (1 << job.FLAG_UNDERFLOW) and not small.flags & (1 << job.FLAG_SATURATED)
    zero = run(Memory(), np.zeros((4, 4)), job.IN_B32, job.OUT_B32)
    assert zero.status == job.ST_OK and zero.scale == 0
    assert zero.flags == 1 << job.FLAG_ZERO_LINE
    assert not np.any(job.decode_region(zero.region, job.MODE_QRD, 4, job.OUT_B32)[0])


def test_zero_lines_factorization():
    print("QRD: zero rows, zero columns and the zero matrix keep Q unitary")
    generator = np.random.default_rng(SEED + 7)
    for n in (2, 5, 8):
        for case in ('column', 'row', 'both', 'zero'):
            matrix = gaussian(generator, n)
            if case in ('column', 'both'):
                matrix[:, 0] = 0
            if case in ('row', 'both'):
                matrix[n - 1, :] = 0
            if case == 'zero':
                matrix[:] = 0
            result = run(Memory(), matrix, job.IN_B32, job.OUT_B32)
            q = job.words_to_numpy(result.factors['Q'])
            r = job.words_to_numpy(result.factors['R'], result.scale)
            assert np.max(np.abs(q.conj().T @ q - np.eye(n))) <= 2.0 ** -12, (n, case)
            if case != 'zero':
                error = np.linalg.norm(job.words_to_numpy(result.words, result.scale) - q @ r)
                assert error <= 2.0 ** -12 * np.linalg.norm(matrix), (n, case)
            else:
                assert not np.any(r)


def test_output_split():
    print("store: output region split at 4 KB")
    generator = np.random.default_rng(SEED + 4)
    desc, data = job.make_job(gaussian(generator, 4), job.IN_B32, job.OUT_B32,
                              in_addr=0x10000, out_addr=0x21000 - 64)
    memory = Memory()
    memory.write(0x10000, data)
    result = job.run_job(desc, memory.read, *WINDOW)
    assert [(addr, len(chunk)) for addr, chunk in result.writes] == [(0x21000 - 64, 64), (0x21000, 192)]
    assert memory.reads == [(0x10000, 128)]


def make_ring(memory, sq_log2=2, cq_log2=2):
    config = ring.RingConfig(sq_base=0x40000 - 64, sq_log2=sq_log2, cq_base=0x50000,
                             cq_log2=cq_log2, win_base=WINDOW[0], win_limit=WINDOW[1])
    return ring.RingModel(1, config, memory.read)


def test_ring_sequence():
    print("ring: wrap, mixed outcomes and descriptor-read errors in ring order")
    generator = np.random.default_rng(SEED + 5)
    memory = Memory()
    model = make_ring(memory, sq_log2=3)
    kinds = ['ok', 'bad_order', 'ok', 'unsupported', 'nan', 'ok', 'window', 'ok', 'ok', 'ok']
    expected_status = {'ok': job.ST_OK, 'bad_order': job.ST_BAD_ORDER, 'unsupported': GMD3_STATUS,
                       'nan': job.ST_NONFINITE, 'window': job.ST_WINDOW}
    descriptors = []
    for index, kind in enumerate(kinds):
        matrix = gaussian(generator, 4)
        if kind == 'nan':
            matrix[0, 0] = np.nan
        in_addr = 0x11000 + index * 0x200
        desc, data = job.make_job(matrix, job.IN_B32, job.OUT_B16, in_addr=in_addr,
                                  out_addr=0x30000 + index * 0x200, tag=0x100 + index)
        if kind == 'bad_order':
            desc.order = 9
        if kind == 'unsupported':
            desc.mode = job.MODE_GMD
            desc.order = 3
        if kind == 'window':
            desc.out_addr = WINDOW[1]
        memory.write(in_addr, data)
        descriptors.append(desc)
    for index in range(8):
        memory.write(model.descriptor_address(index), descriptors[index].to_bytes())

    # Fetch with the ring wrap and the 4 KB boundary limiting the bursts
    model.doorbell(6)
    assert model.burst_limit() == 2
    first = model.fetch(2, addr=0x40000 - 64)
    assert model.burst_limit() == 4
    second = model.fetch(4, addr=0x40000)
    model.doorbell(10)
    assert model.burst_limit() == 2
    third = model.fetch(2)
    for index in (8, 9):
        memory.write(model.descriptor_address(index), descriptors[index].to_bytes())
    memory.error_ranges.append((model.descriptor_address(8), model.descriptor_address(8) + 32))
    fourth = model.fetch(2)
    statuses = [result.status for result in first + second + third + fourth]
    assert statuses == [expected_status[kind] for kind in kinds[:8]] + [job.ST_DESC_ERROR] * 2
    assert fourth[0].record == job.Record(tag=0, index=8, status=job.ST_DESC_ERROR)

    for k, result in enumerate(model.jobs):
        assert model.match_record(k, result.record.to_bytes()) is result
        assert model.record_address(k) == 0x50000 + (k % 4) * 16
    try:
        model.match_record(2, job.Record(tag=0x102, index=2, status=job.ST_ABORTED).to_bytes())
        raise AssertionError("abort accepted without an abort")
    except ring.RingError:
        pass
    counts = ring.status_counts(model.jobs)
    rejected = 6 - (GMD3_STATUS == job.ST_OK)
    assert counts[job.ST_DESC_ERROR] == 2 and counts[job.ST_BAD_ORDER] == 1 and sum(counts.values()) == rejected
    assert ring.record_valid(3, 4, 4) and not ring.record_valid(4, 4, 4) and not ring.record_valid(0, 5, 4)
    assert ring.record_valid(0xFFFF, 1, 4)


def test_ring_abort_and_errors():
    print("ring: abort keeps decided statuses, record bursts, error state")
    generator = np.random.default_rng(SEED + 6)
    memory = Memory()
    model = make_ring(memory, sq_log2=3, cq_log2=3)
    for index in range(4):
        desc, data = job.make_job(gaussian(generator, 2), job.IN_B32, job.OUT_B32,
                                  in_addr=0x12000 + index * 0x100, out_addr=0x32000 + index * 0x100,
                                  tag=index, mode=job.MODE_QRD if index != 1 else 9)
        memory.write(desc.in_addr, data)
        memory.write(model.descriptor_address(index), desc.to_bytes())
    model.doorbell(4)
    model.fetch(2)
    model.fetch(2)
    model.abort()
    assert len(model.allowed(0)) == 2 and len(model.allowed(1)) == 1
    aborted = model.match_record(0, job.Record(tag=0, index=0, status=job.ST_ABORTED).to_bytes())
    assert aborted.writes == [] and aborted.region is None
    assert model.match_record(2, model.jobs[2].record.to_bytes()).status == job.ST_OK
    try:
        model.fetch(1)
        raise AssertionError("fetch accepted after abort")
    except ring.RingError:
        pass

    model.write_error(3)
    assert model.match_record(3, job.Record(tag=3, index=3, status=job.ST_WRITE_ERROR).to_bytes())

    model.check_record_burst(0, 2, 0x50000, cq_cons=0, strobes=[0xFFFFFFFF])
    model.check_record_burst(1, 2, 0x50000, cq_cons=0, strobes=[0xFFFF0000, 0x0000FFFF])
    for args in ((0, 9, 0x50000, 0), (6, 4, 0x50060, 0), (7, 2, 0x50060, 0), (8, 1, 0x50000, 0)):
        try:
            model.check_record_burst(*args)
            raise AssertionError(f"record burst {args} accepted")
        except ring.RingError:
            pass

    model.record_error(2)
    assert model.records_due() == 2 and len(model.expected_records()) == 2
    model.enable()
    assert model.jobs == [] and model.pending() == 0


def test_completion_room():
    print("ring: completion-ring room and its occupancy guard")
    model = make_ring(Memory(), sq_log2=3, cq_log2=3)
    assert model.completion_room(0, 0) == (8, False)
    assert model.completion_room(5, 2) == (5, False)
    assert model.completion_room(10, 2) == (0, False)
    assert model.completion_room(0, 0x0100) == (0, True)
    assert model.completion_room(0xFFFE, 0xFFFC) == (6, False)
    assert model.completion_room(2, 0xFFFE) == (4, False)
    assert model.may_take(3, 5, 2) and not model.may_take(5, 5, 2)
    assert not model.may_take(0, 0, 0x0100)
    assert model.room_allows(8, 0) and not model.room_allows(9, 0)
    assert model.room_allows(0x10004, 0xFFFD) and not model.room_allows(0, 0x0100)


def test_cq_cons_write():
    print("ring: CQ_CONS writes accepted over published records, others refused")
    model = make_ring(Memory(), sq_log2=8, cq_log2=8)
    assert model.cq_cons_write(0, 0, 0) == (0, False)
    assert model.cq_cons_write(2, 5, 7) == (5, False)
    assert model.cq_cons_write(2, 7, 7) == (7, False)
    assert model.cq_cons_write(2, 8, 7) == (2, True)
    assert model.cq_cons_write(5, 2, 7) == (5, True)

    # Late value after a re-enable, and a value far from the ring
    assert model.cq_cons_write(0, 0x0100, 0) == (0, True)
    assert model.cq_cons_write(0, 0x8000, 3) == (0, True)

    # Across the 16-bit wrap
    assert model.cq_cons_write(0xFFFE, 0x0001, 0x0002) == (0x0001, False)
    assert model.cq_cons_write(0xFFFE, 0xFFFD, 0x0002) == (0xFFFE, True)
    assert model.cq_cons_write(0xFFFE, 0x0003, 0x0002) == (0xFFFE, True)

    # No accepted value can put the occupancy above the ring's size
    for cons, prod in ((0, 0), (10, 200), (0xFFC0, 0x0040)):
        for value in range(0, 1 << 16, 97):
            kept, _ = model.cq_cons_write(cons, value, prod)
            assert model.completion_room(prod, kept)[1] is False, (cons, value, prod)


class OneShotError(Memory):
    """Memory whose reads of one range fail from the given call on."""

    def __init__(self, start, end, failing_call):
        super().__init__()
        self.range = (start, end)
        self.failing_call = failing_call
        self.calls = 0

    def read(self, addr, length):
        start, end = self.range
        if addr < end and start < addr + length:
            self.calls += 1
            if self.calls >= self.failing_call:
                raise job.AxiError()
        return super().read(addr, length)


def test_gmd_jobs():
    print("GMD: supported orders, region of R, Q and P, record, fallbacks and the re-read")
    generator = np.random.default_rng(SEED + 7)
    for n in range(2, 9):
        desc = job.Descriptor(in_addr=0x10000, out_addr=0x20000, mode=job.MODE_GMD, order=n)
        expected = job.ST_OK if n in job.SUPPORTED_GMD_ORDERS else job.ST_UNSUPPORTED
        assert job.validate(desc, *WINDOW) == expected, n
        assert job.region_size(job.MODE_GMD, n, job.OUT_B32) == 3 * job.matrix_bytes(n, job.OUT_B32)

    # Plain GMD: rounds in the record, the region in the order R, Q, P
    matrix = gaussian(generator, 4)
    result = run(Memory(), matrix, job.IN_B32, job.OUT_B32, mode=job.MODE_GMD)
    assert result.status == job.ST_OK and result.record.perm == 0 and result.flags == 0
    assert result.record.iterations == result.factors['rounds'] >= 1
    value, left, right = job.decode_region(result.region, job.MODE_GMD, 4, job.OUT_B32)
    assert np.allclose(left @ value @ right.conj().T, job.words_to_numpy(result.words, result.scale),
                       atol=2.0 ** -10)
    assert len(result.reads) == 1 and len(result.region) == 3 * 128

    # Zero row: both fallback flags, P a permutation, no re-read
    zero_row = gaussian(generator, 4)
    zero_row[2, :] = 0
    memory = Memory()
    result = run(memory, zero_row, job.IN_B32, job.OUT_B16, mode=job.MODE_GMD)
    assert result.flags & 0xF == (1 << job.FLAG_ZERO_LINE | 1 << job.FLAG_RANK_FALLBACK)
    assert result.record.iterations == 0 and len(memory.reads) == 1
    right = job.decode_region(result.region, job.MODE_GMD, 4, job.OUT_B16)[2]
    column_map = result.factors['map']
    assert all(right[column_map[j], j] == 1 for j in range(4)) and np.sum(right) == 4

    # Rank deficiency: the input is read twice, and a failing re-read ends the job
    low = gaussian(generator, 4)[:, :2] @ gaussian(generator, 4)[:2, :]
    memory = Memory()
    result = run(memory, low, job.IN_B32, job.OUT_B32, mode=job.MODE_GMD)
    assert result.flags == 1 << job.FLAG_RANK_FALLBACK and result.record.perm
    assert memory.reads == [(0x10000, 128)] * 2 and result.reads == [(0x10000, 128)] * 2
    memory = OneShotError(0x10000, 0x10020, failing_call=2)
    result = run(memory, low, job.IN_B32, job.OUT_B32, mode=job.MODE_GMD)
    assert result.status == job.ST_READ_ERROR and result.writes == [] and len(result.reads) == 2
    assert result.record == job.Record(tag=5, index=9, status=job.ST_READ_ERROR)

    # Raise the rank shift so that the same matrix equalizes instead
    desc, data = job.make_job(low, job.IN_B32, job.OUT_B32, in_addr=0x10000, out_addr=0x20000,
                              mode=job.MODE_GMD)
    result = job.run_job(desc, lambda addr, length: data[addr - 0x10000:addr - 0x10000 + length],
                         *WINDOW, rank_shift=63)
    assert not result.flags & 1 << job.FLAG_RANK_FALLBACK and result.record.perm == 0


def main():
    tests = [value for name, value in globals().items() if name.startswith('test_')]
    for test in tests:
        test()
    print(f"{len(tests)} job and ring checks passed")


if __name__ == '__main__':
    main()
