Sorted QRD, EVD and GMD
=======================

This chapter specifies the decompositions that reuse the QRD machinery of
the compute core: sorted QRD, EVD and GMD, each of every order from 2 to 8.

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

Sorted QRD uses the ``C2R`` and ``R2Z`` groups of QRD and six groups of its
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

EVD computes C = U Lambda U^H, where C is Hermitian, Lambda is real
diagonal and U is unitary. The load unit first screens the input for
asymmetry (``ST_NOT_HERMITIAN`` under ``TOL.HERM_SHIFT``, see the screening
rules in ``doc/interface.rst``) and then writes the Hermitian part of the
input into the value memory V, as the block-exponent normalization section
of ``doc/arithmetic.rst`` defines it. C below is always that Hermitian part.
The left-basis memory L starts as the identity and ends as U. A job runs a
tridiagonal reduction, which leaves a real symmetric tridiagonal T in V, and
then shifted QR iterations on an active window of T until every
off-diagonal element has deflated or the iteration cap is reached.

The groups of EVD follow a fixed order for every job of an order, except
for the windows and the Wilkinson side, which ``um_evd`` chooses at
decision points. Every group reads and writes
each bank of V, L, the scalar file and the direction store at most once,
and every group that touches two rows or two columns pairs opposite
parities, so the bank rule of the compute core holds for every order from 2
to 8.

Below, v_rc is element (r, c) of V, t_kk is the diagonal of T and e_k is
the off-diagonal element at (k + 1, k) and (k, k + 1).

Tridiagonal reduction
~~~~~~~~~~~~~~~~~~~~~

Reduction step k, for k = 0 to N - 2, clears column k below row k + 1 with
row groups on rows k + 1 to N - 1, and then applies the same rotations to
the columns. The row groups are the ``C2R`` and ``R2Z`` groups of QRD column
step k, on rows k + 1 to N - 1 instead of k to N - 1, and each writes its
direction word to the direction store. The column groups have no vectoring
operation. They replay the stored words on columns k + 1 to N - 1.

.. list-table::
   :header-rows: 1

   * - Group
     - Value PEs
     - Basis PEs
     - Operation
   * - ``TC2R(r, k)``
     - N - k
     - N
     - ``CVEC`` on (Re v_rk, Im v_rk), x_o to Re v_rk, Im v_rk cleared, the
       word to direction entry r. ``CROTZ`` in lockstep on (Re v_rc, Im v_rc)
       for c = k + 1 to N - 1, in place. The basis PEs rotate column r of L
       with ``CROTZ``, mirrored.
   * - ``TR2Z(s, t, k)``
     - 2 (N - k) - 1
     - 2N
     - ``CVEC`` on (Re v_sk, Re v_tk), x_o to Re v_sk, v_tk cleared, the
       word to direction entry 8 + t. ``CROTZ`` in lockstep on
       (Re v_sc, Re v_tc) and (Im v_sc, Im v_tc) for c = k + 1 to N - 1,
       x_o to row s and y_o to row t. The basis PEs rotate columns s and t
       of L with ``CROTZ``, not mirrored.
   * - ``CC2R(r, k)``
     - N - k - 1, plus 1 for r = k + 1
     - 0
     - ``CROTZ`` replaying direction entry r, mirrored, on
       (Re v_ir, Im v_ir) for i = k + 1 to N - 1, in place. For r = k + 1,
       a ``COPY`` on (Re v_(k+1)k, zero) writes x_o to Re v_k(k+1) and zero
       to Im v_k(k+1). For r > k + 1, v_kr is written as zero.
   * - ``CR2Z(s, t, k)``
     - 2 (N - k - 1)
     - 0
     - ``CROTZ`` replaying direction entry 8 + t, not mirrored, on
       (Re v_is, Re v_it) and (Im v_is, Im v_it) for i = k + 1 to N - 1,
       x_o to column s and y_o to column t.

A group that replays a stored word is its own direction source, so its
rotations need no lockstep partner. The mirror of ``CC2R`` undoes the phase
that ``TC2R`` took off row r, because C' = G C G^H needs the conjugate
rotation on the columns. ``CR2Z`` is not mirrored for the same reason that
the left basis of an ``R2Z`` is not.

Step k issues, in this order:

1. ``TC2R(r, k)`` for r = k + 1 to N - 1.
2. ``TR2Z(s, t, k)`` for the pairs of the R2Z tree of QRD over the row list
   (k + 1, ..., N - 1), with parity(k + 1) in place of parity(k), so that
   row k + 1 survives. Rounds and pairs are issued in the order of QRD.
3. ``CC2R(r, k)`` for r = k + 1 to N - 1.
4. ``CR2Z(s, t, k)`` for the same pairs in the same order.

For N = 8 the pairs of step 0 are (2, 3), (5, 4), (6, 7), then (1, 2),
(6, 5), then (1, 6), and those of step 1 are (2, 3), (5, 4), (6, 7), then
(5, 6), then (2, 5). Step N - 2 has one row and no pairs, so it is
``TC2R(N - 1, N - 2)`` and ``CC2R(N - 1, N - 2)``. For N = 2 the reduction
is these two groups and nothing else.

Column groups do not touch row k. In exact arithmetic the column
operations turn row k into the conjugate of column k, which the row groups
have already reduced to (e_k, 0, ..., 0), so ``CC2R`` writes that result
directly: e_k into v_k(k+1) by the copy and zero elsewhere. Row k is never
read again by the reduction.

