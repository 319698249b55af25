# Geometric mean decomposition

import math
from dataclasses import dataclass, field

from . import fp, job, pe, qrd, sqrd

SCALAR_ENTRIES = 32
SCALAR_BANKS = 8
# Equalization tolerance: a node is done when |S_k| < 2^-TOL_EXP
TOL_EXP = 13
RANK_SHIFT_RESET = 13

MEAN = 0
SLOT_ENTRIES = ((16, 20, 22), (18, 21, 23), (24, 17, 19), (26, 28, 30))
ODD_ANGLE_ENTRIES = {1: 25, 3: 27, 5: 29, 7: 31}
TREE_ENTRIES = {1: (1, 2, 3, 4), 2: (5, 6)}


def v_entry(k):
    return k


def y_entry(k):
    return 8 + k


def log_entry(i):
    return 8 + (i + 1) % 8


def node_entries(k):
    """Scalar entries T0 to T4 of node k."""
    t0, t1, t3 = SLOT_ENTRIES[(k - 1) // 2]
    t2 = v_entry(k) if k % 2 == 0 else ODD_ANGLE_ENTRIES[k]
    return t0, t1, t2, t3, y_entry(k)


def tree_levels(n):
    return max(1, math.ceil(math.log2(n)))


def value_bank(r, c, n):
    if n <= 4:
        return 4 * r + c
    return (r + c) % 8 + 8 * (r % 2)


@dataclass
class Group:
    """One group as the sequencer issues it: operations, elements and entries it touches."""
    name: str
    args: tuple
    value_pes: int
    basis_pes: int = 0
    value: frozenset = frozenset()
    left: frozenset = frozenset()
    right: frozenset = frozenset()
    reads: tuple = ()
    writes: tuple = ()


@dataclass
class Decision:
    """A decision point of um_gmd and the writes it waits for."""
    name: str
    value: frozenset = frozenset()
    entries: tuple = ()


@dataclass
class GmdResult:
    r: list
    q: list
    p: list
    rounds: int
    flags: int
    perm: int
    mean: int = 0
    trace: list = field(default_factory=list)


def float_key(word):
    """Order of internal floats by signed value."""
    sign, exponent, fraction = fp.unpack(word)
    if exponent == 0:
        return 0
    magnitude = (exponent << fp.FRAC_W) | fraction
    return -magnitude if sign else magnitude


def rank_deficient(diagonal, superdiagonal, rank_shift):
    """Exponent-only smallest-singular-value estimate of B more than p below its largest exponent.

    diagonal holds the words d_k, superdiagonal the (re, im) pairs of elements (k, k+1).
    """
    d = [fp.unpack(word)[1] for word in diagonal]
    e = [max(fp.unpack(part)[1] for part in element) for element in superdiagonal]
    if 0 in d:
        return True

    # Run l_k = D_k - max(0, E_(k-1) - l_(k-1)) and keep its minimum
    level = smallest = d[0]
    for exponent, above in zip(d[1:], e):
        level = exponent - max(0, above - level)
        smallest = min(smallest, level)
    return smallest + rank_shift < max(d + e)


def within_tolerance(mean, v_word):
    """|S_k| = |m - V_k| < 2^-TOL_EXP on the 32-bit fixed conversion of both."""
    difference = pe._to_wide(mean) - pe._to_wide(v_word)
    return abs(difference) < 1 << (pe.FIX_FRAC - TOL_EXP)


def bidiagonal_sequence(n):
    """Groups of the bidiagonalization in issue order."""
    groups = []
    for k in range(n):
        for r in range(k, n):
            groups.append(('LC2R', r, k))
        for pairs in qrd.r2z_tree(range(k, n), k):
            for s, t in pairs:
                groups.append(('LR2Z', s, t, k))
        if k <= n - 2:
            for c in range(k + 1, n):
                groups.append(('RC2R', k, c))
            for pairs in qrd.r2z_tree(range(k + 1, n), k + 1):
                for s, t in pairs:
                    groups.append(('RR2Z', k, s, t))
    return groups


def _last_pair(n, k):
    rounds = qrd.r2z_tree(range(k, n), k)
    pivot, target = rounds[-1][-1]
    return pivot, target


class _Context:
    def __init__(self, words, n):
        self.n = n
        self.value = qrd.as_matrix(words, n)
        self.left = qrd.identity(n)
        self.right = qrd.identity(n)
        self.scalars = [0] * SCALAR_ENTRIES
        self.trace = []
        self.mean = 0
        self.v_seen = {}

    def _add(self, name, args, value_pes, basis_pes=0, value=(), left=(), right=(),
             reads=(), writes=()):
        group = Group(name, args, value_pes, basis_pes, frozenset(value), frozenset(left),
                      frozenset(right), tuple(reads), tuple(writes))
        self._check(group)
        self.trace.append(group)

    def _check(self, group):
        # Check one word per bank and port
        banks = {}
        for r, c in group.value:
            bank = value_bank(r, c, self.n)
            if banks.setdefault(bank, (r, c)) != (r, c):
                raise AssertionError(f"{group.name}{group.args}: value bank {bank} read twice")
        for kind in (group.reads, group.writes):
            seen = {}
            for entry in kind:
                bank = entry % SCALAR_BANKS
                if seen.setdefault(bank, entry) != entry:
                    raise AssertionError(f"{group.name}{group.args}: scalar bank {bank} twice")
        if len(set(group.writes)) != len(group.writes):
            raise AssertionError(f"{group.name}{group.args}: entry written twice")
        if group.value_pes > 16 or group.basis_pes > 16:
            raise AssertionError(f"{group.name}{group.args}: too many PEs")

    def decide(self, name, value=(), entries=()):
        self.trace.append(Decision(name, frozenset(value), tuple(entries)))

    def _column(self, c):
        return [(i, c) for i in range(self.n)]

    # Bidiagonalization

    def left_c2r(self, r, k, final=False):
        n = self.n
        qrd.c2r(self.value, self.left, r, k, range(k + 1, n))
        writes = []
        if final:
            self.scalars[log_entry(k)] = self.value[k][k][0]
            writes = [log_entry(k)]
        self._add('LC2R', (r, k), n - k, n, value=[(r, c) for c in range(k, n)], left=[r],
                  writes=writes)

    def left_r2z(self, s, t, k, final=False):
        n = self.n
        qrd.r2z(self.value, self.left, s, t, k, range(k + 1, n))
        writes = []
        if final:
            self.scalars[log_entry(k)] = self.value[k][k][0]
            writes = [log_entry(k)]
        self._add('LR2Z', (s, t, k), 2 * (n - k) - 1, 2 * n,
                  value=[(row, c) for row in (s, t) for c in range(k, n)], left=[s, t],
                  writes=writes)

    def right_c2r(self, k, c):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[k][c][0], value[k][c][1])
        value[k][c] = [vec.x, 0]
        for r in range(k + 1, n):
            rot = pe.vpe('CROT', value[r][c][0], value[r][c][1], dir_word=vec.dir)
            value[r][c] = [rot.x, rot.y]
        for row in self.right:
            row[c][0], row[c][1] = pe.bpe(row[c][0], row[c][1], vec.dir, False)
        self._add('RC2R', (k, c), n - k, n, value=[(r, c) for r in range(k, n)], right=[c])

    def right_r2z(self, k, s, t):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[k][s][0], value[k][t][0])
        value[k][s][0] = vec.x
        value[k][t] = [0, 0]
        for r in range(k + 1, n):
            for part in (0, 1):
                rot = pe.vpe('CROT', value[r][s][part], value[r][t][part], dir_word=vec.dir)
                value[r][s][part] = rot.x
                value[r][t][part] = rot.y
        for row in self.right:
            for part in (0, 1):
                row[s][part], row[t][part] = pe.bpe(row[s][part], row[t][part], vec.dir, False)
        self._add('RR2Z', (k, s, t), 2 * (n - k) - 3, 2 * n,
                  value=[(r, c) for r in range(k, n) for c in (s, t)], right=[s, t])

    def bidiagonalize(self):
        n = self.n
        for group in bidiagonal_sequence(n):
            kind, args = group[0], group[1:]
            if kind == 'LC2R':
                self.left_c2r(*args, final=args == (n - 1, n - 1))
            elif kind == 'LR2Z':
                s, t, k = args
                self.left_r2z(*args, final=s == k and (k, t) == _last_pair(n, k))
            elif kind == 'RC2R':
                self.right_c2r(*args)
            else:
                self.right_r2z(*args)

    # Geometric mean

    def hlog(self, k):
        entry = log_entry(k)
        self.scalars[entry] = pe.vpe('HLOG', self.scalars[entry], 0).z
        self._add('HLOG', (k,), 1, reads=[entry], writes=[entry])

    def tree(self):
        n = self.n
        levels = tree_levels(n)
        nodes = [log_entry(i) if i < n else None for i in range(1 << levels)]
        for level in range(1, levels + 1):
            final = level == levels
            outputs = (MEAN,) if final else TREE_ENTRIES[level]
            results = []
            reads = []
            writes = []
            for j in range(len(nodes) // 2):
                first, second = nodes[2 * j], nodes[2 * j + 1]
                if first is None and second is None:
                    results.append(None)
                    continue
                x = self.scalars[first] if first is not None else 0
                y = self.scalars[second] if second is not None else 0
                if final and n & (n - 1):
                    word = pe.scale(x, y, n).x
                else:
                    word = pe.vpe('PRE', x, y, half=True).x
                reads += [entry for entry in (first, second) if entry is not None]
                writes.append(outputs[j])
                results.append((outputs[j], word))
            for item in results:
                if item is not None:
                    self.scalars[item[0]] = item[1]
            self._add('GMT', (level,), len(writes), reads=reads, writes=writes)
            nodes = [None if item is None else item[0] for item in results]
        self.mean = self.scalars[MEAN]

    def prefix(self, nodes):
        """W group and prefix levels, with the first round's EQA, EQB and EQC between them."""
        n, scalars = self.n, self.scalars
        mean = scalars[MEAN]
        updates = {v_entry(i + 1): pe.vpe('PRE', mean, scalars[log_entry(i)]).y
                   for i in range(n - 1)}
        updates[y_entry(0)] = pe.vpe('PRE', mean, mean).x
        for entry, word in updates.items():
            scalars[entry] = word
        self._add('GMW', (), n, reads=[MEAN] + [log_entry(i) for i in range(n - 1)],
                  writes=list(updates))
        interleaved = [lambda: [self.eqa(k) for k in nodes],
                       lambda: [self.eqb(k) for k in reversed(nodes)],
                       lambda: [self.eqc(k) for k in nodes]]
        distance = 1
        while True:
            if interleaved:
                interleaved.pop(0)()
            if distance >= n:
                break
            updates = {i: pe.vpe('PRE', scalars[i], scalars[i - distance]).x
                       for i in range(distance, n)}
            for entry, word in updates.items():
                scalars[entry] = word
            self._add('GMP', (distance,), len(updates), reads=list(range(n)),
                      writes=list(updates))
            distance *= 2
        while interleaved:
            interleaved.pop(0)()
        for k in range(1, n):
            self.v_seen[k] = scalars[v_entry(k)]

    # Equalization

    def eqa(self, k):
        t0, t1, _, _, _ = node_entries(k)
        a, c = self.value[k - 1][k - 1][0], self.value[k][k][0]
        result = pe.vpe('PRE', a, c)
        self.scalars[t0], self.scalars[t1] = result.x, result.y
        self._add('EQA', (k,), 1, value=[(k - 1, k - 1), (k, k)], writes=[t0, t1])

    def eqb(self, k):
        t0, t1, t2, t3, _ = node_entries(k)
        b = self.value[k - 1][k][0]
        first = pe.vpe('CVEC', self.scalars[t0], b)
        second = pe.vpe('CVEC', self.scalars[t1], b)
        self.scalars[t0], self.scalars[t2] = first.x, first.z
        self.scalars[t1], self.scalars[t3] = second.x, second.z
        self._add('EQB', (k,), 2, value=[(k - 1, k)], reads=[t0, t1], writes=[t0, t1, t2, t3])

    def eqc(self, k):
        t0, t1, t2, t3, _ = node_entries(k)
        magnitudes = pe.vpe('PRE', self.scalars[t0], self.scalars[t1], half=True)
        angles = pe.vpe('PRE', self.scalars[t2], self.scalars[t3], half=True)
        self.scalars[t0], self.scalars[t1] = magnitudes.x, magnitudes.y
        self.scalars[t2] = angles.x
        self._add('EQC', (k,), 2, reads=[t0, t1, t2, t3], writes=[t0, t1, t2])

    def eqt(self, k):
        t4 = node_entries(k)[4]
        source = MEAN if k == 1 else v_entry(k - 1)
        self.scalars[t4] = pe.vpe('HEXP', self.scalars[source], 0).x
        self._add('EQT', (k,), 1, reads=[source], writes=[t4])

    def target(self, k):
        """Entry that serves as t: the point of [s2, s1] nearest to t0."""
        t0, t1, _, _, t4 = node_entries(k)
        if float_key(self.scalars[t4]) > float_key(self.scalars[t0]):
            return t0
        if float_key(self.scalars[t4]) < float_key(self.scalars[t1]):
            return t1
        return t4

    def eqd(self, k, t_entry):
        t0, t1, _, t3, t4 = node_entries(k)
        t, s1, s2 = self.scalars[t_entry], self.scalars[t0], self.scalars[t1]
        low = pe.vpe('PRE', t, s2)
        high = pe.vpe('PRE', s1, t)
        self.scalars[t0], self.scalars[t1] = low.x, low.y
        self.scalars[t3], self.scalars[t4] = high.x, high.y
        self._add('EQD', (k, t_entry), 2, reads=sorted({t_entry, t0, t1}),
                  writes=[t0, t1, t3, t4])

    def eqe(self, k):
        t0, t1, _, t3, t4 = node_entries(k)
        alpha = pe.vpe('HGM', self.scalars[t0], self.scalars[t1]).x
        beta = pe.vpe('HGM', self.scalars[t3], self.scalars[t4]).x
        self.scalars[t0], self.scalars[t3] = alpha, beta
        self._add('EQE', (k,), 2, reads=[t0, t1, t3, t4], writes=[t0, t3])

    def eqf(self, k):
        t0, _, t2, t3, _ = node_entries(k)
        result = pe.vpe('CROTA', self.scalars[t0], self.scalars[t3], self.scalars[t2])
        self.scalars[t0], self.scalars[t3] = result.x, result.y
        self._add('EQF', (k,), 1, reads=[t0, t2, t3], writes=[t0, t3])

    def eqr(self, k):
        n, value = self.n, self.value
        t0, _, _, t3, _ = node_entries(k)
        vec = pe.vpe('CVEC', self.scalars[t0], self.scalars[t3])
        for i in range(k + 1):
            rot = pe.vpe('CROT', value[i][k - 1][0], value[i][k][0], dir_word=vec.dir)
            value[i][k - 1][0], value[i][k][0] = rot.x, rot.y
        for row in self.right:
            for part in (0, 1):
                row[k - 1][part], row[k][part] = pe.bpe(row[k - 1][part], row[k][part],
                                                        vec.dir, False)
        self._add('EQR', (k,), k + 2, 2 * n, value=[(i, c) for i in range(k + 1)
                                                    for c in (k - 1, k)],
                  right=[k - 1, k], reads=[t0, t3])

    def eql(self, k):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[k - 1][k - 1][0], value[k][k - 1][0])
        value[k - 1][k - 1][0] = vec.x
        value[k][k - 1] = [0, 0]
        self.scalars[v_entry(k)] = vec.x
        for c in range(k, n):
            rot = pe.vpe('CROT', value[k - 1][c][0], value[k][c][0], dir_word=vec.dir)
            value[k - 1][c][0], value[k][c][0] = rot.x, rot.y
        for row in self.left:
            for part in (0, 1):
                row[k - 1][part], row[k][part] = pe.bpe(row[k - 1][part], row[k][part],
                                                        vec.dir, False)
        self._add('EQL', (k,), n - k + 1, 2 * n,
                  value=[(r, c) for r in (k - 1, k) for c in range(k - 1, n)], left=[k - 1, k],
                  writes=[v_entry(k)])

    def equ0(self, j):
        entry = v_entry(j)
        self.scalars[entry] = pe.vpe('HLOG', self.scalars[entry], 0).z
        self._add('EQU0', (j,), 1, reads=[entry], writes=[entry])

    def equ1(self, j):
        word = pe.vpe('PRE', self.scalars[y_entry(j - 1)], self.scalars[v_entry(j)]).y
        self.scalars[v_entry(j)] = word
        self.v_seen[j] = word
        self._add('EQU1', (j,), 1, reads=[y_entry(j - 1), v_entry(j)], writes=[v_entry(j)])

    def eqy(self, nodes):
        nodes = [j for j in nodes if j <= self.n - 2]
        if not nodes:
            return
        mean = self.scalars[MEAN]
        for j in nodes:
            self.scalars[y_entry(j)] = pe.vpe('PRE', mean, self.scalars[v_entry(j)]).x
        self._add('EQY', tuple(nodes), len(nodes), reads=[MEAN] + [v_entry(j) for j in nodes],
                  writes=[y_entry(j) for j in nodes])

    def node_done(self, k):
        return within_tolerance(self.mean, self.v_seen[k])


