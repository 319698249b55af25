# Hermitian eigenvalue decomposition

from dataclasses import dataclass, field

from . import fp, job, pe, qrd

RAYLEIGH = 0
WILKINSON = 1
DEFL_SHIFT_RESET = 18
ITER_CAP_MAX = 64

SCALAR_ENTRIES = 32
SCALAR_BANKS = 8
DIR_ENTRIES = 16
DIR_BANKS = 4
GROUP_PES = 16

# Scalar entries of the shift
MU = 16
MIDPOINT = 17
HALF_DIFFERENCE = 18
RADIUS = 19

# Payload of the window answer
PAYLOAD_LO = 0
PAYLOAD_HI = 3
PAYLOAD_MASK = 6
PAYLOAD_UPPER = 13


def value_bank(r, c, n):
    if n <= 4:
        return 4 * r + c
    return (r + c) % 8 + 8 * (r % 2)


def c2r_entry(r):
    return r


def r2z_entry(t):
    return 8 + t


def chain_entry(i):
    return i


@dataclass
class Group:
    """One group as the sequencer issues it, with everything it touches."""
    name: str
    args: tuple
    value_pes: int
    basis_pes: int = 0
    reads: frozenset = frozenset()
    writes: frozenset = frozenset()
    left: frozenset = frozenset()
    scalar_reads: tuple = ()
    scalar_writes: tuple = ()
    dir_reads: tuple = ()
    dir_writes: tuple = ()

    @property
    def value(self):
        return self.reads | self.writes


@dataclass
class Decision:
    """A DEC_WINDOW decision and its answer."""
    name: str
    lo: int = 0
    hi: int = 0
    mask: int = 0
    upper: int = 0
    done: bool = False
    iterations: int = 0
    flags: int = 0

    @property
    def payload(self):
        return (self.lo << PAYLOAD_LO | self.hi << PAYLOAD_HI | self.mask << PAYLOAD_MASK
                | self.upper << PAYLOAD_UPPER)


@dataclass
class EvdResult:
    value: tuple
    left: tuple
    iterations: int
    flags: int
    trace: list = field(default_factory=list)

    @property
    def eigenvalues(self):
        return [self.value[i][i][0] for i in range(len(self.value))]


def tree_pairs(n, k):
    """R2Z pairs (pivot, target) of reduction step k over rows k + 1 to N - 1."""
    return [pair for pairs in qrd.r2z_tree(range(k + 1, n), k + 1) for pair in pairs]


def diagonal_slices(n, lo, hi):
    """Diagonal elements of a window in groups that read each bank once."""
    if n <= 4:
        return [(lo, hi)]
    slices = [(lo, min(hi, lo + 3))]
    if hi > lo + 3:
        slices.append((lo + 4, hi))
    return slices


def deflates(e, a, b, defl_shift):
    """|e| <= 2^-d (|a| + |b|), with the sum of magnitudes truncated to the larger exponent."""
    _, exp_e, _ = fp.unpack(e)
    if exp_e == 0:
        return True
    exp_a, exp_b = fp.unpack(a)[1], fp.unpack(b)[1]
    top = max(exp_a, exp_b)
    if top == 0:
        return False
    total = 0
    for word, exponent in ((a, exp_a), (b, exp_b)):
        if exponent:
            total += fp.significand(word) >> (top - exponent)
    excess = exp_e + defl_shift - top
    if excess < 0:
        return True
    if excess > 1:
        return False
    return fp.significand(e) << excess <= total


def float_less(x, y):
    """Signed order of internal floats."""
    def key(word):
        sign, exponent, fraction = fp.unpack(word)
        if exponent == 0:
            return 0
        magnitude = exponent << fp.FRAC_W | fraction
        return -magnitude if sign else magnitude
    return key(x) < key(y)