The imaginary part of a diagonal element is cleared by the last column
group of step k that touches it, because only then is the element real in
exact arithmetic: ``CR2Z(s, t, k)`` writes zero to Im v_tt, the last pair of
the tree also writes zero to Im v_ss (s = k + 1), and in step N - 2
``CC2R(N - 1, N - 2)`` writes zero to Im v_(N-1)(N-1). The rotation results
for those parts are discarded. Element v_00 keeps the real value the load
unit wrote.

After the reduction, V holds T exactly: every element outside the three
central diagonals is zero, the diagonal is real, and e_k is real and not
negative, with the same word at (k + 1, k) and at (k, k + 1).

The rotations of the reduction run ``CROTZ``. A ``CVEC`` of two zeros emits
the word 0x0FFFFF, a rotation by -99.88 degrees, and a ``CROT`` with that
word would turn two diagonal elements of a block-diagonal input into a full
2 x 2 block. ``CROTZ`` passes its operands instead, so a diagonal input
leaves the reduction unchanged with U equal to the identity.

An order-8 reduction has 98 groups. Its step 0 keeps 13 words in the
direction store at once, in entries 1 to 7 and 10 to 15.

Shifted QR iteration
~~~~~~~~~~~~~~~~~~~~

One iteration works on the window [lo, hi] (hi > lo) that the last
decision returned, and on the real parts of V only. The imaginary parts of
T stay zero. With the shift mu it computes T - mu I = Q R on the window by
Givens rotations, then R Q + mu I, and U Q. Scalar entries 16 to 19 hold mu
and the terms of the Wilkinson shift. Direction entry i holds the word of
the rotation on rows i and i + 1.

.. list-table::
   :header-rows: 1

   * - Group
     - Value PEs
     - Basis PEs
     - Operation
   * - ``MU(h)``
     - 1
     - 0
     - ``COPY`` on (Re v_hh, zero), x_o to scalar entry 16 (mu)
   * - ``WMID(h)``
     - 1
     - 0
     - ``PRE`` with halving on (Re v_(h-1)(h-1), Re v_hh), x_o
       (the midpoint m) to entry 17 and y_o (delta) to entry 18
   * - ``WRAD(h)``
     - 1
     - 0
     - ``CVEC`` on (entry 18, Re v_h(h-1)), x_o (the radius r) to entry 19
   * - ``WPICK(h, u)``
     - 1
     - 0
     - ``PRE`` without halving on (entry 17, entry 19), x_o (m + r) to
       entry 16 if u = 1, else y_o (m - r)
   * - ``SHIFT(a, b)``
     - b - a + 1
     - 0
     - ``PRE`` on (Re v_ii, entry 16) for i = a to b, y_o to Re v_ii
   * - ``CHAIN(i)``
     - 2, or 3 if i + 2 <= hi
     - 2N
     - ``CVEC`` on (Re v_ii, Re v_(i+1)i), x_o to Re v_ii, zero to
       Re v_(i+1)i, the word to direction entry i. ``CROT`` in lockstep on
       (Re v_i(i+1), Re v_(i+1)(i+1)), x_o to Re v_i(i+1) and y_o to
       Re v_(i+1)(i+1). If i + 2 <= hi, ``CROT`` on (zero, Re v_(i+1)(i+2)),
       y_o to Re v_(i+1)(i+2) and x_o discarded. The basis PEs rotate columns
       i and i + 1 of L, not mirrored.
   * - ``REPLAY(i)``
     - 2
     - 0
     - ``CROT`` replaying direction entry i, not mirrored, on
       (Re v_ii, Re v_i(i+1)), x_o to Re v_ii and y_o discarded, and on
       (zero, Re v_(i+1)(i+1)), x_o to Re v_(i+1)i and Re v_i(i+1), y_o to
       Re v_(i+1)(i+1)
   * - ``UNSHIFT(a, b)``
     - b - a + 1
     - 0
     - ``PRE`` on (Re v_ii, entry 16) for i = a to b, x_o to Re v_ii
   * - ``DEFL(k)``
     - 0
     - 0
     - Zero to v_(k+1)k and v_k(k+1), both parts

An iteration issues, in this order:

1. The shift: ``MU(hi)`` for the Rayleigh quotient (``shift_sel`` 0), or
   ``WMID(hi)``, ``WRAD(hi)`` and ``WPICK(hi, u)`` for the Wilkinson shift
   (``shift_sel`` 1), with u from the decision.
2. ``SHIFT`` over the window.
3. ``CHAIN(lo)``, then ``CHAIN(i)`` and ``REPLAY(i - 1)`` for i = lo + 1 to
   hi - 1, then ``REPLAY(hi - 1)``.
4. ``UNSHIFT`` over the window.
5. The window decision.

``SHIFT`` and ``UNSHIFT`` cover the window in one group for N up to 4. For
N from 5 to 8, diagonal elements i and i + 4 share a bank, so a window of
more than four elements takes two groups, (lo, lo + 3) and then
(lo + 4, hi).

The chain is the QR decomposition of the shifted window. ``CHAIN(i)``
nulls the lower element of column i against the diagonal, which is the
``R2Z`` of QRD restricted to the three nonzero columns of a tridiagonal
row. The fill-in at (i, i + 2) is not kept, because the replay never needs
it. ``REPLAY(i)`` applies the rotation of ``CHAIN(i)`` to columns i and
i + 1, which is the R Q product in the order lo to hi - 1. It computes only
the diagonal and the lower element, writes e_i to both off-diagonal
positions, and discards the upper results. ``REPLAY(i - 1)`` comes after
``CHAIN(i)`` because it needs r_ii, the diagonal element that ``CHAIN(i)``
leaves. A replay and the chain group two rows further down touch different
elements, so the packer can put them in one step. L takes the
rotation of every ``CHAIN`` in lockstep, which gives U Q.

