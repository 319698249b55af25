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

A step belongs to one context and is either a load step, a compute step or
a store step. The sequencer issues at most one step per cycle, and a context
never issues in two consecutive cycles. Every step has the same timing, so
the writes of one step never meet the writes of another.

Step pipeline
~~~~~~~~~~~~~

Each context keeps its next step pre-packed, with a registered ready bit.
Issue takes two stages because selecting a context, packing its groups and
updating the hazard state do not fit in one cycle:

1. Select. One ready context is picked round robin. Its pending bits are set
   and a compact record of the step enters the flight line. The context
   picked in the previous cycle is masked, because its ready bit was
   computed before that pick.
2. Expand. The selected step is expanded into the full step register, while
   the packer builds that context's next step.

The packed step is committed to the context table in the issue cycle, and
the context's ready bit is computed in the cycle after. A context therefore
issues at most every fourth cycle. That costs nothing at the rates needed,
because a dependent step waits far longer.

All offsets below are counted from the issue cycle c, the cycle in which
``step_valid`` is high.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - c - 2
     - Select. Pending bits of the step are set.
   * - c - 1
     - Expand. The next step of the context is packed.
   * - c
     - Issue. Bank, scalar and direction read addresses are applied.
   * - c + 1
     - Read data routed to the PE operands.
   * - c + ``STEP_PE_START`` (2)
     - PE inputs valid (``vpe_in``, ``bpe_in``). Store data on ``store_*``
       (``STORE_DATA_OFFSET``, store steps only).
   * - c + ``STEP_PE_START`` + ``L_PE`` (32)
     - PE results valid. The write half of the step arrives with them, and
       load data is driven (``LOAD_DATA_OFFSET``).
   * - c + ``STEP_WB_OFFSET`` (33)
     - Banks written. ``wb`` is valid.

The RAMs read before they write, so a dependent step issued at
c + ``STEP_WB_OFFSET`` + 1 reads the new value. The issue-to-dependent-issue
time T is therefore 34 cycles. The pending bits of a step clear, and its
in-flight count drops, in cycle c + ``STEP_WB_OFFSET`` - 2, because a step
selected in the following cycle issues two cycles later, after the write.
The sequencer takes this time from its own flight record, and checks that
``wb`` arrives for the same context two cycles later.

Step format
~~~~~~~~~~~

``um_step_t`` (package ``um_step_pkg``) has an issue half and a write half.
The issue half belongs to the step issued in this cycle. The write half
belongs to the step issued ``STEP_WB_OFFSET`` - 1 cycles earlier and carries
its own valid bit. The sequencer keeps a compact record of each step in
flight, including the context layout, and expands the write half from it,
so the context memory needs no long delay line for the write controls.

.. list-table:: Issue half
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ctx``, ``kind``, ``index``, ``last``
     - Context, step kind, load or store step number, last load or store step
   * - ``bank[m][b]``
     - Read enable and word of bank b of memory m (V, L, P)
   * - ``scalar[k]``, ``dir[k]``
     - Read enable and upper entry bits of scalar bank k and direction bank k
       (the word is 4 ctx + hi)
   * - ``vpe[p]``
     - Operation controls (``um_vop_t``), operand sources x, y and z, and the
       direction bank for stored replay
   * - ``bpe[p]``
     - Operation controls (``um_bop_t``), operand sources x and y, and the
       direction bank

An operand source names a memory (V, L or P) and a bank, or a scalar bank,
or the constant zero or one, and the real or imaginary part. Because the
step carries one word per bank, a step cannot read one bank at two words.

.. list-table:: Write half
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``, ``ctx``, ``kind``
     - The step being written
   * - ``bank[m][b]``
     - Word, and a result select for each of the real and imaginary parts
   * - ``scalar[k]``
     - Upper entry bits and a result select
   * - ``dir[k]``
     - Enable, upper entry bits and the value PE whose direction word is
       written

A result select names a value or basis PE and its x, y or z result, or zero,
one or the load data of the bank. Each bank is kept as a real and an
imaginary RAM, so a step can write one part of a word and leave the other.

Packing
~~~~~~~

The pack stage takes the groups of a context in sequence order, up to four
groups, and stops at the first group that does not fit. A group fits when:

- the value PEs and basis PEs of the step so far and the group are at most
  16 each;
- none of its value-memory banks and none of its left-basis banks is used by
  an earlier group of the step;
- it touches no value element that an earlier group of the step writes.

A group of ``C2R(r, k)`` uses N - k value PEs and N basis PEs. ``R2Z`` uses
2 (N - k) - 1 value PEs and 2N basis PEs. Pending bits are not part of the
packing. They decide only when the packed step is ready, so a step waits as
a whole until every element it touches is clear.

The sequencer keeps a pending bit for every value element of every context.
Selecting a step sets the bits of every element it touches, and the bits
clear with its writeback. A left-basis column is touched only by groups that
also touch the last element of the matching value row, so the value bits
cover the left basis too.

Load and store steps
~~~~~~~~~~~~~~~~~~~~