class _Context:
    def __init__(self, words, n):
        self.n = n
        self.value = qrd.as_matrix(words, n)
        self.left = qrd.identity(n)
        self.scalars = [0] * SCALAR_ENTRIES
        self.dirs = [0] * DIR_ENTRIES
        self.trace = []

        # Copy of um_evd, filled by the load steps
        self.diagonal = [self.value[i][i][0] for i in range(n)]
        self.off = [self.value[k + 1][k][0] for k in range(n - 1)]

    def _add(self, name, args, value_pes, basis_pes=0, reads=(), writes=(), left=(),
             scalar_reads=(), scalar_writes=(), dir_reads=(), dir_writes=()):
        group = Group(name, args, value_pes, basis_pes, frozenset(reads), frozenset(writes),
                      frozenset(left), tuple(scalar_reads), tuple(scalar_writes),
                      tuple(dir_reads), tuple(dir_writes))
        self._check(group)
        self.trace.append(group)
        for r, c in group.writes:
            if r == c:
                self.diagonal[r] = self.value[r][r][0]
            elif r == c + 1:
                self.off[c] = self.value[r][c][0]

    def _check(self, group):
        n = self.n
        label = f"{group.name}{group.args}"
        banks = {}
        for element in group.value:
            bank = value_bank(*element, n)
            if banks.setdefault(bank, element) != element:
                raise AssertionError(f"{label}: value bank {bank} holds two elements")
        left_banks = set()
        for c in group.left:
            for i in range(n):
                bank = value_bank(i, c, n)
                if bank in left_banks:
                    raise AssertionError(f"{label}: left bank {bank} twice")
                left_banks.add(bank)
        for entries, count in ((group.scalar_reads, SCALAR_BANKS),
                               (group.scalar_writes, SCALAR_BANKS),
                               (group.dir_reads, DIR_BANKS), (group.dir_writes, DIR_BANKS)):
            used = {}
            for entry in entries:
                if used.setdefault(entry % count, entry) != entry:
                    raise AssertionError(f"{label}: bank {entry % count} holds two entries")
        if group.value_pes > GROUP_PES or group.basis_pes > GROUP_PES:
            raise AssertionError(f"{label}: too many PEs")

    # Tridiagonal reduction

    def row_c2r(self, r, k):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[r][k][0], value[r][k][1])
        value[r][k] = [vec.x, 0]
        for c in range(k + 1, n):
            value[r][c] = list(pe.crotz(value[r][c][0], value[r][c][1], vec.dir)[:2])
        for row in self.left:
            row[r] = list(pe.crotz(row[r][0], row[r][1], vec.dir, True)[:2])
        self.dirs[c2r_entry(r)] = vec.dir
        self._add('TC2R', (r, k), n - k, n, reads=[(r, c) for c in range(k, n)],
                  writes=[(r, c) for c in range(k, n)], left=[r], dir_writes=[c2r_entry(r)])

    def row_r2z(self, s, t, k):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[s][k][0], value[t][k][0])
        value[s][k][0] = vec.x
        value[t][k] = [0, 0]
        for c in range(k + 1, n):
            for part in (0, 1):
                rot = pe.crotz(value[s][c][part], value[t][c][part], vec.dir)
                value[s][c][part], value[t][c][part] = rot.x, rot.y
        for row in self.left:
            for part in (0, 1):
                rot = pe.crotz(row[s][part], row[t][part], vec.dir)
                row[s][part], row[t][part] = rot.x, rot.y
        self.dirs[r2z_entry(t)] = vec.dir
        elements = [(row, c) for row in (s, t) for c in range(k, n)]
        self._add('TR2Z', (s, t, k), 2 * (n - k) - 1, 2 * n, reads=elements, writes=elements,
                  left=[s, t], dir_writes=[r2z_entry(t)])

    def column_c2r(self, r, k, last):
        n, value = self.n, self.value
        word = self.dirs[c2r_entry(r)]
        for i in range(k + 1, n):
            rot = pe.crotz(value[i][r][0], value[i][r][1], word, mirror=True)
            value[i][r] = [rot.x, 0 if last and i == r else rot.y]
        reads = [(i, r) for i in range(k + 1, n)]
        writes = list(reads)
        pes = n - k - 1

        # Row k of column r
        if r == k + 1:
            value[k][r] = [pe.vpe('COPY', value[r][k][0], 0).x, 0]
            reads.append((r, k))
            pes += 1
        else:
            value[k][r] = [0, 0]
        writes.append((k, r))
        self._add('CC2R', (r, k), pes, reads=reads, writes=writes,
                  dir_reads=[c2r_entry(r)])

    def column_r2z(self, s, t, k, last):
        n, value = self.n, self.value
        word = self.dirs[r2z_entry(t)]
        for i in range(k + 1, n):
            for part in (0, 1):
                rot = pe.crotz(value[i][s][part], value[i][t][part], word)
                value[i][s][part], value[i][t][part] = rot.x, rot.y
        value[t][t][1] = 0
        if last:
            value[s][s][1] = 0
        elements = [(i, c) for i in range(k + 1, n) for c in (s, t)]
        self._add('CR2Z', (s, t, k), 2 * (n - k - 1), reads=elements, writes=elements,
                  dir_reads=[r2z_entry(t)])

    def tridiagonalize(self):
        n = self.n
        for k in range(n - 1):
            pairs = tree_pairs(n, k)
            for r in range(k + 1, n):
                self.row_c2r(r, k)
            for s, t in pairs:
                self.row_r2z(s, t, k)
            for r in range(k + 1, n):
                self.column_c2r(r, k, last=not pairs)
            for index, (s, t) in enumerate(pairs):
                self.column_r2z(s, t, k, last=index == len(pairs) - 1)

    # Shift

    def rayleigh(self, hi):
        self.scalars[MU] = pe.vpe('COPY', self.value[hi][hi][0], 0).x
        self._add('MU', (hi,), 1, reads=[(hi, hi)], scalar_writes=[MU])

    def wilkinson(self, hi, upper):
        value, scalars = self.value, self.scalars
        halves = pe.vpe('PRE', value[hi - 1][hi - 1][0], value[hi][hi][0], half=True)
        scalars[MIDPOINT], scalars[HALF_DIFFERENCE] = halves.x, halves.y
        self._add('WMID', (hi,), 1, reads=[(hi - 1, hi - 1), (hi, hi)],
                  scalar_writes=[MIDPOINT, HALF_DIFFERENCE])

        scalars[RADIUS] = pe.vpe('CVEC', scalars[HALF_DIFFERENCE], value[hi][hi - 1][0]).x
        self._add('WRAD', (hi,), 1, reads=[(hi, hi - 1)], scalar_reads=[HALF_DIFFERENCE],
                  scalar_writes=[RADIUS])

        sums = pe.vpe('PRE', scalars[MIDPOINT], scalars[RADIUS])
        scalars[MU] = sums.x if upper else sums.y
        self._add('WPICK', (hi, upper), 1, scalar_reads=[MIDPOINT, RADIUS], scalar_writes=[MU])

    def shift(self, lo, hi, name, result):
        for first, last in diagonal_slices(self.n, lo, hi):
            for i in range(first, last + 1):
                self.value[i][i][0] = getattr(pe.vpe('PRE', self.value[i][i][0],
                                                     self.scalars[MU]), result)
            diagonal = [(i, i) for i in range(first, last + 1)]
            self._add(name, (first, last), len(diagonal), reads=diagonal, writes=diagonal,
                      scalar_reads=[MU])

    # QR step and RQ replay

    def chain(self, i, hi):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[i][i][0], value[i + 1][i][0])
        value[i][i][0] = vec.x
        value[i + 1][i][0] = 0
        rot = pe.vpe('CROT', value[i][i + 1][0], value[i + 1][i + 1][0], dir_word=vec.dir)
        value[i][i + 1][0], value[i + 1][i + 1][0] = rot.x, rot.y
        elements = [(i, i), (i + 1, i), (i, i + 1), (i + 1, i + 1)]

        # Fill-in at (i, i + 2) is not kept
        if i + 2 <= hi:
            value[i + 1][i + 2][0] = pe.vpe('CROT', 0, value[i + 1][i + 2][0],
                                            dir_word=vec.dir).y
            elements.append((i + 1, i + 2))

        for row in self.left:
            for part in (0, 1):
                row[i][part], row[i + 1][part] = pe.bpe(row[i][part], row[i + 1][part],
                                                        vec.dir, False)
        self.dirs[chain_entry(i)] = vec.dir
        self._add('CHAIN', (i,), len(elements) - 1, 2 * n, reads=elements, writes=elements,
                  left=[i, i + 1], dir_writes=[chain_entry(i)])

    def replay(self, i):
        value = self.value
        word = self.dirs[chain_entry(i)]
        value[i][i][0] = pe.vpe('CROT', value[i][i][0], value[i][i + 1][0], dir_word=word).x
        lower = pe.vpe('CROT', 0, value[i + 1][i + 1][0], dir_word=word)
        value[i + 1][i][0] = value[i][i + 1][0] = lower.x
        value[i + 1][i + 1][0] = lower.y
        self._add('REPLAY', (i,), 2, reads=[(i, i), (i, i + 1), (i + 1, i + 1)],
                  writes=[(i, i), (i, i + 1), (i + 1, i), (i + 1, i + 1)],
                  dir_reads=[chain_entry(i)])

    def iterate(self, lo, hi, shift, upper):
        if shift == WILKINSON:
            self.wilkinson(hi, upper)
        else:
            self.rayleigh(hi)
        self.shift(lo, hi, 'SHIFT', 'y')
        self.chain(lo, hi)
        for i in range(lo + 1, hi):
            self.chain(i, hi)
            self.replay(i - 1)
        self.replay(hi - 1)
        self.shift(lo, hi, 'UNSHIFT', 'x')

    # Window decision and deflation

    def window(self, defl_shift):
        """(mask of elements to clear, window or None, Wilkinson side) from the copy of um_evd."""
        n, diagonal, off = self.n, self.diagonal, self.off
        if diagonal != [self.value[i][i][0] for i in range(n)] or \
                off != [self.value[k + 1][k][0] for k in range(n - 1)]:
            raise AssertionError("copy of um_evd differs from the value memory")
        mask = 0
        for k in range(n - 1):
            if off[k] and deflates(off[k], diagonal[k], diagonal[k + 1], defl_shift):
                mask |= 1 << k
        alive = [bool(off[k]) and not mask >> k & 1 for k in range(n - 1)]
        if not any(alive):
            return mask, None, 0
        top = max(k for k in range(n - 1) if alive[k])
        bottom = top
        while bottom > 0 and alive[bottom - 1]:
            bottom -= 1
        lo, hi = bottom, top + 1
        upper = 1 if float_less(diagonal[hi - 1], diagonal[hi]) else 0
        return mask, (lo, hi), upper

    def deflate(self, k):
        self.value[k + 1][k] = [0, 0]
        self.value[k][k + 1] = [0, 0]
        self._add('DEFL', (k,), 0, writes=[(k + 1, k), (k, k + 1)])