The Rayleigh shift is mu = t_hh, with h = hi. The Wilkinson shift is the
eigenvalue of the trailing block [[a, b], [b, c]] (a = t_(h-1)(h-1),
b = e_(h-1), c = t_hh) nearer to c. With m = (a + c) / 2,
delta = (a - c) / 2 and r = sqrt(delta^2 + b^2), the eigenvalues are
m + r and m - r, and the nearer one is m + r when a < c and m - r
otherwise. ``WRAD`` gives r, because a ``CVEC`` returns the magnitude
whatever the signs of its operands. ``um_evd`` takes the side u from its
own copies of a and c (u = 1 when a < c as signed values), so no PE needs
a sign test and nothing is divided.

Deflation and the window
~~~~~~~~~~~~~~~~~~~~~~~~

``um_evd`` keeps its own copy of the real parts of v_ii and v_(k+1)k of each
EVD context. It updates the copy from every value write of the context on
the writeback data bus, load steps included, so the copy equals V when a
marked step has written back.

At each window decision, every off-diagonal element e_k that is not zero is
tested against its diagonal neighbours a = t_kk and b = t_(k+1)(k+1). The
element deflates when::

  |e_k| <= 2^-d x (|a| + |b|)

with d = ``TOL.DEFL_SHIFT``. Magnitudes are used because a signed sum of
two eigenvalues of opposite sign, or of two negative ones, would never let
an already diagonal window deflate. The test is computed exactly as
follows, with no divider. Let x_a, x_b and x_e be the biased exponents of
a, b and e_k, M_a, M_b and M_e their 19-bit significands (zero for a zero
word), and E = max(x_a, x_b). The sum S is
(M_a >> (E - x_a)) + (M_b >> (E - x_b)), where a zero operand adds zero,
so the smaller magnitude is truncated to the grid of the larger. With
g = x_e + d - E:

- if a and b are both zero, e_k does not deflate;
- if g < 0, it deflates;
- if g = 0, it deflates when M_e <= S;
- if g = 1, it deflates when 2 M_e <= S;
- if g > 1, it does not deflate.

The truncation makes the test slightly strict, never loose.

The deflation mask is the set of the elements that pass. The window then
becomes the bottom-most unreduced block, that is the block of consecutive
surviving elements (not zero and not in the mask) with the highest index:
hi is one more than the highest surviving k, and lo is the lowest index
from which every element up to hi - 1 survives. A block that splits off
above it waits until everything below it has deflated, so an inner
deflation is handled like one at the bottom, and the window always lies
below any pending block. If no element survives, the window is empty.

After the answer, the sequencer issues ``DEFL(k)`` for every k in the mask,
in increasing order, so a deflated element is zero in V and in the copy of
``um_evd``. The job ends after these groups when the window is empty. Otherwise, if the job has
run as many iterations as its ``iter_cap`` (1 to 64), it ends there too,
with ``FLAG_ITER_CAP``, and returns its last iterate, whose undeflated
off-diagonal elements stay in V. Otherwise the next iteration starts on the
new window. The record's ``iterations`` field is the number of iterations
run, zero when the reduction already leaves a diagonal T, and equal to
``iter_cap`` when the flag is set.

Decision points
~~~~~~~~~~~~~~~

EVD has one decision point, ``DEC_WINDOW``. The first comes after the
reduction, with ``CC2R(N - 1, N - 2)`` in the marked step, and then one
follows each iteration, with the last ``UNSHIFT`` group in the marked step.
``um_evd`` evaluates the tests when the marked step has written back and
answers with:

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``payload`` bits 2:0 and 5:3
     - lo and hi of the new window, zero when the job ends
   * - ``payload`` bits 12:6
     - The deflation mask, bit 6 + k for e_k
   * - ``payload`` bit 13
     - u, the Wilkinson side for the new window (the sequencer ignores it
       for the Rayleigh shift)
   * - ``done``
     - The window is empty or the cap is reached
   * - ``flags``, ``iterations``
     - ``FLAG_ITER_CAP`` when the cap ended the job, and the count so far

The iteration count is the generator's ``round``, and ``um_evd`` compares
it with the job's ``iter_cap``. The Wilkinson side comes with the window, so
``DEC_SHIFT`` is not used.

Results
~~~~~~~

The eigenvalues are the diagonal of V, in the order the iteration leaves
them, which is not sorted. The store unit writes V, scaled by S, as the
first matrix of the output region and U from L as the second, both in the
layout of ``doc/interface.rst``. V is real and symmetric. Outside its
diagonal it is zero, except for the undeflated elements of a job that
reached its cap.

Special inputs need no special case:

- A diagonal input, negative definite ones such as diag(-1, -2) included,
  leaves the reduction unchanged, because every vectoring there sees two
  zeros and ``CROTZ`` passes its operands. Every e_k is then zero, the first
  decision ends the job with zero iterations and U is the identity, for any
  cap.
- Indefinite and negative-definite inputs deflate like positive ones,
  because the test uses magnitudes.
- The null eigenvalues of a rank-deficient covariance come out as values
  near the rounding level of the largest element, of either sign.
