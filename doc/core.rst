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
most one word per bank. Sorted QRD keeps the norm of original column c in
scalar entry c and uses P as scratch space.

Steps
-----

A step belongs to one context and is either a load step, a compute step or
a store step. The sequencer issues at most one step per cycle, and a context
never issues in two consecutive cycles. Every step has the same timing, so
the writes of one step never meet the writes of another.

Step pipeline
~~~~~~~~~~~~~

Each context keeps its next step pre-packed, with a registered ready bit.
Issue takes two stages because selecting a context and expanding its groups
do not fit in one cycle:

1. Select. One ready context is picked round robin. Its pending bits are set
   and a compact record of the step enters the flight line. The context
   picked in the previous cycle is masked, because its ready bit was
   computed before that pick.
2. Expand. The selected step is expanded into the full step register.

The select is followed by a hold and a commit stage, which move the context
to its next phase and, for a compute step, ask the packer for the next step.
A context in the hold or commit stage is not ready, so a context issues at
most every fourth cycle. That costs nothing at the rates needed, because a
dependent step waits far longer.

The packer works in the background, one context per cycle, and refills the
pre-packed step of a context that has none:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Pick
     - A context that needs a step is picked round robin, and its generator
       state, column map and layout are registered.
   * - Generate 1 and 2
     - The generator produces the next four groups and the state after each,
       two groups per stage.
   * - Use
     - The banks, PEs, elements and scalar entries of each group are found
       through the column map.
   * - Fit
     - The groups are taken in order while they fit.
   * - Hand-over
     - The packed step and the generator state after it are written to the
       context table.

A packed step is therefore ready six cycles after the pick at the earliest.
A compute step is asked for in the commit stage of the step before it, two
cycles after its select, so the packer adds nothing to a dependent step,
which waits for a writeback 34 cycles after its predecessor issues. A
context whose steps are independent, such as the first C2R steps of an
order-8 column, issues every tenth cycle instead of every fourth. The pick
takes no context that is already being packed, and the pre-packed step of a
context is written only by the packer, so no stage searches the context
table.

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
   * - ``decide``
     - The step is the last before a decision, and its writeback carries
       the data that the decision needs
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

The packer takes the groups of a context in sequence order, up to four
groups, and stops at the first group that does not fit. A group fits when:

- the value PEs and basis PEs of the step so far and the group are at most
  16 each;
- none of its value, left-basis, right-basis or scalar banks is used by an
  earlier group of the step;
- it touches no element and no scalar entry that an earlier group of the
  step touches.

A bank is used by a group when the group reads or writes it, so two groups
never meet on a read port or a write port. Every figure is computed at run
time from the groups as mapped through the column map, for every order from
2 to 8. The PE sums and bank masks of the fit are prefixes over the four
candidates, because groups are taken without gaps.

.. list-table::
   :header-rows: 1

   * - Group
     - Value PEs
     - Basis PEs
     - Banks
   * - ``C2R(r, k)``
     - N - k
     - N
     - V row r, L column r
   * - ``R2Z(s, t, k)``
     - 2 (N - k) - 1
     - 2N
     - V rows s and t, L columns s and t
   * - ``MAG(r)``
     - N
     - 0
     - V row r, P row r
   * - ``NRM(s, t)``
     - N
     - 0
     - P rows s and t
   * - ``NRMF(s, t)``
     - N
     - 0
     - P rows s and t, scalar banks 0 to N - 1
   * - ``DMAG(k)``
     - N - k - 1
     - 0
     - V row k, P row k
   * - ``DPRE(k)``, ``DHGM(k)``
     - N - k - 1
     - 0
     - P row k, scalar banks m[k + 1] to m[N - 1]

A row of a group covers only the memory columns at its positions, that is
m[k] to m[N - 1] for ``C2R`` and ``R2Z``, m[k + 1] to m[N - 1] for the
downdate groups and every column for ``MAG``, ``NRM`` and ``NRMF``.

