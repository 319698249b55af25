Sorted QRD, EVD and GMD
=======================

This chapter specifies the decompositions that reuse the QRD machinery of
the compute core. The current release runs plain QRD only. A job of any
other mode passes validation and then completes with ``ST_UNSUPPORTED``
without touching memory.

Sorted QRD
----------

Sorted QRD computes A P = Q R, where P is a column permutation. Before
column step k, the remaining column of least norm becomes column k, and a
tie goes to the lower original column index. The context keeps a column map
m, where m[j] is the original column at position j. The map starts as the
identity, and no data ever moves: every group names columns by position and
reaches memory column m[j]. All value operations of sorted QRD are row
operations, so the bank rule of the compute core holds for every map.

Groups
~~~~~~

Sorted QRD uses the ``C2R`` and ``R2Z`` groups of QRD and five groups of its
own. Each of the five is one group with one value PE per column it names, no
basis PE, and no direction output that anything replays. Their results go
to the right-basis memory P, which sorted QRD uses as scratch space, and to
scalar entries 0 to 7, where entry c holds the norm of original column c.

.. list-table::
   :header-rows: 1

   * - Group
     - Columns c (original index)
     - Operation and result
   * - ``MAG(r)``
     - every column 0 to N - 1
     - ``CVEC`` on (Re v_rc, Im v_rc), x_o to Re p_rc
   * - ``NRM(s, t)``
     - every column 0 to N - 1
     - ``CVEC`` on (Re p_sc, Re p_tc), x_o to Re p_sc
   * - ``NRMF(s, t)``
     - every column 0 to N - 1
     - ``CVEC`` on (Re p_sc, Re p_tc), x_o to scalar entry c
   * - ``DMAG(k)``
     - m[k + 1] to m[N - 1]
     - ``CVEC`` on (Re v_kc, Im v_kc), x_o to Re p_kc
   * - ``DPRE(k)``
     - m[k + 1] to m[N - 1]
     - ``PRE`` without halving on (scalar entry c, Re p_kc), x_o to Re p_kc
       and y_o to Im p_kc
   * - ``DHGM(k)``
     - m[k + 1] to m[N - 1]
     - ``HGM`` on (Re p_kc, Im p_kc), x_o to scalar entry c

A write to P touches only the part that the table names. ``DPRE`` gives
n + r and n - r, and ``HGM`` returns zero when either is not positive, so a
downdated norm is clamped at zero. Every column of ``NRMF`` and ``DHGM`` is
written in one step, because the pivot choice takes all of its candidates
from one writeback.

Sequence
~~~~~~~~

The sequence of order N is:

1. ``MAG(r)`` for r = 0 to N - 1.
2. The norm tree. Its rounds, pairs and pivots are those of the R2Z tree of
   QRD for column 0, that is over the row list (0, 1, ..., N - 1). Each pair
   (s, t) runs ``NRM(s, t)``, except the single pair of the last round,
   which runs ``NRMF(s, t)``. The survivor is always row 0.
3. Pivot choice for position 0.
4. For k = 0 to N - 1, column step k: the ``C2R`` groups and the R2Z tree of
   QRD column step k, with pivot column m[k] and active columns m[k + 1] to
   m[N - 1]. The basis memory L takes the same row operations as in QRD.
   Then, if k is at most N - 3, ``DMAG(k)``, ``DPRE(k)``, ``DHGM(k)`` and
   the pivot choice for position k + 1.

Position N - 1 needs no choice, because one column is left. For N = 2 the
sequence is ``MAG(0)``, ``MAG(1)``, ``NRMF(0, 1)``, the pivot choice for
position 0, and the two column steps.

Pivot choice
~~~~~~~~~~~~

The pivot choice for position j takes the norms written by the ``NRMF`` or
``DHGM`` group just before it, that is the scalar entries of the original
columns m[j] to m[N - 1]. Norms are never negative, so they are compared as
unsigned 26-bit integers made of the exponent and fraction fields. The
column p with the least norm wins, and on equal norms the lower original
index wins. The map then swaps the entries at position j and at the
position that holds p. The context issues nothing while it waits for the
choice.

Results
~~~~~~~

R is written with its columns in pivot order. Element (r, j) of the output
R is element (r, m[j]) of the value memory after the last column step. Q is
the left-basis memory, as in QRD. The ``perm`` field of the completion
record holds m[j] in bits 3j + 2 to 3j for j below N, and zero in the
positions from N to 7, so that column j of A P is column m[j] of A.