- The all-zero matrix gives T = 0 and ends at the first decision with zero
  iterations, U the identity and ``FLAG_ZERO_LINE`` from the load unit.
- Repeated eigenvalues split T into blocks in exact arithmetic, so the
  reduction leaves some off-diagonal elements at rounding level, and these
  deflate at the first decision.

The Rayleigh shift can stall when the eigenvalues of the window lie
symmetrically about t_hh, so that T - mu I has pairs of eigenvalues of
equal magnitude. A block-diagonal input made of two equal 4 x 4
tridiagonal Toeplitz blocks does this and runs to its cap of 64 with
``FLAG_ITER_CAP``, while the Wilkinson shift finishes it in 12 iterations.
Software that cannot rule out such inputs should select the Wilkinson
shift.

Accuracy and schedule
~~~~~~~~~~~~~~~~~~~~~

The EVD accuracy study (``make evd-study``, described in
``dv/model/studies/README.rst``) runs this specification on the bit-exact
model. On the covariances C = H H^H of the 300 Gaussian 8 x 8 channels of
the requirements (H of condition 1,000 at most), every matrix meets the
reconstruction and unitarity bounds of 2^-12 with either shift. The
largest errors are 2^-15.75 in reconstruction and 2^-15.98 in unitarity
with the Rayleigh shift, and 2^-16.05 and 2^-16.38 with the Wilkinson
shift, and no eigenvalue differs from SciPy's by more than 2^-16.07 of the
largest one. The Rayleigh shift takes 11 to 19 iterations (mean 13.6) and
the Wilkinson shift 9 to 15 (mean 11.1).

In the study's own packing, an order-8 reduction takes 74 compute steps with
a dependency depth of 42 T. A whole order-8 job takes 226 compute steps and
176 T on average with the Rayleigh shift, and 220 steps and 173 T with the
Wilkinson shift. One job alone takes about 6,150 cycles with the Rayleigh
shift and 6,000 with the Wilkinson shift. Each window decision adds 23
cycles to its dependency, because the answer leaves nine cycles after the
writeback of the marked step and the next step is packed after the answer
(see EVD decisions in the core document). The sequencer packs the reduction
into more steps than this, because a left-basis element shares the pending
bit of the value element with the same row and column, which orders
consecutive reduction groups. ``unit/um_seq_evd`` prints the compute steps
of each order-8 case run alone.

GMD
---

GMD computes H = Q R P^H, where R is upper triangular and every diagonal
element equals r, the geometric mean of the singular values of H. R is left
in the value memory, Q in the left-basis memory L and P in the right-basis
memory P. A job runs the bidiagonalization, the rank test, the geometric
mean with the first prefix sums, and then equalization rounds until the
diagonal is equal. Every group reads and writes each bank of the value,
basis and scalar memories at most once, and every value operation that
touches two rows or two columns pairs opposite parities, so the bank rule of
the compute core holds.

Bidiagonalization
~~~~~~~~~~~~~~~~~

The left groups are the ``C2R`` and ``R2Z`` groups of QRD, with Q in L as in
QRD. The right groups work on row k and rotate columns. P takes the same
column rotation, not mirrored, because a column operation A G on the value
matrix needs P G to keep H = Q A P^H.

.. list-table::
   :header-rows: 1

   * - Group
     - Value PEs
     - Basis PEs
   * - ``RC2R(k, c)``
     - ``CVEC`` on (Re a_kc, Im a_kc), x_o to Re a_kc and Im a_kc cleared.
       ``CROT`` in lockstep on (Re a_rc, Im a_rc) for r = k + 1 to N - 1,
       written in place. N - k PEs.
     - Column c of P, (Re p_ic, Im p_ic) for i = 0 to N - 1, not mirrored
   * - ``RR2Z(k, s, t)``
     - ``CVEC`` on (Re a_ks, Re a_kt), x_o to Re a_ks and all of a_kt
       cleared. Two ``CROT`` per row r = k + 1 to N - 1, on
       (Re a_rs, Re a_rt) and (Im a_rs, Im a_rt), x_o to column s and y_o to
       column t. 2 (N - k) - 3 PEs.
     - Columns s and t of P, (Re p_is, Re p_it) and (Im p_is, Im p_it) for
       i = 0 to N - 1, not mirrored

The sequence of order N is, for k = 0 to N - 1:

1. Left step k, which is column step k of QRD: ``C2R(r, k)`` for r = k to
   N - 1, then the R2Z tree over the rows k to N - 1.
2. If k is at most N - 2, right step k: ``RC2R(k, c)`` for the columns
   c = k + 1 to N - 1, then the R2Z tree of QRD built over the column list
   (k + 1, ..., N - 1) with k + 1 in place of k. Each pair (s, t) of the
   tree runs ``RR2Z(k, s, t)``, and column k + 1 survives. The ``RC2R``
   groups run in column order, except that column k + 1 goes last when the
   list has an odd length of three or more. The tree carries that column
   through its first level, so the pairs of the first level then find both
   of their columns in the earliest steps.

For N = 8 the first right step runs ``RC2R(0, 2)`` to ``RC2R(0, 7)`` and
then ``RC2R(0, 1)``, then ``RR2Z(0, 2, 3)``, ``RR2Z(0, 5, 4)``,
``RR2Z(0, 6, 7)``, then ``RR2Z(0, 1, 2)``, ``RR2Z(0, 6, 5)``, then
``RR2Z(0, 1, 6)``. The ``RC2R`` groups commute, so their order changes no
result. An order-8 bidiagonalization has 113 groups in 85 steps and 46 T
of dependency depth.