Pending bits are not part of the packing. They decide only when the packed
step is ready, so a step waits as a whole until every element and entry it
touches is clear. The sequencer keeps a pending bit for every value element,
every scalar entry and every direction-store entry of every context.
Selecting a step sets the bits of everything it touches, and the bits clear
with its writeback. Element (r, c) of P shares the bit of element (r, c) of
V, because no sequence needs them apart. Left-basis column r is touched
only by the C2R and R2Z groups on row r, and each of them touches row r of
V at every column not yet placed at its column step. The columns not yet
placed at a later step are among those of an earlier step and never run
out, so two groups on one left-basis column always share a value element,
and the value bits cover the left basis too.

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
     - Compute steps issue. The phase ends when the last step of the
       sequence, or the last step before a decision, is committed.
   * - Decide
     - Waiting for the answer of a deciding unit. Nothing of the context
       issues.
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

When ``ring_aborting`` is high for the ring of a context in the compute,
decide or reserve phase, the context issues no further step, waits until
nothing is in flight and no pack is under way, sends ``ctx_free`` and reports
``fin`` with ``ST_ABORTED``. A step
selected in the cycle in which the abort arrives still issues. A context
still in its load phase finishes its load steps first, so that the last load
request always reaches the staging buffer. A context whose reservation has
been presented is stored normally, because ``resv_valid`` cannot be
withdrawn.

Decisions
~~~~~~~~~

Some sequences depend on values that the steps compute, such as the pivot
of sorted QRD. The generator then stops at a decision point. The step that
holds the last group before it is marked ``decide``, and when that step is
committed the context enters the decide phase and sends a request. The
deciding unit takes its data from the writeback data bus, when the marked
step writes back, and answers with the context and a payload. The sequencer
applies the answer in the cycle after it arrives and asks for the next
step, and the context returns to the compute phase.

While a context waits, nothing of it issues and every other context keeps
issuing. An abort of a waiting context drains it, frees it and reports
``ST_ABORTED`` as for a computing one. Its marked step still writes back, so
the deciding unit still answers, and the sequencer drops an answer for a
context that is not in the decide phase. A context aborted between the
select and the commit of its marked step sends its request all the same,
so that every marked step has exactly one request and one answer. A freed
context cannot reach a decision again before the late answer has arrived,
because it must first load and compute.

.. list-table:: Request ``um_dec_req_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ctx``, ``mode``, ``order``
     - Context and its job
   * - ``point``
     - Decision point: ``DEC_PIVOT``, and ``DEC_RANK``, ``DEC_ROUND``,
       ``DEC_WINDOW`` and ``DEC_SHIFT`` for GMD and EVD
   * - ``k``, ``pair``, ``round``
     - Loop counters of the generator (the position being chosen for
       ``DEC_PIVOT``)

.. list-table:: Answer ``um_dec_rsp_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ctx``
     - Context
   * - ``payload``
     - 16 bits: the pivot's original column in bits 2:0, an EVD window
       (lo in bits 2:0, hi in bits 5:3) or a GMD round plan
   * - ``done``, ``fallback``
     - The job ends, or restarts as sorted QRD
   * - ``flags``, ``iterations``
     - Flags and iteration count for the completion record

The deciding units accept a request in every cycle, and the sequencer
accepts an answer in every cycle. The writeback data bus
(``um_wb_data_t``, from ``um_ctx``) carries, in the writeback cycle of every
written step, its context, kind and ``decide`` mark, the write enable, upper
entry bits and data of every scalar bank, and the part enables, word and
data of every value-memory bank.

The pivot unit ``um_seq_pivot`` answers ``DEC_PIVOT``. It takes the norms
that the marked step writes, with the written scalar banks as the candidate
columns, and compares them as unsigned 26-bit integers in a tree of three
registered levels (pairs, quads and the last two), the lower original index
winning a tie. The answer leaves three cycles after the writeback. The
sequencer then swaps the chosen column into the position being decided.

Re-read
~~~~~~~