def _fallback(words, n, flag):
    result = sqrd.run(words, n)
    column_map = result.column_map
    one = fp.ONE
    p = tuple(tuple((one if r == column_map[c] else 0, 0) for c in range(n)) for r in range(n))
    r = tuple(tuple(row) for row in result.r)
    return GmdResult(r, result.left, p, 0, 1 << flag, result.perm)


def run(words, n, rank_shift=RANK_SHIFT_RESET):
    """Bit-exact GMD of a normalized N x N matrix of complex words."""
    if not 2 <= n <= 8:
        raise ValueError("order must be 2 to 8")
    if job.has_zero_line(qrd.as_matrix(words, n)):
        return _fallback(words, n, job.FLAG_ZERO_LINE)

    context = _Context(words, n)
    context.bidiagonalize()

    # Test the rank on the exponents of B
    diagonal = [context.value[k][k][0] for k in range(n)]
    superdiagonal = [context.value[k][k + 1] for k in range(n - 1)]
    context.decide('RANK', value=[(k, k) for k in range(n)] + [(k, k + 1) for k in range(n - 1)])
    if rank_deficient(diagonal, superdiagonal, rank_shift):
        return _fallback(words, n, job.FLAG_RANK_FALLBACK)

    # Form the mean, the first sums and the first block SVDs
    odd = list(range(1, n, 2))
    for k in range(n):
        context.hlog(k)
    context.tree()
    context.prefix(odd)

    # Run the equalization rounds
    parity = 1
    rounds = 0
    flags = 0
    previous = []
    first = True
    while True:
        nodes = [k for k in range(1, n) if k % 2 == parity]
        if first:
            active = nodes
        else:
            context.decide('START', entries=[v_entry(k) for k in nodes])
            active = [k for k in nodes if not context.node_done(k)]
            for j in previous:
                context.equ0(j)
            for k in active:
                context.eqa(k)
            for j in previous:
                context.equ1(j)
            for k in active:
                context.eqb(k)
            for k in active:
                context.eqc(k)
        for k in active:
            context.eqt(k)

        # Decide the end and the targets
        inputs = [node_entries(k)[e] for k in active for e in (0, 1, 4)]
        inputs += [v_entry(j) for j in (range(1, n) if first else previous)]
        context.decide('ROUND', entries=inputs)
        if all(context.node_done(k) for k in range(1, n)):
            break
        if rounds == 2 * n:
            flags |= 1 << job.FLAG_ROUND_CAP
            break
        targets = {k: context.target(k) for k in active}
        for k in reversed(active):
            context.eqd(k, targets[k])
        for k in reversed(active):
            context.eqe(k)
        for k in reversed(active):
            context.eqf(k)
        for k in reversed(active):
            context.eqr(k)
        for k in reversed(active):
            context.eql(k)
        context.eqy(list(range(2, n, 2)) if first else previous)
        if active:
            rounds += 1
        previous = active
        first = False
        parity ^= 1

    return GmdResult(qrd.frozen(context.value), qrd.frozen(context.left),
                     qrd.frozen(context.right), rounds, flags, 0, context.mean, context.trace)


def gmd(words, n, rank_shift=RANK_SHIFT_RESET):
    """(R, Q, P, rounds, flags) of a normalized N x N matrix of complex words."""
    result = run(words, n, rank_shift)
    return result.r, result.q, result.p, result.rounds, result.flags
