# Singular value decomposition

from dataclasses import dataclass, field

from . import evd, fp, gmd, job, pe, qrd, sqrd

MODE_SVD = 4
SVD_SHIFT_RESET = 16
ITER_CAP_MAX = 64

# Ordering rounds the model allows before it calls the job stuck
ORDER_ROUND_LIMIT = 64

S1 = 's1'
S2 = 's2'

# Ordering by rounds of node operations, or by a map that the store unit applies
ORDER_ROUNDS = 'rounds'
ORDER_MAP = 'map'

# Right rotation from the GMD retarget groups, or straight from s1 and the angle w
NODE_RETARGET = 'retarget'
NODE_DIRECT = 'direct'

# Absolute floor of the convergence test, this much below 2^-d when enabled
FLOOR_MARGIN = 4


@dataclass
class Decision(gmd.Decision):
    """A round decision of um_gmd for an SVD context, with the elements it waits for."""
    parity: int = 0
    nodes: tuple = ()
    passed: tuple = ()
    targets: tuple = ()
    done: bool = False
    flags: int = 0


@dataclass
class SvdResult:
    sigma: list
    u: list
    v: list
    sweeps: int
    rounds: int
    order_rounds: int
    flags: int
    trace: list = field(default_factory=list)
    perm: int = 0
    # Value matrix before the clear groups
    iterate: list = None
    signs: int = 0

    @property
    def singular_values(self):
        return [self.sigma[i][i][0] for i in range(len(self.sigma))]


def magnitude_key(word):
    """Magnitude of an internal float as an unsigned integer of exponent and fraction."""
    return word & ((1 << fp.SIGN_BIT) - 1)


def node_passes(a, b, c, svd_shift, floor=None):
    """|b| <= 2^-d (|a| + |c|), the deflation comparison of EVD; a zero b always passes.

    With a floor f, b also passes when |b| < 2^-f on the block-normalized
    scale, where the largest singular value is at least 1.
    """
    if floor is not None and fp.unpack(b)[1] < fp.BIAS - floor:
        return True
    return evd.deflates(b, a, c, svd_shift)


def sweep_nodes(n, parity):
    return [k for k in range(1, n) if k % 2 == parity]