A GMD job that restarts as sorted QRD keeps its context and asks the load
unit for its input again with ``reread``. The load unit reads the input into
the last staging slot, which no new job takes, so a re-read never waits
behind jobs that are waiting for a context. Only one re-read is in flight at
a time. The input is screened as for a sorted-QRD job (read error, then
non-finite parts), and ``reread_done`` returns the outcome.

.. list-table:: ``reread`` request
   :header-rows: 1

   * - Port
     - Meaning
   * - ``reread_ctx_i``
     - Context kept by the job
   * - ``reread_job_i``, ``reread_ring_i``
     - Job-table entry and ring of the job
   * - ``reread_addr_i``, ``reread_order_i``, ``reread_fmt_i``, ``reread_block_exp_i``
     - Input address, order, input format and block exponent from the
       descriptor

.. list-table:: ``reread_done`` answer
   :header-rows: 1

   * - Port
     - Meaning
   * - ``reread_done_ctx_o``
     - Context of the re-read
   * - ``reread_done_status_o``
     - ``ST_OK``, ``ST_READ_ERROR``, ``ST_NONFINITE`` or ``ST_ABORTED``
   * - ``reread_done_slot_o``
     - Staging slot for the load steps (15)
   * - ``reread_done_scale_o``, ``reread_done_flags_o``
     - Block scale and ``FLAG_ZERO_LINE`` of the new input, zero unless
       ``ST_OK``

With ``ST_OK`` the sequencer loads the context again through ``load_req``
with the answered slot, and the slot is freed by the last load step. With
any other status the job ends. The sequencer reports ``fin`` with that status
and releases the context with ``ctx_free``, and the slot is already free.
From ``reread`` until ``reread_done`` the context stays held, so the
sequencer neither frees it nor lets an abort of its ring release it. The
load unit answers ``ST_ABORTED`` when the ring was aborting at the end of the
read. While ``reread_valid_i`` is low the other request ports are ignored,
so a top level without GMD ties it low and leaves the rest open.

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
   * - ``reread``
     - sequencer to load unit
     - valid/ready, once per GMD job that restarts as sorted QRD. Ready
       while the re-read slot is free, and low in reset.
   * - ``reread_done``
     - load unit to sequencer
     - Valid only, once per accepted ``reread``, at least one cycle after
       the last R beat of the re-read.
   * - ``fin``
     - sequencer to job queue
     - With ``ctx_free`` of an aborted context, status ``ST_ABORTED``.
   * - ``wb_data``
     - context memory to deciding units
     - Cycle c + ``STEP_WB_OFFSET`` of every load and compute step.
   * - ``dec_req``
     - sequencer to deciding units
     - Valid only, in the cycle after the commit of a marked step.
   * - ``dec_rsp``
     - deciding units to sequencer
     - Valid only. The pivot unit answers three cycles after the marked
       step's writeback.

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

Groups name columns by position. The expansion reaches memory column m[j]
for position j, where m is the column map of the context, so "column k"
above is memory column m[k]. The map is the identity for every mode except
sorted QRD. Rows are never mapped, so the basis columns of a group are the
same for every map.

Sorted-QRD groups
~~~~~~~~~~~~~~~~~

The six groups of sorted QRD (``doc/decompositions.rst``) use one value PE
per column and no basis PE, placed at the group's PE base in position
order. None of them has a lockstep follower.

.. list-table::
   :header-rows: 1

   * - Group
     - Operation
     - x operand
     - y operand
     - Written
   * - ``MAG(r)``, ``DMAG(k)``
     - ``CVEC``
     - Re v (row r or k)
     - Im v
     - x_o to Re p
   * - ``NRM(s, t)``
     - ``CVEC``
     - Re p_s
     - Re p_t
     - x_o to Re p_s
   * - ``NRMF(s, t)``
     - ``CVEC``
     - Re p_s
     - Re p_t
     - x_o to scalar entry c
   * - ``DPRE(k)``
     - ``PRE``, no halving
     - scalar entry c
     - Re p_k
     - x_o to Re p_k, y_o to Im p_k
   * - ``DHGM(k)``
     - ``HGM``
     - Re p_k
     - Im p_k
     - x_o to scalar entry c