A load step writes 16 value words from ``load_data`` and the matching
identity words into both basis memories, in its own writeback slot. A
context of order 2 to 4 has one load step and a context of order 5 to 8 has
four. Load step j writes word 4s + j of every bank, that is rows 2j and
2j + 1. The unit that owns the staging buffer drives ``load_data`` in cycle
c + ``LOAD_DATA_OFFSET`` for a ``load_req`` in cycle c. Every load step marks
the whole context pending and only the last one clears it, so the first
compute step waits until every row and every basis column is written.

A store step reads the same words of every bank from the three memories and
delivers them on ``store_v``, ``store_l`` and ``store_p`` with the tag
(context, step, last). The first store step issues only when the context has
no step in flight.

Context life cycle
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Phase
     - Meaning
   * - Idle
     - Free. ``start`` is accepted only for an idle context.
   * - Load
     - Load steps issue in order.
   * - Compute
     - Compute steps issue. The phase ends when the last group is packed.
   * - Decide
     - Reserved for modes that wait on the eigenvalue or GMD control.
   * - Reserve
     - Waiting for the store reservation to be presented.
   * - Reserve out
     - ``resv`` presented and waiting for ``resv_ready``.
   * - Store
     - Store steps issue.
   * - Drain
     - Aborted, waiting until no step is in flight.
   * - Free
     - Waiting to send ``ctx_free``.

The reservation is presented as soon as the last compute step has been
selected, while it and earlier steps are still in flight, so that the store unit's answer overlaps
the last writeback. At most one reservation is presented at a time and the
contexts waiting for it are served round robin. ``resv_valid`` stays high with
a stable payload until ``resv_ready``. After the reservation is accepted the
store steps issue, and the context is released with ``ctx_free`` after its
last store step has read the memories. ``ctx_free`` can arrive in the same
cycle as the last store data.

When ``ring_aborting`` is high for the ring of a context in the compute or
reserve phase, the context issues no further step, waits until nothing is in
flight, sends ``ctx_free`` and reports ``fin`` with ``ST_ABORTED``. A step
selected in the cycle in which the abort arrives still issues. A context
still in its load phase finishes its load steps first, so that the last load
request always reaches the staging buffer. A context whose reservation has
been presented is stored normally, because ``resv_valid`` cannot be
withdrawn.

Signals
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Between
     - Timing
   * - ``start``
     - load unit to sequencer
     - valid/ready. Ready only while the named context is idle, and low in
       reset and in the first cycle after it.
   * - ``load_req``
     - sequencer to load unit
     - In the issue cycle c of a load step (slot, step, last).
   * - ``load_data``
     - load unit to context memory
     - 16 words in bank order, in cycle c + ``LOAD_DATA_OFFSET``.
   * - ``step``, ``step_valid``
     - sequencer to context memory
     - Issue half in cycle c, write half in cycle c + ``STEP_WB_OFFSET`` - 1.
   * - ``wb``
     - context memory to sequencer
     - Cycle c + ``STEP_WB_OFFSET`` of every load and compute step.
   * - ``resv``
     - sequencer to store unit
     - valid/ready, once per stored job, before its first store step.
   * - ``store_*``
     - context memory to store unit
     - Cycle c + ``STORE_DATA_OFFSET`` of every store step.
   * - ``ctx_free``
     - sequencer to load unit
     - One context per cycle, no earlier than the cycle after the last store
       step issues.
   * - ``fin``
     - sequencer to job queue
     - With ``ctx_free`` of an aborted context, status ``ST_ABORTED``.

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

For N = 4 the sequence has 10 C2R groups and 6 R2Z groups. They pack into
nine compute steps, and the dependency chain through them is nine steps
long, so a 4x4 QRD takes 11 issue slots with its load and store steps.

Sequencer testbench
-------------------

The unit testbench (``dv/unit/um_seq``, run by ``make test``) connects the
sequencer, the context memory and both PE arrays, and stands in for the load
and store units. It reads its matrices and the expected R and Q from
``dv/tests/cases/seq_qrd.hex``, which ``dv/unit/um_seq/make_cases.py`` writes
from the reference model. For every issued step it checks that each group is
the next one of its context's sequence, that every operand of the group names
the expected element of its own context (a step that used one bank for two
groups would fail here), that no element is read before the write of an
earlier step has landed, and that no PE is active outside a group. It
compares R and Q bit for bit with the model when the last store step
arrives, and checks that every started job is stored or aborted once and
every context is released once.

.. list-table::
   :header-rows: 1

   * - Phase
     - Jobs
   * - Mixed orders
     - Six matrices of every order 2 to 8 (Gaussian, a zero row, a zero
       column, all zero), twice, with up to 32 contexts interleaved
   * - 4x4 batch
     - 256 matrices started as fast as contexts free up, for the rate
   * - Abort
     - The mixed set again, with ring 2 aborting for 600 cycles
   * - Reset
     - The mixed set again, with a reset after 300 cycles, a start presented
       during the reset and the whole set run after it
   * - Memory paths
     - Directed steps on a second context memory with echo PEs: load, store,
       scalar and direction-store writes and reads, stored replay, P and
       basis-PE results

The store unit model accepts a reservation in 70% of cycles, and in 20% during
the abort phase, so that contexts queue for it. The rate figures
of the 4x4 batch come from the testbench log of ``make test`` and depend on
this idealized load and store timing.
