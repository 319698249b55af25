Compute core
============

The compute core holds up to 32 matrices in flight, one per context. The
sequencer issues at most one step per cycle. A step belongs to one context
and carries up to 16 value operations and 16 basis operations, built from one
or more Givens groups of that context. A group is one vectoring operation
with the rotations that replay its directions, value and basis.

Context memory
--------------

There are three memories of 1,024 complex words: the value memory V, the
left-basis memory L and the right-basis memory P. Each has 16 banks of 64
words with one read and one write per bank per cycle. Word w of every bank
together form row w of the memory, and the 64 rows are the 64 quarters.

.. list-table::
   :header-rows: 1

   * - Order N
     - Space
     - Element (r, c)
   * - 2 to 4
     - one quarter q
     - bank 4r + c, word q
   * - 5 to 8
     - four aligned quarters 4s to 4s + 3 (slot s)
     - bank ((r + c) mod 8) + 8 (r mod 2), word 4s + (r >> 1)

Words of a context that lie outside the N x N matrix are loaded as zero and
never written by a compute step. In a large context a row or a column
touches eight distinct banks, and two rows (or two columns) whose indices
differ by an odd number touch sixteen. Every group of every sequence
therefore pairs rows and columns of opposite parity.

Each context also owns 32 scalar entries (internal floats) and 16
direction-store entries (21-bit direction words). Scalar entry k of context
x sits in scalar bank k mod 8 at word 4x + (k >> 3). Direction entry k sits
in direction bank k mod 4 at word 4x + (k >> 2). A step reads and writes at
most one word per bank.

Steps
-----

A step is issued in cycle c. Its operands are read at c + 1, its PEs start
at c + ``STEP_PE_START``, and its results are written at
c + ``STEP_WB_OFFSET``, the same offset for every step. An operation reads
its two operands from real or imaginary parts of words of the step's context
(or from scalar entries, or the constants zero and one) and writes each
result to a part it names, or nowhere. A result that is not written leaves
the other part of its word unchanged. A vectoring operation can also write
its direction word to a direction-store entry.

The sequencer keeps a pending bit for every value element, scalar entry and
direction entry of every context. Issue sets the bits of everything that the
step writes and writeback clears them. A group issues only when nothing it
reads or writes is pending, and the groups of a context issue in sequence
order. A step never uses a bank of a memory twice. A group whose banks clash
with the step under construction waits for the next step. A context never
issues in two consecutive cycles. A store step issues only when the context
has no step in flight.

A load step writes 16 value words from the staging buffer, and the matching
identity words into both basis memories, at its own writeback slot. A small
context has one load step. Load step j (0 to 3) of a large context writes
word 4s + j of every bank, that is rows 2j and 2j + 1. A store step reads the
same words of every bank from the three memories into the store unit.

Packing changes only when a group runs, never what it computes, because
every element sees its operations in sequence order.

Givens groups
-------------

Two kinds of group are used by every decomposition.

``C2R(r, k)`` makes element (r, k) real and non-negative. The value PEs run
``CVEC`` on (Re a_rk, Im a_rk), which writes Re a_rk from x_o and clears
Im a_rk, and ``CROT`` in lockstep on (Re a_rc, Im a_rc) for every other
active column c, written back in place. The basis PEs rotate column r of L,
(Re l_ir, Im l_ir) for i = 0 to N - 1, mirrored.

``R2Z(s, t, k)`` nulls element (t, k) against the pivot (s, k), both real.
The value PEs run ``CVEC`` on (Re a_sk, Re a_tk), which writes Re a_sk from
x_o and clears all of a_tk, and two ``CROT`` per other active column c, on
(Re a_sc, Re a_tc) and on (Im a_sc, Im a_tc), written back in place with x_o
to row s and y_o to row t. The basis PEs rotate columns s and t of L in the
same way, on (Re l_is, Re l_it) and (Im l_is, Im l_it) for i = 0 to N - 1,
not mirrored.

The active columns of column step k are k + 1 to N - 1. A group uses at most
16 value and 16 basis PEs for every N up to 8.

QRD sequence
------------

QRD produces A = Q R with Q in L and R in V. R is upper triangular with a
real non-negative diagonal, and its lower triangle and the imaginary part of
its diagonal are exactly zero.

For each column k from 0 to N - 1 the sequence is:

1. ``C2R(r, k)`` for r = k, k + 1, ..., N - 1, in that order.
2. The R2Z tree over the row list (k, k + 1, ..., N - 1), in rounds, until
   one row is left.

A round pairs neighbours of the current list. If the list has an even
length, pair i is (list[2i], list[2i + 1]). If it has an odd length, list[0]
is carried over and pair i is (list[2i + 1], list[2i + 2]). In either case
the survivor of each pair is the member whose parity is parity(k) when the
survivor's position in the next list is even and the other parity when it is
odd, and the survivor is the pivot s of ``R2Z(s, t, k)``. The next list holds
the carried row, if any, then the survivors in pair order. The groups of a
round are issued in pair order. Because the list always alternates in
parity, every pair has opposite parity and row k always survives.

For example, the tree of k = 0 and N = 8 runs R2Z(0, 1), R2Z(3, 2),
R2Z(4, 5), R2Z(7, 6), then R2Z(0, 3), R2Z(7, 4), then R2Z(0, 7). For k = 5
and N = 8 it runs R2Z(6, 7), then R2Z(5, 6).

For N = 4 the sequence has 10 C2R groups and 6 R2Z groups.
