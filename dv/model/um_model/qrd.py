# QR decomposition

from . import pe


def as_matrix(words, n):
    """N x N list of mutable [re, im] words from a nested or flat list."""
    if len(words) == n * n and not isinstance(words[0], list):
        rows = [words[r * n:(r + 1) * n] for r in range(n)]
    else:
        rows = words
    if len(rows) != n or any(len(row) != n for row in rows):
        raise ValueError(f"expected an {n} x {n} matrix")
    return [[[word[0], word[1]] for word in row] for row in rows]


def identity(n):
    one = pe.fp.ONE
    return [[[one if r == c else 0, 0] for c in range(n)] for r in range(n)]


def frozen(matrix):
    return [[(word[0], word[1]) for word in row] for row in matrix]


def c2r(value, left, r, k, columns):
    """C2R(r, k): make element (r, k) real, rotating row r and column r of L."""
    vec = pe.vpe('CVEC', value[r][k][0], value[r][k][1])
    value[r][k] = [vec.x, 0]
    for c in columns:
        rot = pe.vpe('CROT', value[r][c][0], value[r][c][1], dir_word=vec.dir)
        value[r][c] = [rot.x, rot.y]
    for row in left:
        row[r][0], row[r][1] = pe.bpe(row[r][0], row[r][1], vec.dir, True)
    return vec.dir


def r2z(value, left, s, t, k, columns):
    """R2Z(s, t, k): null element (t, k) against pivot (s, k), rotating rows and L columns s, t."""
    vec = pe.vpe('CVEC', value[s][k][0], value[t][k][0])
    value[s][k][0] = vec.x
    value[t][k] = [0, 0]
    for c in columns:
        for part in (0, 1):
            rot = pe.vpe('CROT', value[s][c][part], value[t][c][part], dir_word=vec.dir)
            value[s][c][part] = rot.x
            value[t][c][part] = rot.y
    for row in left:
        for part in (0, 1):
            row[s][part], row[t][part] = pe.bpe(row[s][part], row[t][part], vec.dir, False)
    return vec.dir


def r2z_tree(rows, k):
    """R2Z pairs (pivot, target) of the tree over a row list, round by round."""
    rounds = []
    current = list(rows)
    while len(current) > 1:
        carried = [] if len(current) % 2 == 0 else [current[0]]
        start = len(carried)
        pairs = []
        survivors = []
        for i in range((len(current) - start) // 2):
            first, second = current[start + 2 * i], current[start + 2 * i + 1]
            position = start + i
            parity = k % 2 if position % 2 == 0 else 1 - k % 2
            pivot, target = (first, second) if first % 2 == parity else (second, first)
            pairs.append((pivot, target))
            survivors.append(pivot)
        rounds.append(pairs)
        current = carried + survivors
    return rounds


def qrd_sequence(n):
    """Group sequence of QRD: ('C2R', r, k) and ('R2Z', s, t, k) in issue order."""
    groups = []
    for k in range(n):
        for r in range(k, n):
            groups.append(('C2R', r, k))
        for pairs in r2z_tree(range(k, n), k):
            for s, t in pairs:
                groups.append(('R2Z', s, t, k))
    return groups


def qrd(words, n):
    """Bit-exact QRD of a normalized N x N matrix of complex words: returns (R, Q)."""
    value = as_matrix(words, n)
    left = identity(n)
    for group in qrd_sequence(n):
        k = group[-1]
        columns = range(k + 1, n)
        if group[0] == 'C2R':
            c2r(value, left, group[1], k, columns)
        else:
            r2z(value, left, group[1], group[2], k, columns)
    return frozen(value), frozen(left)