class _Context(gmd._Context):
    def __init__(self, words, n, node_rule=NODE_RETARGET):
        super().__init__(words, n)
        self.node_rule = node_rule

        # Copy of um_gmd, filled by the load steps
        self.diagonal = [self.value[i][i][0] for i in range(n)]
        self.upper = [0] + [self.value[k - 1][k][0] for k in range(1, n)]

    def _add(self, name, args, value_pes, basis_pes=0, value=(), left=(), right=(),
             reads=(), writes=()):
        super()._add(name, args, value_pes, basis_pes, value, left, right, reads, writes)
        for r, c in value:
            if r == c:
                self.diagonal[r] = self.value[r][r][0]
            elif c == r + 1:
                self.upper[c] = self.value[r][c][0]

    def check_copy(self):
        n = self.n
        if self.diagonal != [self.value[i][i][0] for i in range(n)] or \
                self.upper[1:] != [self.value[k - 1][k][0] for k in range(1, n)]:
            raise AssertionError("copy of um_gmd differs from the value memory")

    # Bidiagonalization, with CROTZ wherever the vectoring can see two zeros

    def left_c2r(self, r, k, final=False):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[r][k][0], value[r][k][1])
        value[r][k] = [vec.x, 0]
        for c in range(k + 1, n):
            value[r][c] = list(pe.crotz(value[r][c][0], value[r][c][1], vec.dir)[:2])
        for row in self.left:
            row[r] = list(pe.crotz(row[r][0], row[r][1], vec.dir, True)[:2])
        self._add('LC2R', (r, k), n - k, n, value=[(r, c) for c in range(k, n)], left=[r])

    def left_r2z(self, s, t, k, final=False):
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
        self._add('LR2Z', (s, t, k), 2 * (n - k) - 1, 2 * n,
                  value=[(row, c) for row in (s, t) for c in range(k, n)], left=[s, t])

    def right_c2r(self, k, c):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[k][c][0], value[k][c][1])
        value[k][c] = [vec.x, 0]
        for r in range(k + 1, n):
            value[r][c] = list(pe.crotz(value[r][c][0], value[r][c][1], vec.dir)[:2])
        for row in self.right:
            row[c] = list(pe.crotz(row[c][0], row[c][1], vec.dir)[:2])
        self._add('RC2R', (k, c), n - k, n, value=[(r, c) for r in range(k, n)], right=[c])

    def right_r2z(self, k, s, t):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[k][s][0], value[k][t][0])
        value[k][s][0] = vec.x
        value[k][t] = [0, 0]
        for r in range(k + 1, n):
            for part in (0, 1):
                rot = pe.crotz(value[r][s][part], value[r][t][part], vec.dir)
                value[r][s][part], value[r][t][part] = rot.x, rot.y
        for row in self.right:
            for part in (0, 1):
                rot = pe.crotz(row[s][part], row[t][part], vec.dir)
                row[s][part], row[t][part] = rot.x, rot.y
        self._add('RR2Z', (k, s, t), 2 * (n - k) - 3, 2 * n,
                  value=[(r, c) for r in range(k, n) for c in (s, t)], right=[s, t])

    # Node operation

    def eqr(self, k):
        n, value = self.n, self.value
        t0, _, _, t3, _ = gmd.node_entries(k)
        vec = pe.vpe('CVEC', self.scalars[t0], self.scalars[t3])
        for i in range(k + 1):
            rot = pe.crotz(value[i][k - 1][0], value[i][k][0], vec.dir)
            value[i][k - 1][0], value[i][k][0] = rot.x, rot.y
        for row in self.right:
            for part in (0, 1):
                rot = pe.crotz(row[k - 1][part], row[k][part], vec.dir)
                row[k - 1][part], row[k][part] = rot.x, rot.y
        self._add('EQR', (k,), k + 2, 2 * n,
                  value=[(i, c) for i in range(k + 1) for c in (k - 1, k)],
                  right=[k - 1, k], reads=[t0, t3])

    def eql(self, k):
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[k - 1][k - 1][0], value[k][k - 1][0])
        value[k - 1][k - 1][0] = vec.x
        value[k][k - 1] = [0, 0]
        for c in range(k, n):
            rot = pe.crotz(value[k - 1][c][0], value[k][c][0], vec.dir)
            value[k - 1][c][0], value[k][c][0] = rot.x, rot.y
        for row in self.left:
            for part in (0, 1):
                rot = pe.crotz(row[k - 1][part], row[k][part], vec.dir)
                row[k - 1][part], row[k][part] = rot.x, rot.y
        self._add('EQL', (k,), n - k + 1, 2 * n,
                  value=[(r, c) for r in (k - 1, k) for c in range(k - 1, n)],
                  left=[k - 1, k])

    def eqlb(self, k):
        """Bottom-up left group: vector column k into a_kk, rows k and k - 1 in lockstep."""
        n, value = self.n, self.value
        vec = pe.vpe('CVEC', value[k][k][0], value[k - 1][k][0])
        value[k][k][0] = vec.x
        value[k - 1][k] = [0, 0]

        # Keep only the upper result of column k - 1
        # The lower one is the CORDIC residual that the group clears.
        rot = pe.crotz(value[k][k - 1][0], value[k - 1][k - 1][0], vec.dir)
        value[k - 1][k - 1][0] = rot.y
        value[k][k - 1] = [0, 0]

        for c in range(k + 1, n):
            rot = pe.crotz(value[k][c][0], value[k - 1][c][0], vec.dir)
            value[k][c][0], value[k - 1][c][0] = rot.x, rot.y
        for row in self.left:
            for part in (0, 1):
                rot = pe.crotz(row[k][part], row[k - 1][part], vec.dir)
                row[k][part], row[k - 1][part] = rot.x, rot.y
        self._add('EQLB', (k,), n - k + 1, 2 * n,
                  value=[(r, c) for r in (k - 1, k) for c in range(k - 1, n)],
                  left=[k - 1, k])

    def eqfs(self, k, target):
        """CROTA of (s1, zero) or (zero, s1) by w: v along the right singular vector of t."""
        t0, _, t2, t3, _ = gmd.node_entries(k)
        s1 = self.scalars[t0]
        x, y = (s1, 0) if target == S1 else (0, s1)
        result = pe.vpe('CROTA', x, y, self.scalars[t2])
        self.scalars[t0], self.scalars[t3] = result.x, result.y
        self._add('EQFS', (k, target), 1, reads=[t0, t2], writes=[t0, t3])

    def node_round(self, nodes, targets):
        """Node groups of one round in the GMD issue order; targets[k] is S1 or S2."""
        for k in nodes:
            self.eqa(k)
        for k in reversed(nodes):
            self.eqb(k)
        for k in nodes:
            self.eqc(k)
        if self.node_rule == NODE_DIRECT:
            for k in reversed(nodes):
                self.eqfs(k, targets[k])
        else:
            for k in reversed(nodes):
                t0, t1 = gmd.node_entries(k)[:2]
                self.eqd(k, t0 if targets[k] == S1 else t1)
            for k in nodes:
                self.eqe(k)
            for k in reversed(nodes):
                self.eqf(k)
        for k in nodes:
            self.eqr(k)
        for k in reversed(nodes):
            if targets[k] == S1:
                self.eql(k)
            else:
                self.eqlb(k)

    # Decisions

    def decide(self, name, parity, nodes, waits=None, **answer):
        self.check_copy()
        waits = nodes if waits is None else waits
        elements = {(k - 1, k - 1) for k in waits} | {(k, k) for k in waits}
        elements |= {(k - 1, k) for k in waits}
        decision = Decision(name, frozenset(elements), (), parity, tuple(nodes), **answer)
        self.trace.append(decision)
        return decision

    def out_of_order(self, k):
        return magnitude_key(self.diagonal[k - 1]) < magnitude_key(self.diagonal[k])

    def target(self, k):
        """s2 moves the larger value down, s1 moves it up, so every pair swaps."""
        return S1 if self.out_of_order(k) else S2

    # End groups

    def sign(self, k):
        vec = pe.vpe('CVEC', self.value[k][k][0], self.value[k][k][1])
        self.value[k][k] = [vec.x, 0]
        for row in self.left:
            row[k] = list(pe.crotz(row[k][0], row[k][1], vec.dir, True)[:2])
        self._add('SGN', (k,), 1, self.n, value=[(k, k)], left=[k])

    def clear(self, k):
        for c in range(k + 1, self.n):
            self.value[k][c] = [0, 0]
        self._add('SCLR', (k,), 0, value=[(k, c) for c in range(k + 1, self.n)])


