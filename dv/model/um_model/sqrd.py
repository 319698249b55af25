# Sorted QR decomposition

from dataclasses import dataclass

from . import fp, pe, qrd

SCALAR_ENTRIES = 8
PERM_BITS = 3
NORM_MASK = (1 << (fp.EXP_W + fp.FRAC_W)) - 1


@dataclass
class SortedResult:
    """State of a context after sorted QRD, and its outputs."""
    value: list
    left: list
    right: list
    scalars: list
    column_map: list
    groups: list

    @property
    def r(self):
        """R with its columns in pivot order, as the store unit writes it."""
        return [[row[c] for c in self.column_map] for row in self.value]

    @property
    def perm(self):
        return encode_perm(self.column_map)


def encode_perm(column_map):
    """Record perm field: m[j] in bits 3j + 2 to 3j."""
    value = 0
    for position, column in enumerate(column_map):
        value |= column << (PERM_BITS * position)
    return value


def decode_perm(perm, n):
    return [(perm >> (PERM_BITS * j)) & ((1 << PERM_BITS) - 1) for j in range(n)]


def norm_tree(n):
    """Norm tree rounds: the R2Z tree of QRD column 0 over rows 0 to N - 1."""
    return qrd.r2z_tree(range(n), 0)


def norm_key(word, column):
    """Pivot order: least 26-bit unsigned norm, then lower original index."""
    return (word & NORM_MASK, column)


class _Context:
    def __init__(self, words, n):
        self.n = n
        self.value = qrd.as_matrix(words, n)
        self.left = qrd.identity(n)
        self.right = qrd.identity(n)
        self.scalars = [0] * SCALAR_ENTRIES
        self.column_map = list(range(n))
        self.groups = []

    # Norm groups

    def mag(self, r):
        self.groups.append(('MAG', r))
        for c in range(self.n):
            self.right[r][c][0] = pe.vpe('CVEC', *self.value[r][c]).x

    def nrm(self, s, t, final):
        self.groups.append(('NRMF' if final else 'NRM', s, t))
        results = [pe.vpe('CVEC', self.right[s][c][0], self.right[t][c][0]).x
                   for c in range(self.n)]
        for c, result in enumerate(results):
            if final:
                self.scalars[c] = result
            else:
                self.right[s][c][0] = result

    # Downdate groups

    def remaining(self, k):
        return self.column_map[k + 1:]

    def dmag(self, k):
        self.groups.append(('DMAG', k))
        for c in self.remaining(k):
            self.right[k][c][0] = pe.vpe('CVEC', *self.value[k][c]).x

    def dpre(self, k):
        self.groups.append(('DPRE', k))
        for c in self.remaining(k):
            result = pe.vpe('PRE', self.scalars[c], self.right[k][c][0], half=False)
            self.right[k][c] = [result.x, result.y]

    def dhgm(self, k):
        self.groups.append(('DHGM', k))
        results = {c: pe.vpe('HGM', *self.right[k][c]).x for c in self.remaining(k)}
        for c, result in results.items():
            self.scalars[c] = result

    # Pivot choice and column steps

    def choose(self, j):
        candidates = self.column_map[j:]
        pivot = min(candidates, key=lambda c: norm_key(self.scalars[c], c))
        self.groups.append(('PIVOT', j, pivot))
        position = self.column_map.index(pivot)
        self.column_map[j], self.column_map[position] = pivot, self.column_map[j]

    def column_step(self, k):
        pivot = self.column_map[k]
        columns = self.remaining(k)
        for r in range(k, self.n):
            self.groups.append(('C2R', r, k))
            qrd.c2r(self.value, self.left, r, pivot, columns)
        for pairs in qrd.r2z_tree(range(k, self.n), k):
            for s, t in pairs:
                self.groups.append(('R2Z', s, t, k))
                qrd.r2z(self.value, self.left, s, t, pivot, columns)


def run(words, n):
    """Bit-exact sorted QRD of a normalized N x N matrix of complex words."""
    context = _Context(words, n)

    # Column norms
    for r in range(n):
        context.mag(r)
    rounds = norm_tree(n)
    for number, pairs in enumerate(rounds):
        for s, t in pairs:
            context.nrm(s, t, final=number == len(rounds) - 1)
    context.choose(0)

    # Column steps with downdated norms
    for k in range(n):
        context.column_step(k)
        if k <= n - 3:
            context.dmag(k)
            context.dpre(k)
            context.dhgm(k)
            context.choose(k + 1)

    return SortedResult(qrd.frozen(context.value), qrd.frozen(context.left),
                        qrd.frozen(context.right), list(context.scalars),
                        list(context.column_map), context.groups)


def sorted_qrd(words, n):
    """(value memory, left basis, column map) after sorted QRD of normalized words."""
    result = run(words, n)
    return result.value, result.left, result.column_map