The result is a real non-negative upper bidiagonal B in the value memory.
Its imaginary parts and all elements off the two diagonals are exactly zero.
The group that writes b_kk for the last time, that is the last ``R2Z`` of
left step k (the group of the tree's last round) or ``C2R(N - 1, N - 1)``,
also writes its x_o to scalar entry G_k.

Scalar entries
~~~~~~~~~~~~~~

With u_i = ln b_ii, the mean m = (u_0 + ... + u_(N-1)) / N and
l_i = u_i - m = ln(b_ii / r), the prefix sums are
S_k = l_0 + ... + l_(k-1), with S_0 = S_N = 0. Equalization works on the
nodes k = 1 to N - 1. The PEs keep V_k = m - S_k and Y_k = 2m - S_k in the
scalar file, where V_0 = m and Y_0 = 2m. The value r = exp(m) itself
appears only as t0 of node 1. The PEs form every sum, and ``um_gmd`` only
compares snooped values, apart from the one subtraction of its tolerance
test (see Round plan).

.. list-table::
   :header-rows: 1

   * - Entry
     - Name
     - Use
   * - 0
     - m
     - Mean of the logs, written by the last level of the mean tree
   * - k = 1 to 7
     - V_k
     - Also the first two levels of the mean tree, and T2 of even nodes
   * - 8
     - Y_0
     - Also G_7
   * - 8 + k, k = 1 to 7
     - Y_k
     - Also G_(k-1), and T4 of node k
   * - 16 to 31
     - node entries
     - T0, T1, T3 and T2 of odd nodes, as in the table below

G_i is entry 8 + ((i + 1) mod 8). It holds b_ii and then u_i, and it is
dead once ``GMW`` has read it. The five working entries of node k are
given below. Entry e lies in scalar bank e mod 8, and the entries are
placed so that the node groups of nodes 1 and 3, of nodes 5 and 7 and of
nodes 4 and 6 use disjoint banks. Two nodes of such a pair therefore share
a step in every node group except ``EQR`` and ``EQL``, which use all 16
basis PEs of an order-8 context.

.. list-table::
   :header-rows: 1

   * - Node k
     - T0
     - T1
     - T2
     - T3
     - T4
   * - 1
     - 16
     - 20
     - 25
     - 22
     - 9
   * - 2
     - 16
     - 20
     - 2
     - 22
     - 10
   * - 3
     - 18
     - 21
     - 27
     - 23
     - 11
   * - 4
     - 18
     - 21
     - 4
     - 23
     - 12
   * - 5
     - 24
     - 17
     - 29
     - 19
     - 13
   * - 6
     - 24
     - 17
     - 6
     - 19
     - 14
   * - 7
     - 26
     - 28
     - 31
     - 30
     - 15

Nodes k and k + 1 that share entries never run in the same round. T2 of an
even node is V_k, which is free while node k is worked on, because V_k is
rewritten by the node's own update before anything reads it again. T4 is
Y_k, which is free from the time node k + 1 has read it.

Rank test
~~~~~~~~~

After the bidiagonalization, B is real and upper bidiagonal, with the
diagonal d_0 to d_(N-1) in elements (k, k) and the superdiagonal e_0 to
e_(N-2) in elements (k, k + 1) of the value memory. The rank test estimates
the smallest singular value of B from the exponents of these elements
alone, so it needs only adds and compares.

Let D_k be the biased 8-bit exponent of the internal float of d_k, which is
0 when d_k is zero, and let E_k be the larger of the biased exponents of the
real and the imaginary part of element (k, k + 1). The imaginary part is
normally zero, but the test takes it as it is. With every quantity an exact
signed integer (12 bits hold every value that can occur):

.. code-block:: text

   L_0 = D_0
   L_k = D_k - max(0, E_(k-1) - L_(k-1))     for k = 1 to N - 1
   S   = min(L_0, ..., L_(N-1))
   M   = max(D_0, ..., D_(N-1), E_0, ..., E_(N-2))

B is rank deficient when some D_k is 0, or when S + p < M. The exponent p
is ``TOL.RANK_SHIFT``, whose reset value is 13. The fractions and signs of
the elements play no part.

L_k is the recurrence mu_k = d_k mu_(k-1) / (mu_(k-1) + e_(k-1)) for the
smallest singular value of a bidiagonal matrix, taken on exponents, with
the sum in the denominator replaced by the larger of its terms. S - M is
then a log2 estimate of sigma_min / sigma_max of B in whole steps, and the
test falls back when it is below -p. For example, d_k = d_(k+1) = 1 with
e_k = 2^6 gives L_(k+1) = L_k - 6 and M = D_k + 6, so S - M = -12, and that
2 x 2 block has sigma_min / sigma_max of about 2^-12 although both of its
diagonal elements are 1. A test on the diagonal alone cannot see this,
and an exactly singular input can leave its zero shared in just this way
between two small neighbouring diagonal elements joined by a large
superdiagonal element.

The rank study of the bit-exact model (``make gmd-rank-study``, described
in ``dv/model/studies/README.rst``) gives these counts at commit 4659b62:

.. list-table::
   :header-rows: 1

   * - p
     - Singular inputs that pass (of 10,550)
     - Inputs of condition at most 1,000 that fall back (of 2,430)
   * - 10
     - 0
     - 1
   * - 11
     - 0
     - 0
   * - 13 (reset)
     - 0
     - 0
   * - 15
     - 0
     - 0
   * - 16
     - 4
     - 0
   * - 17
     - 66
     - 0

S - M is at most -16 on every exactly singular input and at least -11 on
every input of condition at most 1,000. At the reset value the singular
inputs therefore lie at least 3 steps below -p and the full-rank inputs at
least 2 steps above it. On the same inputs a plain threshold
b_min < 2^-p b_max on the diagonal leaves the two sets only 0.88 bits
apart, and at p = 13 it lets 5 singular inputs through.

You can raise p to run GMD on inputs of higher condition, at the cost of
the margin on the singular side. At p = 13, 7 of 40 order-8 matrices of
condition 2^14 fall back in the study, and 38 of 40 of condition 2^15. At
p = 16 none of condition up to 2^16 falls back, but 4 singular inputs pass.

The outcome is given at the round decision of round 1, where a
rank-deficient job restarts as sorted QRD (see Fallback below). The context
does not wait for the test. The sequence stops once after the
bidiagonalization, at the rank point, which ``um_gmd`` answers at once, and
the geometric mean and the first half of round 1 run while the test is
made. A job that falls back drops their results, which touch only the
scalar file. ``um_gmd`` takes the exponents of the superdiagonal from the
value writes of the bidiagonalization and runs the recurrence with one add
or compare per pipeline stage. The outcome is stored 20 cycles after the
last G write at the earliest, well before the request of round 1.

Geometric mean and first sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Group
     - Operations
   * - ``HLOG(i)``
     - ``HLOG`` on G_i, z_o to G_i
   * - ``GMT(l)``
     - Level l of the mean tree, one PE per node of the level
   * - ``GMW``
     - ``PRE`` on (m, G_i) for i = 0 to N - 2, y_o to V_(i+1). ``PRE`` on
       (m, m), x_o to Y_0. N PEs.
   * - ``GMP(d)``
     - ``PRE`` on (V_i, V_(i-d)) for i = d to N - 1, x_o to V_i, with V_0
       read from entry 0

The mean tree has L = ceil(log2 N) levels over 2^L leaves. Leaf i is G_i for
i below N and absent otherwise. Node j of level l joins nodes 2j and 2j + 1
of level l - 1. A node with both children absent is absent. Any other node
is a ``PRE`` with halving of its two children, an absent child read as the
constant zero, except at level L when N is not a power of two, where the
node is a ``SCALE``. Level 1 writes node j to entry 1 + j, level 2 to entry
5 + j, and level L writes m to entry 0.

.. list-table::
   :header-rows: 1

   * - N
     - L
     - Last level
   * - 2, 4, 8
     - 1, 2, 3
     - ``PRE`` with halving, so the sum is halved L times
   * - 3
     - 2
     - ``SCALE`` with 2/3
   * - 5
     - 3
     - ``SCALE`` with 4/5
   * - 6
     - 3
     - ``SCALE`` with 2/3
   * - 7
     - 3
     - ``SCALE`` with 4/7

A halved leaf paired with an absent one is exact, so the padding costs
nothing. ``GMW`` forms m - u_i and ``GMP`` runs a prefix sum over the list
(m, m - u_0, ..., m - u_(N-2)) in place, with d = 1, 2, 4 while d < N, which
leaves V_k = m - S_k in entry k.

Equalization
~~~~~~~~~~~~

Node k stands for the pair of rows and columns (k - 1, k) and its block
[[a, b], [0, c]] with a = a_(k-1)(k-1), b = a_(k-1)k and c = a_kk, all real.
An operation on node k keeps a c, so it changes S_k alone, and it can move
the block's first diagonal element to any t between the block's singular
values s2 and s1. The value t0 = exp(V_(k-1)) = r exp(-S_(k-1)) is the
diagonal element that makes S_k zero. The target t is the point of
[s2, s1] nearest to t0, which moves S_k to the point of its interval
nearest to zero.

.. list-table::
   :header-rows: 1

   * - Group
     - Operations of node k
   * - ``EQA(k)``
     - ``PRE`` on (Re a, Re c), x_o to T0 (a + c), y_o to T1 (a - c)
   * - ``EQB(k)``
     - ``CVEC`` on (T0, Re b), x_o to T0 (2 Q) and z_o to T2 (g).
       ``CVEC`` on (T1, Re b), x_o to T1 (2 R) and z_o to T3 (h).
   * - ``EQC(k)``
     - ``PRE`` with halving on (T0, T1), x_o to T0 (s1) and y_o to T1 (s2).
       ``PRE`` with halving on (T2, T3), x_o to T2 (w).
   * - ``EQT(k)``
     - ``HEXP`` on V_(k-1), or on m for k = 1, x_o to T4 (t0)
   * - ``EQD(k)``
     - ``PRE`` on (t, T1), x_o to T0 and y_o to T1. ``PRE`` on (T0, t),
       x_o to T3 and y_o to T4. t is the entry that ``um_gmd`` chose
       (T0, T1 or T4), and both PEs read their operands before any write.
   * - ``EQE(k)``
     - ``HGM`` on (T0, T1), x_o to T0 (alpha). ``HGM`` on (T3, T4), x_o to
       T3 (beta).
   * - ``EQF(k)``
     - ``CROTA`` on (T0, T3) by the angle T2, x_o to T0 and y_o to T3
   * - ``EQR(k)``
     - ``CVEC`` on (T0, T3), results not written. ``CROT`` in lockstep on
       (Re a_i(k-1), Re a_ik) for i = 0 to k, x_o to column k - 1 and y_o
       to column k. Basis PEs rotate columns k - 1 and k of P as in
       ``RR2Z``, not mirrored.
   * - ``EQL(k)``
     - ``CVEC`` on (Re a_(k-1)(k-1), Re a_k(k-1)), x_o to Re a_(k-1)(k-1)
       and to V_k, all of a_k(k-1) cleared. ``CROT`` in lockstep on
       (Re a_(k-1)c, Re a_kc) for c = k to N - 1. Basis PEs rotate columns
       k - 1 and k of L as in ``R2Z``, not mirrored.
   * - ``EQU0(k)``
     - ``HLOG`` on V_k, z_o to V_k
   * - ``EQU1(k)``
     - ``PRE`` on (Y_(k-1), V_k), y_o to V_k
   * - ``EQY(K)``
     - ``PRE`` on (m, V_j), x_o to Y_j, for every node j of the set K up
       to N - 2

``EQA`` to ``EQC`` form the SVD of the block. With g = atan2(b, a + c) and
h the angle of (a - c, b), s1 = Q + R and s2 = Q - R are its singular values
and w = (g + h) / 2 is the angle of its first right singular vector.
``EQD`` and ``EQE`` give alpha = sqrt(t^2 - s2^2) and
beta = sqrt(s1^2 - t^2), and ``EQF`` turns (alpha, beta) by w into a vector
v whose image under the block has t times its length. The vectoring of ``EQR`` rotates v onto the
x axis, so its lockstep rotations make column k - 1 equal to
the image of v divided by the length of v, and ``EQL`` then leaves (t, 0) in column k - 1 and
a c / t at (k, k). ``EQU0`` and ``EQU1`` update the node afterwards:
V_k = Y_(k-1) - ln t, where t is the value that ``EQL`` actually wrote.
``EQY`` then gives Y_k = V_k + m.

B is real, and every equalization rotation is real, so the imaginary parts
of the value memory stay zero. The value PEs therefore work on real parts
only, and R is returned real.

Round plan
~~~~~~~~~~

Node k is within tolerance when the magnitude of S_k is below 2^-13. ``um_gmd`` tests this on its
own copies of m and V_k: both are converted like the ``HEXP`` argument to
32-bit fixed point with 22 fraction bits, and the node is within tolerance
when the magnitude of their difference is below 2^9. It takes m from the
write of the last ``GMT`` level, and V_k only from the writes of ``GMP`` and
``EQU1``. V_k entries also receive other values (T2 of even nodes, the copy
from ``EQL`` and the log from ``EQU0``), which ``um_gmd`` ignores.

Round 1 takes every odd node. Later rounds alternate in parity, and each
takes the nodes of its parity that are not within tolerance, its active set
K. K' is the active set of the round before. A round counts when its active
set is not empty and its step 4 runs, so the round at whose decision a job
ends does not count. A round with an empty active set still updates K' and
makes its decision, and the next round has the other parity.

A round after the first runs, in this order:

1. Start decision: K is formed from the V_k of the round's parity, which
   were last written two rounds earlier.
2. ``EQU0(j)`` for j in K', ``EQA(k)`` for k in K, ``EQU1(j)`` for j in
   K', ``EQB(k)`` for k in K, ``EQC(k)`` for k in K and then ``EQT(k)`` for
   k in K, each in ascending order.
3. Round decision (below).
4. ``EQD(k)``, ``EQE(k)``, ``EQF(k)``, ``EQR(k)`` and ``EQL(k)``, each for
   k in K descending, then ``EQY(K')``.

Round 1 follows the mean tree directly. Its groups are ``GMW``, ``EQA``,
``GMP(1)``, ``EQB``, ``GMP(2)``, ``EQC``, ``GMP(4)``, ``EQT``, in that
order, where each ``EQ`` entry stands for the groups of every odd node,
descending for ``EQB`` and ascending for the others, and a ``GMP`` level
that N does not need is left out. Then come the round decision and step 4
with ``EQY`` of every even node in place of ``EQY(K')``.

The five node parts of step 4 take their nodes in the same order. The last
group that a group waits for in the level before is then the one of its own
node, a few steps back, so a level does not wait for the last group of the
level before. ``EQY`` needs no group of step 4, so it goes last, where it
can share the step of the last ``EQL``. In step 2, ``EQU0`` goes ahead of
``EQA``. The two chains that end at the round decision (``EQU0``, ``EQU1``
and ``EQT``, and ``EQA``, ``EQB`` and ``EQC``) are three groups deep each,
and this order gave the shortest order-8 jobs of the step 2 orders that
were tried.

Decision points
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Decision
     - Waits for
     - Outcome
   * - Rank
     - Nothing
     - The geometric mean
   * - Start (every round after the first)
     - Nothing, its V_k are older than the round before
     - The active set K
   * - Round
     - The writes of s1, s2 and t0 of every node in K by ``EQC`` and
       ``EQT``, and of V_j of every j in K' by ``EQU1`` (round 1: every
       V_k by ``GMP``, and the rank test)
     - Fallback to sorted QRD (round 1 only), end of the job, or the target
       of every node in K

In round 1 the writes of ``GMP`` always arrive before t0, because
``EQT(1)`` reads m after the last ``GMP`` level has read it and waits for
that level to write back. ``um_gmd`` therefore needs no waiting bits for
them.

At the round decision ``um_gmd`` decides in this order:

1. In round 1, if B is rank deficient, the job falls back.
2. If every node 1 to N - 1 is within tolerance, the job ends.
3. If 2N rounds have counted, the job ends with ``FLAG_ROUND_CAP``.
4. Otherwise the target of each node k in K is s1 if t0 > s1, s2 if
   t0 < s2, and t0 otherwise. The comparisons are on signed values (s2 can
   be zero or, by rounding, slightly negative), and positive words compare
   as unsigned integers of exponent and fraction. ``EQD(k)`` then reads the
   chosen entry as t.

When the job ends at a round decision, the results of that round's ``EQA``
to ``EQT`` are not used. The ``iterations`` field of the record holds the
number of rounds that counted.

For odd N, an odd round leaves the last diagonal element alone and an even
round leaves the first one alone. Neither needs a special case, because
rounds work on nodes and not on diagonal elements.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Contents
   * - R (value memory)
     - Real upper triangular with a positive diagonal. The lower triangle
       and the imaginary parts are exactly zero. A job that ends without
       the cap has every S_k below 2^-13 in magnitude, so each diagonal element
       is within about 2^-12 of r, apart from the rounding of the sums and
       the drift of the diagonal's product described below.
   * - Q (L)
     - Unitary
   * - P (P)
     - Unitary, with H = Q R P^H
   * - Record
     - ``iterations`` = rounds, ``perm`` = 0, ``FLAG_ROUND_CAP`` if the cap
       ended the job

Fallback
~~~~~~~~

A zero row or column found by the load unit sends a GMD job straight to
sorted QRD with ``FLAG_ZERO_LINE``. A job that fails the rank test restarts
once as sorted QRD on its re-read input, keeping its context, with
``FLAG_RANK_FALLBACK``. Either way the job returns Q, R with its columns in
pivot order and the permutation matrix P (element (m[j], j) is one), so
that H = Q R P^H still holds, with the ``perm`` field of sorted QRD and zero
``iterations``.

Accuracy and schedule
~~~~~~~~~~~~~~~~~~~~~

The GMD accuracy study (``make gmd-study``, described in
``dv/model/studies/README.rst``) runs this specification on the bit-exact
model. On the 300 Gaussian 8 x 8 matrices of the requirements every matrix
meets the diagonal, reconstruction and unitarity bounds, with a diagonal
error of 2^-13.44 at most. An order-8 job of R rounds has a dependency depth
of 54 + 8R T, or one T more when an ``EQU1`` group shares a step with the
``EQA`` group before it, because that step waits for the ``EQU0`` of the
step before. The study finds the extra T in 51 of its 370 order-8 jobs, all
of 4 or 5 rounds. Each round decision adds about 19 cycles to its
dependency, because the answer leaves five cycles after the writeback of the
last awaited step and the next step is packed after the answer (see the
core document, Step pipeline). With T = 32 cycles and 16 order-8 contexts,
a job of 8 rounds therefore needs about 255 cycles per matrix from its depth
alone, or 257 with the extra T. Batches need fewer rounds. The jobs of
independent Gaussian batches need about 3.5 rounds on average over the
seeds 1 to 120, and about 3.6 in the eight heaviest of these batches, which
``tests/test_gmd.test_gmd8_rate_batch_1`` to ``_8`` run
(``python3 dv/tests/test_gmd.py rate_seeds`` prints the rounds of every
seed in the model). Channels with correlated antennas need more. With the
exponential correlation model H = F G F^H, where G is Gaussian, F is the
lower Cholesky factor of the correlation matrix with elements rho^|i - j|
and H has a condition of 1,000 at most, the jobs need about 4.2 rounds at
rho = 0.7 and about 4.8 at rho = 0.9.
``tests/test_gmd.test_gmd8_rate_rho7_1`` to ``_4`` and
``test_gmd8_rate_rho9_1`` to ``_4`` run four such batches of each rho and
print their rounds. The rate of a batch of either kind is measured by the
rate tests, whose figures the README gives, not derived from the depth.

Every pair operation changes the product a c by the rounding of its
rotations, about 2^-19 t / s2 relative, and this drift ends up in the last
diagonal element, which no node controls. Matrices of condition 1,000 with
seven equal singular values move one small element down the whole diagonal,
and 11 of 20 of them miss 2^-11 (by up to 2^-10.15) for this reason.

Rate measurement
----------------

Rates are measured with the memory model at 100 cycles of read and write
latency. It answers each burst 100 cycles after the AR handshake or the last
W handshake, and later only while its channel is busy with other answers.
The time of a completion record is the B handshake of the record burst that
carries it.

The 4x4 QRD rate is sustained over the middle of a 256-job batch on one
ring. It is the time between the records of jobs 64 and 192 divided by 128,
so the window covers four full turns of the 32 contexts and leaves out the
turns in which the contexts fill and drain. The target is at most 12 cycles
per matrix with binary32 Q and R. The rate test also prints the time from
the B handshake of the doorbell write to the last record divided by 256,
which includes the fill and the drain, and has no target.

The record path is measured alone with a batch of 512 jobs on one ring that
validation rejects for their order, so that only descriptors and records
move. The time between the records of jobs 64 and 448, divided by 384, must
be at most 12 cycles per record, so that the records of one ring can keep up
with the 4x4 QRD rate at 100 cycles of write latency.

For order-8 GMD the fill time matters, because a slot of 546 jobs is only
about nine waves of 64. Measuring from the first record would leave out the
first wave and pass an engine that misses the slot. The GMD rate is
therefore measured from the first doorbell write of the batch to its last
record, divided by the number of jobs, over a 64-job batch, and a 546-job
batch is also run against 136,500 cycles.