def descending_map(diagonal):
    """Positions by falling magnitude, equal magnitudes in position order."""
    return sorted(range(len(diagonal)), key=lambda i: (-magnitude_key(diagonal[i]), i))


def mapped(sigma, left, right, column_map):
    """Sigma, U and V as the store unit writes them under a column map."""
    n = len(column_map)
    sigma_out = [[sigma[column_map[r]][column_map[r]] if r == c else (0, 0) for c in range(n)]
                 for r in range(n)]
    left_out = [[left[r][column_map[c]] for c in range(n)] for r in range(n)]
    right_out = [[right[r][column_map[c]] for c in range(n)] for r in range(n)]
    return sigma_out, left_out, right_out


def run(words, n, svd_shift=SVD_SHIFT_RESET, iter_cap=ITER_CAP_MAX, ordering=ORDER_ROUNDS,
        node_rule=NODE_RETARGET, floor=False):
    """Bit-exact SVD of a normalized N x N matrix of complex words."""
    if not 2 <= n <= 8:
        raise ValueError("order must be 2 to 8")
    if not 1 <= iter_cap <= ITER_CAP_MAX:
        raise ValueError("sweep cap must be 1 to 64")
    context = _Context(words, n, node_rule)
    floor_shift = svd_shift + FLOOR_MARGIN if floor else None
    flags = 1 << job.FLAG_ZERO_LINE if job.has_zero_line(context.value) else 0
    context.bidiagonalize()

    # Run sweep rounds until N rounds in a row pass
    parity = 1
    rounds = 0
    passing = 0
    while True:
        nodes = sweep_nodes(n, parity)
        passed = [k for k in nodes if node_passes(context.diagonal[k - 1], context.upper[k],
                                                  context.diagonal[k], svd_shift, floor_shift)]
        passing = passing + 1 if len(passed) == len(nodes) else 0
        if passing >= n:
            context.decide('ROUND', parity, nodes, passed=tuple(passed), done=True,
                           flags=flags)
            break
        if rounds == iter_cap * n:
            flags |= 1 << job.FLAG_ITER_CAP
            context.decide('ROUND', parity, nodes, passed=tuple(passed), done=True,
                           flags=flags)
            return SvdResult(qrd.frozen(context.value), qrd.frozen(context.left),
                             qrd.frozen(context.right), iter_cap, rounds, 0, flags,
                             context.trace, 0, qrd.frozen(context.value))
        targets = {k: context.target(k) for k in nodes}
        context.decide('ROUND', parity, nodes, passed=tuple(passed),
                       targets=tuple(targets[k] for k in nodes), flags=flags)
        context.node_round(nodes, targets)
        rounds += 1
        parity ^= 1

    # Sort the diagonal by odd-even transposition
    order_rounds = 0
    quiet = 2 if ordering == ORDER_MAP else 0
    while quiet < 2:
        if order_rounds == ORDER_ROUND_LIMIT:
            raise AssertionError(f"ordering did not end within {ORDER_ROUND_LIMIT} rounds")
        nodes = sweep_nodes(n, parity)
        active = [k for k in nodes if context.out_of_order(k)]
        context.decide('ORDER', parity, active, waits=nodes, targets=tuple(S1 for _ in active),
                       done=not active and quiet == 1, flags=flags)
        if active:
            context.node_round(active, {k: S1 for k in active})
            quiet = 0
        else:
            quiet += 1
        order_rounds += 1
        parity ^= 1

    # Make the diagonal non-negative and clear what is left above it
    negative = [k for k in range(n) if fp.unpack(context.value[k][k][0])[0]
                and not fp.is_zero(context.value[k][k][0])]
    for k in negative:
        context.sign(k)
    iterate = qrd.frozen(context.value)
    for k in range(n - 1):
        context.clear(k)

    sweeps = -(-rounds // n)
    sigma, left, right = (qrd.frozen(context.value), qrd.frozen(context.left),
                          qrd.frozen(context.right))
    perm = 0
    if ordering == ORDER_MAP:
        column_map = descending_map(context.diagonal)
        context.decide('MAP', parity, [], targets=tuple(column_map), done=True, flags=flags)
        sigma, left, right = mapped(sigma, left, right, column_map)
        perm = sqrd.encode_perm(column_map)
    return SvdResult(sigma, left, right, sweeps, rounds, order_rounds, flags, context.trace,
                     perm, iterate, len(negative))


def svd_decompose(words, order, svd_shift=SVD_SHIFT_RESET, iter_cap=ITER_CAP_MAX, **options):
    """(Sigma, U, V, sweeps, flags) of a normalized N x N matrix of complex words."""
    result = run(words, order, svd_shift, iter_cap, **options)
    return result.sigma, result.u, result.v, result.sweeps, result.flags


# Job level

def region_size(order, out_fmt):
    return job.matrix_bytes(order, out_fmt) * 3


def validate(desc, win_base, win_limit):
    """Job-queue checks of an SVD descriptor, in the precedence of job.validate."""
    if desc.mode != MODE_SVD:
        return job.validate(desc, win_base, win_limit)
    if desc.in_fmt == 3:
        return job.ST_BAD_MODE
    if not 2 <= desc.order <= 8:
        return job.ST_BAD_ORDER
    if not 1 <= desc.iter_cap <= ITER_CAP_MAX:
        return job.ST_BAD_ITER_CAP
    if desc.in_addr % job.BEAT_BYTES or desc.out_addr % job.BEAT_BYTES:
        return job.ST_MISALIGNED
    ranges = ((desc.in_addr, job.input_size(desc.order, desc.in_fmt)),
              (desc.out_addr, region_size(desc.order, desc.out_fmt)))
    for start, length in ranges:
        end = start + length
        if end > 1 << job.ADDR_W or start < win_base or end > win_limit:
            return job.ST_WINDOW
    return job.ST_OK


def run_job(desc, read, win_base, win_limit, index=0, svd_shift=SVD_SHIFT_RESET, **options):
    """Whole SVD job: validation, read, screening, decomposition, store and record.

    Jobs of other modes go to job.run_job. The region holds Sigma scaled by
    the block exponent, then U and V, in the GMD layout. Options (ordering,
    node_rule, floor) go to run.
    """
    if not isinstance(desc, job.Descriptor):
        desc = job.Descriptor.from_bytes(desc)
    if desc.mode != MODE_SVD:
        return job.run_job(desc, read, win_base, win_limit, index)
    index &= 0xFFFF

    status = validate(desc, win_base, win_limit)
    if status != job.ST_OK:
        return job.JobResult(desc, index, status,
                             record=job.failed_record(desc.tag, index, status))

    reads, data, read_error = job._read_input(desc, read)
    if read_error:
        return job.JobResult(desc, index, job.ST_READ_ERROR, reads=reads,
                             record=job.failed_record(desc.tag, index, job.ST_READ_ERROR))
    loaded = job.load(desc, data)
    if loaded.status != job.ST_OK:
        return job.JobResult(desc, index, loaded.status, reads=reads,
                             record=job.failed_record(desc.tag, index, loaded.status))

    result = run(loaded.words, desc.order, svd_shift, desc.iter_cap, **options)
    matrices = [result.sigma, result.u, result.v]
    region, store_flags = job.store_region(matrices, desc.out_fmt, loaded.scale)
    flags = loaded.flags | result.flags | store_flags
    writes = []
    offset = 0
    for addr, length in job.split_bursts(desc.out_addr, len(region)):
        writes.append((addr, region[offset:offset + length]))
        offset += length
    factors = {'Sigma': result.sigma, 'U': result.u, 'V': result.v, 'sweeps': result.sweeps,
               'rounds': result.rounds, 'order_rounds': result.order_rounds}
    return job.JobResult(desc, index, job.ST_OK, flags, loaded.words, loaded.scale, factors,
                         region, reads, writes,
                         job.Record(tag=desc.tag, index=index, status=job.ST_OK, flags=flags,
                                    perm=result.perm, iterations=result.sweeps))


def decode_region(region, order, out_fmt):
    """NumPy Sigma, U and V of an SVD output region."""
    return job.decode_region(region, job.MODE_GMD, order, out_fmt)


def to_numpy(result, scale=0):
    """(Sigma, U, V) of a result as NumPy matrices, Sigma scaled by 2^scale."""
    return (job.words_to_numpy(result.sigma, scale), job.words_to_numpy(result.u),
            job.words_to_numpy(result.v))


def reconstruct(result, scale=0):
    sigma, u, v = to_numpy(result, scale)
    return u @ sigma @ v.conj().T