A write to P names only the parts in the table, so the other part of the
word keeps its value.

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

Sequence generator
------------------

Every context keeps a small generator state in the context table, and one
shared generator in the packer turns a state into the next group and the
state after it. The pack stages apply it four times per step. No sequence
is read from a table, except the pairs of the R2Z tree, which depend only on
the list length and are built at elaboration (``TREE_TABLE`` in
``um_step_pkg``, pairs in offsets from the first row of the list).

.. list-table:: Generator state ``um_gen_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``mode``
     - Mode of the job
   * - ``seg``
     - Segment of the sequence (``um_seg_e``)
   * - ``k``
     - Column step, or the position being chosen in ``SEG_DECIDE``
   * - ``row``
     - Row of a C2R or MAG loop
   * - ``pair``
     - Pair of a tree, counted over all its rounds
   * - ``round``, ``lo``, ``hi``
     - Kept for GMD and EVD

The column map m (eight 3-bit entries) is kept beside the state and starts
as the identity. The reservation carries it in ``resv.perm`` in the record's
encoding (m[j] in bits 3j + 2 to 3j for j below N, zero above) for sorted
QRD, and ``perm`` is zero for QRD.

.. list-table:: Segments of QRD and sorted QRD
   :header-rows: 1

   * - Segment
     - Group
     - Next
   * - ``SEG_MAG``
     - ``MAG(row)``
     - row + 1, or ``SEG_NORM`` after row N - 1
   * - ``SEG_NORM``
     - ``NRM`` of the pair, ``NRMF`` for the last
     - pair + 1, or ``SEG_DECIDE`` with k = 0
   * - ``SEG_C2R``
     - ``C2R(row, k)``
     - row + 1, then ``SEG_TREE``, or ``SEG_DONE`` after k = N - 1
   * - ``SEG_TREE``
     - ``R2Z`` of the pair of column step k
     - pair + 1, then ``SEG_DMAG`` for sorted QRD with k at most N - 3,
       else ``SEG_C2R`` with k + 1
   * - ``SEG_DMAG``, ``SEG_DPRE``, ``SEG_DHGM``
     - ``DMAG(k)``, ``DPRE(k)``, ``DHGM(k)``
     - the next, then ``SEG_DECIDE`` with k + 1
   * - ``SEG_DECIDE``, ``SEG_DONE``
     - none
     - ``SEG_C2R`` with row = k after the pivot choice

QRD starts in ``SEG_C2R`` and sorted QRD in ``SEG_MAG``. A pack that ends
in ``SEG_DONE`` marks its step as the last of the sequence, and one that
ends in ``SEG_DECIDE`` marks it ``decide``.

GMD and EVD states
~~~~~~~~~~~~~~~~~~

GMD and EVD have no sequence yet. Their segments, group kinds and decision
points are reserved so that they add states without changing the packer.

GMD starts in ``SEG_BIDIAG``, which alternates left groups on column k (the
``C2R`` and ``R2Z`` of QRD, Q in lockstep and mirrored) with right groups on
row k (``GROUP_RC2R`` and ``GROUP_RR2Z``, which rotate columns of V and P in
lockstep, P not mirrored), with k and pair as loop counters. A
``DEC_RANK`` decision then compares the smallest and largest diagonal
element, and its answer either continues or restarts the job as sorted QRD
with ``fallback`` set. ``SEG_MEAN`` runs ``GROUP_LOG`` on each diagonal
element, a ``GROUP_SUM`` tree of pre-adds on the scalar file, ``GROUP_SCALE``
for orders other than 2, 4 and 8, and ``GROUP_EXP``. ``SEG_EQUALIZE`` runs
rounds of ``GROUP_EQUAL`` on node pairs of one parity, with ``round``
counting the rounds, and a ``DEC_ROUND`` decision after each round plans the
next one or ends the job (``done``).