An all-zero matrix, or any zero column, gives zero norms. Ties then keep
the lower original index, so the all-zero matrix returns the identity
permutation, a zero R, the Q that the QRD groups produce from zero operands,
and ``FLAG_ZERO_LINE`` from the load unit's screening. A rank-deficient
matrix needs no special case. Its R is singular, with zero or near-zero
diagonal elements wherever the pivot order places the dependent columns.

EVD
---

EVD computes C = U Lambda U^H of the Hermitian part of the input (the load
unit mirrors the upper triangle and clears the imaginary part of the
diagonal). Tridiagonal reduction applies two-sided C2R and R2Z groups and
leaves a real symmetric tridiagonal T in the value memory, with U in L.

Shifted QR then runs on the active window [lo, hi]. One iteration subtracts
the shift mu from the window's diagonal, runs a chain of R2Z groups on
adjacent rows with their directions written to the direction store, replays
the stored directions on the columns (RQ), and adds mu back. The shift is the
Rayleigh quotient t_hh or, when the descriptor selects it, the Wilkinson
shift (the eigenvalue of the trailing 2 x 2 block nearer to t_hh, from one
``CVEC`` and pre-adds, with no divide).

Deflation compares magnitudes. The off-diagonal element e_k between t_kk and
t_(k+1)(k+1) deflates when

  |e_k| <= 2^-d x (|t_kk| + |t_(k+1)(k+1)|)

with d from the tolerance register. Both diagonal magnitudes are used,
because a signed sum of two negative or opposite eigenvalues would never let
an already diagonal window deflate. A deflated element is set to zero and
the window shrinks. The job ends when the window is empty, or when the
iteration count reaches the descriptor's cap (1 to 64). A job that reaches
its cap returns its last iterate with ``FLAG_ITER_CAP``. Eigenvalues are
returned on the diagonal in the order the iteration leaves them, and the
record's ``iterations`` field gives the count.

GMD
---

GMD computes H = Q R P^H, where R is upper triangular and every diagonal
element equals r, the geometric mean of the singular values.

Bidiagonalization alternates left groups on column k (Q in lockstep,
mirrored as in QRD) and right groups on row k, and leaves a real
non-negative bidiagonal B. A right group rotates columns of the value
matrix, and P receives the same column rotation without mirroring, so that
P holds P and not its conjugate. Then r = exp((1/N) sum ln b_kk): ``HLOG``
of each diagonal element, a sum tree of ``PRE`` operations, a scaling by
the constant 1/N, and ``HEXP``. For N = 2, 4 and 8 the scaling is the
halving of the sum tree. For the other orders it needs a scaling operation
that reuses the gain multiplier with a constant chosen by N, which is added
to the PE together with GMD.

Equalization works on adjacent pairs so R stays upper triangular. With
l_i = ln(d_i / r) and the prefix sums S_k = l_0 + ... + l_(k-1)
(S_0 = S_N = 0), an operation on the pair (k - 1, k) changes only S_k and
can move it anywhere in the interval set by the block's two singular values.
A round takes the nodes of one parity, moves each S_k to the point of its
interval nearest zero, and skips nodes already at zero. The job ends when
every S_k is zero within tolerance, or after 2N rounds with
``FLAG_ROUND_CAP``. Odd N needs no special case, because the nodes and not
the diagonal elements are paired.

A zero row or column found by the load unit sends a GMD job straight to
sorted QRD. A bidiagonal whose smallest diagonal element is below 2^-p times
its largest (p from the tolerance register) restarts the job once as sorted
QRD on its re-read input, keeping its context. Either way the job returns Q,
R and the permutation matrix P with ``FLAG_RANK_FALLBACK`` (or
``FLAG_ZERO_LINE``), still satisfying H = Q R P^H.

Rate measurement
----------------

A sustained rate is the interval from the first to the last completion
record of a batch divided by the batch size minus one, with the memory model
at 100 cycles of read and write latency. This is how the 4x4 QRD target is
measured, and the rate test also prints the interval from the first doorbell
write to the last record divided by the batch size, which includes the time
to fill the contexts.

For order-8 GMD the fill time matters, because a slot of 546 jobs is only
about nine waves of 64. Measuring from the first record would leave out the
first wave and pass an engine that misses the slot. The GMD rate is
therefore measured from the first doorbell write of the batch to its last
record, divided by the number of jobs, over a 64-job batch, and a 546-job
batch is also run against 136,500 cycles.