def run(words, n, shift=RAYLEIGH, cap=ITER_CAP_MAX, defl_shift=DEFL_SHIFT_RESET):
    """Bit-exact EVD of the Hermitian part written by the load unit (normalized words)."""
    if not 2 <= n <= 8:
        raise ValueError("order must be 2 to 8")
    if not 1 <= cap <= ITER_CAP_MAX:
        raise ValueError("iteration cap must be 1 to 64")
    context = _Context(words, n)
    context.tridiagonalize()

    iterations = 0
    flags = 0
    while True:
        mask, window, upper = context.window(defl_shift)
        decision = Decision('WINDOW', mask=mask, upper=upper, iterations=iterations)
        if window is None:
            decision.done = True
        elif iterations == cap:
            decision.done = True
            flags |= 1 << job.FLAG_ITER_CAP
        else:
            decision.lo, decision.hi = window
        decision.flags = flags
        context.trace.append(decision)

        for k in range(n - 1):
            if mask >> k & 1:
                context.deflate(k)
        if decision.done:
            break
        context.iterate(window[0], window[1], shift, upper)
        iterations += 1

    return EvdResult(qrd.frozen(context.value), qrd.frozen(context.left), iterations, flags,
                     context.trace)


def evd(words, n, shift=RAYLEIGH, cap=ITER_CAP_MAX, defl_shift=DEFL_SHIFT_RESET):
    """(value matrix, U, iterations, flags) of a normalized N x N Hermitian matrix."""
    result = run(words, n, shift, cap, defl_shift)
    return result.value, result.left, result.iterations, result.flags