EVD starts in ``SEG_TRIDIAG``, which applies two-sided groups
(``GROUP_TC2R``, ``GROUP_TR2Z``) column by column. Each shifted QR
iteration runs ``SEG_SHIFT`` (``GROUP_SHIFT`` subtracts mu from the diagonal
of the window lo to hi), ``SEG_CHAIN`` (``GROUP_CHAIN``, R2Z on adjacent
rows with their directions written to the direction store), ``SEG_REPLAY``
(``GROUP_REPLAY``, the stored directions replayed on the columns) and
``GROUP_UNSHIFT``. A ``DEC_WINDOW`` decision after each iteration returns
the deflated window lo and hi, or ``done``, and a ``DEC_SHIFT`` decision
gives the Wilkinson shift where the descriptor selects it. ``round`` counts
the iterations up to the descriptor's cap.

Sequencer testbench
-------------------

The unit testbench (``dv/unit/um_seq``, run by ``make test``) connects the
sequencer, the context memory, the pivot unit and both PE arrays, and stands
in for the load and store units. It reads its matrices and the expected R
and Q from ``dv/tests/cases/seq_qrd.hex``, and the expected sorted-QRD
results of the same matrices from ``dv/tests/cases/seq_sqrd.hex``. Both are
written by ``dv/unit/um_seq/make_cases.py`` from the reference model. For
every issued step it checks that each group is the next one of its
context's sequence, that every operand of the group names the expected
element of its own context (a step that used one bank for two groups would
fail here), that no element or scalar entry is read before the write of an
earlier step has landed, and that no PE is active outside a group. It
compares R and Q bit for bit with the model when the last store step
arrives, and checks that every started job is stored or aborted once and
every context is released once.

For sorted QRD the testbench builds the sequence in positions from the QRD
sequence of the cases and follows the column map itself. At the writeback
of every marked step it checks that the written norms are those of the
columns at positions j to N - 1, chooses the pivot again from them and
swaps its own map, so that every later group is checked against a map that
does not come from the pivot unit. It checks ``resv.perm`` against that
map and against the model. The value memory, Q and the map must match the
model bit for bit, R must be zero below the diagonal in pivot order with a
real non-negative diagonal, and Q times the value memory must match the
input within 2^-9 of its largest part, a check that QRD jobs pass too.

.. list-table::
   :header-rows: 1

   * - Phase
     - Jobs
   * - Mixed orders
     - Six matrices of every order 2 to 8 (Gaussian, a zero row, a zero
       column, all zero), twice, with up to 32 contexts interleaved
   * - Sorted QRD
     - The mixed set as sorted QRD, then sorted and plain QRD alternating
   * - 4x4 batch
     - 256 matrices started as fast as contexts free up, for the rate
   * - Abort
     - The mixed set again, sorted and plain QRD alternating, with ring 2
       aborting for 600 cycles
   * - Aborts during pivot choices
     - The mixed set of order 3 and up as sorted QRD, twice, with ring 2
       aborting for one cycle whenever one of its contexts waits for a
       choice, at most every 150 cycles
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

Packer testbench
----------------

The unit testbench ``dv/unit/um_seq_pack`` drives the packer alone from
eight lanes, each running one job at a time, with a new pack started in
most cycles so that several contexts are in the pipeline together. It runs
40 jobs of every order 2 to 8, QRD and sorted QRD alternating, each with a
random initial column map, and at every decision point it swaps a random
remaining column into place, as any answer might. Its own model of the
sequences and of the bank layout checks every packed step: the groups are
the next ones of the sequence, in order and each exactly once, no bank of
V, L or P, no scalar bank and no element is used twice in a step, the PE
sums stay within 16 and the PE bases are the prefix sums, the touched
elements are those of the groups, and the step stops only at a group that
does not fit, at a decision point or after four groups.
