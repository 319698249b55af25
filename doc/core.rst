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

Register-file macros
~~~~~~~~~~~~~~~~~~~~

The masked RAM wrapper ``um_ram_1r1w_mask`` places an array in the
platform's 1R1W register-file macros when its shape fits one of them, and
keeps it in flops otherwise. An array goes to a macro shape when it holds at
least 2,048 bits, fills at least half of the macro's words, and fills at
least three quarters of the bits of the macros placed side by side for its
width. A wrapper word can be split into equal parts, each with its own write
enable, which the wrapper turns into the macro's per-bit write mask. A word
of one part is written whole, with the mask tied high. The choice is made at
elaboration from the shape alone, so no unit names a macro.

.. list-table::
   :header-rows: 1

   * - Array
     - Wrapper shape
     - Macros
   * - V, L and P banks (``um_ctx_mem``)
     - 64 words of 54 bits, one a bank, in two parts: real (bits 26:0) and
       imaginary (bits 53:27)
     - 48 ``fakeregfile_64x64``
   * - Staging buffer (``um_ld_stage``)
     - 64 words of 58 bits, one a bank, word 4 slot + step
     - 16 ``fakeregfile_64x64``
   * - Store buffer (``um_st_buf``)
     - 16 words of 162 bits, one a bank, holding the V, L and P pools and
       written whole
     - 64 ``fakeregfile_32x46``, four side by side a bank

The scalar file, the direction store, the job queue's tables and the copies
kept by the deciding units use the plain wrapper ``um_ram_1r1w``, which is
always built of flops and holds its read data until the next read. Some of
its users rely on that, and a macro gives no data after a cycle without a
read, so only the three arrays above use the masked wrapper. The store
buffer's pools share a word because they are written together at one row and
read one at a time, and a 16-word bank fills half of the smallest macro.

A macro returns the word in the cycle after the read address, as the flop
banks did, so the step timing below is unchanged. Its read data is
undefined after a cycle without a read and for the bits of a word that the
same edge writes. The wrapper asserts in simulation that no macro word is
read and written in one cycle, except in the V, L and P banks, where
``um_ctx`` replaces the data of such a read (see Write forwarding). The
macros have no reset, and each array keeps what it reads before a write
away from results:

- Context memory. A load step writes every word of its context's quarters
  in V, L and P, the zeros outside the matrix included, and its pending bits
  hold back every other step of the context until the last load step has
  written. Compute and store steps read only their own context's words, so
  no word is read before it is written. ``um_ctx`` asserts this against a
  record of the words written since reset, in which a forwarded part
  counts as written (``ctx_read_written``).
- Staging buffer. Beat placement writes only the elements inside the
  matrix, so a load step also reads words outside it that hold nothing, or
  an earlier job's values. The staging buffer replaces those words with
  zero in ``load_data``, and the Hermitian check compares only elements
  inside the matrix, so such a read reaches no result and no control
  output. A load step reads only a slot whose beats have all arrived
  without error. ``um_ld_stage`` asserts that every word placed in
  ``load_data`` was written since reset (``stage_read_written``), and reads
  the banks only for a load step or a check, so an idle read never meets a
  beat written to the same word.
- Store buffer. A store step writes V, L and P at its row in every bank.
  P holds a result only for jobs with a right basis that is not built from
  the column map, and the beat generator reads P only for those. It reads
  only elements of the job's own rows and only the pool it sends, so no
  word is read before it is written. ``um_st_buf`` asserts this
  (``buf_read_written``), and also that every word read was written for
  the job that now holds its row (``buf_read_landed``).

The records behind ``ctx_read_written``, ``stage_read_written`` and
``buf_read_written`` count writes since the last reset, so a stale word of
an earlier job inside the matrix would pass them. ``buf_read_landed``
clears a row's record when its job is freed. The top-level tests compare
every output with the model bit for bit, which would show such a word.

Write forwarding
~~~~~~~~~~~~~~~~

A write lands in the banks at the end of the cycle after its write half,
and a read returns its word in the cycle after its address. Every read port
of ``um_ctx`` (the 48 V, L and P banks, the 8 scalar banks and the 4
direction banks, for compute and store steps alike) therefore forwards the
two writes that land too late for the banks (``um_ctx_fwd``, one per bank):

.. list-table::
   :header-rows: 1

   * - Write of the word in read cycle r
     - Lands at the end of
     - Read data in cycle r + 1 taken from
   * - Write half in cycle r
     - r + 1
     - the write registers
   * - Write registers in cycle r
     - r
     - a copy of the write registers delayed by one cycle
   * - Earlier writes
     - r - 1 or before
     - the bank

Forwarding works per part, because the real and imaginary parts of a word
have separate write enables, and a part that both writes hold takes the
write half. The matches are computed in the address cycle and registered,
so the data cycle adds only an AND-OR select in front of the operand
crossbar and the store registers. The context numbers of the scalar and
direction reads are compared with those of both writes once for all banks.

A write lands at the edge that ends cycle c + ``STEP_WB_OFFSET`` of its
step's issue cycle c, and a read issued in cycle r sees every write that
lands at the edge that ends r + 1 or earlier. A dependent read may therefore
be issued from cycle c + ``STEP_DEP_ISSUE`` (c + 32) on, and never earlier,
which the pending bits of the sequencer ensure. A write further ahead is not
seen, so a step that reads a
word before a later step overwrites it gets the old value. Each
``um_ctx_fwd`` keeps a simulation record of its array and asserts that
every read returns the newest write that lands by the end of its data
cycle (``fwd_read_newest``).

A write of one part that lands at the end of a read's own cycle leaves the
other part of the word to the bank, whose macro is written in that cycle.
The project's macro model returns the old bits outside the write mask, but
the design does not rely on it: no operand and no store step may use such a
part, unless the write half of the same cycle carries it, and ``um_ctx``
asserts this (``ctx_part_collision``). The group sequences of every mode
contain no such read, and no test fires the assertion.

Steps
-----

A step belongs to one context and is either a load step, a compute step or
a store step. The sequencer issues at most one step per cycle, and a context
never issues in two consecutive cycles. Every step has the same timing, so
the writes of one step never meet the writes of another.

Sequencer modules
~~~~~~~~~~~~~~~~~

The sequencer ``um_seq`` connects the modules below by name and carries the
assertions that span more than one of them. The step timing constants
(``ISSUE_LEAD`` and the flight taps) and the round-robin picks are in the
package ``um_seq_flow_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Contents
   * - ``um_seq_ctx``
     - ``rtl/um_seq_ctx.sv``
     - Context table (phase, job, generator state, column map, packed steps,
       pending bits and in-flight count of every context), ring abort
       levels, starts and the packer pick
   * - ``um_seq_select``
     - ``rtl/um_seq_select.sv``
     - Select, hold and commit stages, the flight line with its clear,
       retire and write taps, and the load request
   * - ``um_seq_issue``
     - ``rtl/um_seq_issue.sv``
     - Describe, place and read stages of the issue half
   * - ``um_seq_write``
     - ``rtl/um_seq_write.sv``
     - Write half, expanded from the flight record
   * - ``um_seq_place``
     - ``rtl/um_seq_place.sv``
     - Placement of group lanes onto the PEs, used by the issue and write
       halves
   * - ``um_seq_pack``
     - ``rtl/um_seq_pack.sv``
     - Packer
   * - ``um_seq_decide``
     - ``rtl/um_seq_decide.sv``
     - Decision requests, the registered pivot, GMD and EVD answers, and the
       generator states after them
   * - ``um_seq_release``
     - ``rtl/um_seq_release.sv``
     - Store reservation, context release, and the re-read request and
       answer

Step pipeline
~~~~~~~~~~~~~

Each context keeps its next step pre-packed, with a registered ready bit,
and a compute context can keep one more packed step behind it.
Issue takes four stages, because selecting a context and expanding its
groups into PE controls and bank reads do not fit in one cycle:

1. Select. One ready context is picked round robin. Its pending bits are set
   and a compact record of the step (the flight record) enters the flight
   line. The context picked in the previous cycle is masked, because its
   ready bit was computed before that pick. The grant is kept one-hot, and
   each context sets its pending bits and its in-flight count from its own
   packed step under its own grant bit, so no multiplexer of packed steps
   lies between the arbiter and the context table.
2. Describe. Every group of the step is described lane by lane (see Group
   descriptions below), and the PE controls and operand sources of its
   lanes are registered, group by group.
3. Place. The lanes of each group are shifted to the group's PE bases. The
   packer gives every group its own PE range, so each PE takes the OR of
   the lanes that land on it, and the placed PEs are registered.
4. Read. The bank, scalar and direction reads are decoded from the
   operands of the placed PEs, and the issue half is registered. The word
   of a bank that is not read is zero, so that each bank's read address
   comes from a register of its own.

The write half is expanded from the flight record in three stages of the
same kind, which register the destinations of every lane group by group,
then the destinations placed on the PEs, and then the bank, scalar and
direction writes. Neither half stores a description per context.

The select is followed by a hold and a commit stage, which move the context
to its next phase and, for a compute step, move the step behind up.
A context in the hold stage is not ready. In the commit stage its ready bit
is computed from the step behind, which moves up in that cycle, so a context
issues at most every third cycle.

The packer works in the background, one context per cycle, and refills the
packed steps of a context:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Pick
     - A context is picked, and its generator state, column map and layout
       are registered (see below for the order).
   * - Generate 1 to 4
     - The generator produces the next four groups and the state after each,
       one group per stage.
   * - Use
     - The banks, PEs, elements and scalar entries of each group are found
       through the column map.
   * - Fit
     - The groups are taken in order while they fit (``fit_groups`` of
       ``um_seq_gen_pkg``, see Packing).
   * - Hand-over
     - The packed step and the generator state after it are written to the
       context table.

The ready bit of a step handed over to an empty place is computed in the
hand-over cycle, so a packed step can be selected eight cycles after its
pick at the earliest. A compute context asks for a pack whenever one of its
two places is free and its sequence has not stopped at its end or at a
decision, and the step that has been selected counts as gone from its select
on. The step behind is therefore packed while the one before it waits, so
the packer adds nothing to a dependent step, which issues 32 cycles after
its predecessor. A step handed over in the cycle of a
commit takes the place behind the step that moves up.

The pick takes, in this order:

1. a GMD context in the cycle in which its answer is applied, with the
   generator state after the answer, unless the answer ends the job or
   falls back;
2. an EVD context in the cycle in which its answer is applied, unless the
   answer is final, with the generator state after the answer;
3. a sorted-QRD context in the cycle in which its pivot is applied, with
   the generator state and column map after the pivot;
4. the context whose step is handed over in this cycle, with the generator
   state after that step, when a place stays free behind the step and no
   other context asks for a pack;
5. a context that asks for a pack, round robin.

An answered context holds no packed step, while a context in the round
robin may still hold one and ask only for the place behind it, so answers
go first. An answered context that loses the pick to another answer, and a
context after a final EVD answer that leaves groups to run, ask for a pack
as usual. The round-robin pointer moves only when the round robin picks.

A context whose steps are independent, such as the first C2R steps of an
order-8 column, therefore issues every third cycle while its two packed
steps last, and then at best every seventh cycle, at the rate of its chained
packs. The pick takes no context that is already being packed, other than
the one whose step is handed over, and the packed steps of a context are
written only by the packer, so no stage searches the context table.

All offsets below are counted from the issue cycle c, the cycle in which
``step_valid`` is high.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - c - 4
     - Select. Pending bits of the step are set.
   * - c - 3
     - Describe. The next step of the context is packed from this cycle on.
   * - c - 2
     - Place.
   * - c - 1
     - Read.
   * - c
     - Issue. Bank, scalar and direction read addresses are applied.
   * - c + 1
     - Read data routed to the PE operands.
   * - c + ``STEP_PE_START`` (2)
     - PE inputs valid (``vpe_in``, ``bpe_in``). Store data on ``store_*``
       (``STORE_DATA_OFFSET``, store steps only).
   * - c + 27
     - Pending bits of the step clear (flight tap ``CLEAR_TAP``).
   * - c + 29
     - The step retires, and the in-flight count of its context drops
       (flight tap ``RETIRE_TAP``).
   * - c + ``STEP_PE_START`` + ``L_PE`` (32)
     - PE results valid. The write half of the step arrives with them, and
       load data is driven (``LOAD_DATA_OFFSET``). A dependent step can
       issue (``STEP_DEP_ISSUE``).
   * - c + ``STEP_WB_OFFSET`` (33)
     - Banks written. ``wb`` is valid.

The banks are written at the edge that ends cycle c + ``STEP_WB_OFFSET``.
A dependent step can issue in cycle c + ``STEP_DEP_ISSUE``, one cycle
before that, because the context memory forwards the write to reads issued
in that cycle and the next (see Write forwarding). The issue-to-dependent-issue
time T is therefore 32 cycles. The pending bits of a step clear in cycle
c + ``STEP_WB_OFFSET`` - ``ISSUE_LEAD`` - ``STEP_FWD_DEPTH`` (c + 27),
because a step selected in the following cycle issues four cycles later. The step retires ``STEP_FWD_DEPTH`` cycles after the clear, so that
a store step selected after the retirement issues after the write has
landed, and ``ctx_free`` of a draining context comes no earlier than its
last write. The sequencer takes these times from its own flight record
(``ISSUE_LEAD`` in ``um_seq_flow_pkg`` is the select-to-issue distance of 4),
expands the write half from the same record, and checks that the write half
and ``wb`` arrive for the same context three and four cycles after the
retirement. A deeper expansion therefore moves the select, the clear and the
retirement earlier by the same amount and leaves T unchanged.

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
``um_ctx`` builds each operand input and each written result only for the
sources that the step generators use (``doc/implementation.rst``, Layout),
and an assertion stops a simulation in which a step names another.

.. list-table:: Write half
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``, ``ctx``, ``kind``
     - The step being written
   * - ``decide``
     - The step is the last before a pivot choice, and its writeback carries
       the data that the decision needs
   * - ``bank[m][b]``
     - Word, and a result select for each of the real and imaginary parts
   * - ``scalar[k]``
     - Upper entry bits, a result select and the source tag
       (``um_gmd_src_e``) of the group that writes the bank
   * - ``dir[k]``
     - Enable, upper entry bits and the value PE whose direction word is
       written

A result select names a value or basis PE and its x, y or z result, or zero,
one or the load data of the bank. Each bank has a write enable for each
part, so a step can write one part of a word and leave the other.

Packing
~~~~~~~

The packer takes the groups of a context in sequence order, up to four
groups, and stops at the first group that does not fit. A group fits when:

- the value PEs and basis PEs of the step so far and the group are at most
  16 each;
- none of its value, left-basis, right-basis, scalar or direction banks is
  used by an earlier group of the step;
- it touches no element, no scalar entry and no direction entry that an
  earlier group of the step touches.

A bank is used by a group when the group reads or writes it, so two groups
never meet on a read port or a write port. A direction bank is used once per
step, for a replay or for a stored word, and a group touches every direction
entry it replays or stores. In the present EVD sequence a group that meets an
earlier group of its step on a direction bank or entry also meets it on an
element, another bank or the PE count, so the direction rule never decides
a fit alone. It is kept for any other sequence. Every figure is computed at run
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
in cycle c + 27 of its issue cycle c, so that a dependent step issues from
c + ``STEP_DEP_ISSUE`` on (see Step pipeline). Element (r, c) of P shares the bit of element (r, c) of
V, because no sequence needs them apart. In QRD and sorted QRD, left-basis
column r is touched only by the C2R and R2Z groups on row r, and each of
them touches row r of V at every column not yet placed at its column step.
The columns not yet placed at a later step are among those of an earlier
step and never run out, so two groups on one left-basis column always share
a value element, and the value bits cover the left basis too.

GMD adds the groups of ``doc/decompositions.rst`` (``RC2R`` to ``EQY``).
The step package describes each of them element by element and entry by
entry (``gmd_desc``, see Group descriptions), and the banks, PEs, elements
and scalar entries of the fit, the operands of the issue half and the writes
of the write half all follow from that one description. The left groups of GMD are the
``C2R`` and ``R2Z`` of QRD, and the one that writes b_kk for the last time
also writes G_k.

.. list-table::
   :header-rows: 1

   * - Group
     - Value PEs
     - Basis PEs
     - Banks
   * - ``RC2R(k, c)``
     - N - k
     - N
     - V column c from row k, P column c
   * - ``RR2Z(k, s, t)``
     - 2 (N - k) - 1
     - 2N
     - V columns s and t from row k, P columns s and t
   * - ``EQR(k)``
     - k + 2
     - 2N
     - V columns k - 1 and k of rows 0 to k, P columns k - 1 and k, scalar
       T0 and T3
   * - ``EQL(k)``
     - N - k + 1
     - 2N
     - V rows k - 1 and k from column k - 1, L columns k - 1 and k, scalar
       entry k
   * - Scalar groups
     - One per operation
     - 0
     - The entries they read and write, and the diagonal elements of
       ``EQA`` and ``EQB``

GMD groups take no pending bits for the left basis either, because the
value bits cover it in the same way. Besides the left groups, only
``EQL(k)`` touches L, in columns k - 1 and k, and it touches rows k - 1 and
k of V from column k - 1 on. Every GMD group on left-basis column r
therefore touches element (r, N - 1) of V. A left-basis element of an EVD
group takes the bit of the value element with the same row and column
(``left_bits`` of ``desc_use``), which orders the group after every earlier group on those elements. GMD
leaves this bit out, because ``EQL(k)`` would take the bits of value
columns k - 1 and k, which ``EQL(k - 2)`` touches, and the ``EQL`` groups
of a round would run one T apart.

Group descriptions
~~~~~~~~~~~~~~~~~~

Both halves of a step are expanded from group descriptions
(``um_group_desc_t`` in ``um_step_desc_pkg``), one per group, which
``step_desc`` of ``um_seq_gen_pkg`` returns. A QRD or sorted-QRD group is
described by ``qrd_desc`` with its columns taken through the column map, a
GMD group by ``gmd_desc`` and an EVD group by ``evd_desc``. The packer
takes the use of a described group from the same description
(``desc_use``), and the QRD groups keep the shorter rules of the tables
above. A description holds 16 value lanes, 16 basis lanes, one cleared
element and one direction write. Value lane p runs on value PE vbase + p
and basis lane p on basis PE bbase + p, where vbase and bbase are the PE
bases that the packer gave the group. The valid lanes of a description must
start at lane 0 and leave no gap. Every lane is written at a fixed position,
and the row, column or entry that it works on is computed from the lane
number and the group's k, s and t, so no lane position depends on the group.
The PE counts of ``desc_use`` are sums of the lane valid bits, added as a
balanced tree.

.. list-table:: Value lane ``um_lane_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``op``, ``half``
     - Operation of the PE and the halving of ``PRE``
   * - ``x``, ``y``, ``z``
     - Operands: an element of V, L or P with its part, a scalar entry, or
       zero
   * - ``xd``, ``xs``, ``yd``, ``zd``
     - Destinations of x_o (two), y_o and z_o, each one part of an element
       or a scalar entry, or none
   * - ``tag``
     - Source tag of every scalar write of the lane
   * - ``dsrc``, ``dir_entry``, ``mirror``
     - Direction source of a rotation (``CROT`` or ``CROTZ``).
       ``DSRC_LOCK`` follows the group's first value PE in lockstep,
       ``DSRC_STORE`` replays direction entry ``dir_entry``. ``mirror``
       goes to the PE.

.. list-table:: Basis lane ``um_blane_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``x``, ``y``
     - Operands, which are also the destinations of x_o and y_o
   * - ``dsrc``, ``dir_entry``, ``mirror``
     - As for a value lane. A basis lane always rotates.
   * - ``zpass``
     - The PE runs ``CROTZ`` (``um_bop_t.zpass``)

A replayed entry e is read at issue from direction bank e mod 4 at word
4 ctx + (e >> 2), and the PE step names bank e mod 4 in ``dir_bank``.
``clear`` names an element whose real part (``clear_re``), imaginary part
(``clear_im``) or both are written with zero. With ``dir_wr`` set, the
direction word of the group's first value PE is written to entry
``dir_wr_entry`` in the writeback cycle, through ``dir[k]`` of the write
half. Reading and writing direction entries follows the direction pending
bits, as the scalar entries do, so a replay issues only after the word it
replays has been written.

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

The store unit registers the words and the tag as they arrive and looks up
the step's buffer row in the next cycle. The write is registered again, in
a copy for each bank, so the step lands in the buffer at the end of cycle
c + ``STORE_DATA_OFFSET`` + 2. The job is handed to the write side in the
look-up cycle of its last step, one cycle before that step lands. The
write side loads the job into its ready register and queues a transaction,
and the beat generator starts the walk and forms the addresses, so the
first read of the job comes four cycles after the hand-on, two cycles after
the last write. ``um_st_buf`` asserts that no word is read before its write
lands (``buf_read_landed``).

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
   * - Re-read
     - A GMD job failed its rank test and waits to present ``reread``.
   * - Held
     - ``reread`` accepted, waiting for ``reread_done``.

The reservation is presented as soon as the last compute step has been
selected, while it and earlier steps are still in flight, so that the store unit's answer overlaps
the last writeback. At most one reservation is presented at a time and the
contexts waiting for it are served round robin. ``resv_valid`` stays high with
a stable payload until ``resv_ready``. After the reservation is accepted the
store steps issue, and the context is released with ``ctx_free`` after its
last store step has read the memories. ``ctx_free`` can arrive one cycle
before the last store data.

The sequencer registers ``ring_aborting``, so an abort takes effect in the
cycle after the input rises. From then on a context of that ring in the
compute, decide or reserve phase issues no further step, waits until
nothing is in flight and no pack is under way, sends ``ctx_free`` and
reports ``fin`` with ``ST_ABORTED``. A step selected in the cycle in which
the abort takes effect still issues, so the last step of an aborted context
issues up to five cycles after ``ring_aborting`` rises. The in-flight count
of a step drops four cycles before its write, and ``ctx_free`` leaves two
cycles after the release pick, so ``ctx_free`` of a draining context
arrives in the cycle of its last write at the earliest. A context
still in its load phase finishes its load steps first, so that the last load
request always reaches the staging buffer. A context whose reservation has
been presented is stored normally, because ``resv_valid`` cannot be
withdrawn. The reservation pick does not look at the abort levels, so that
they stay off the pick and the reservation fields. A pick whose ring's
abort has taken effect presents nothing, and the context drains instead.

Decisions
~~~~~~~~~

Some sequences depend on values that the steps compute, such as the pivot
of sorted QRD. The generator then stops at a decision point. The step that
holds the last group before it is marked ``decide``, and when that step is
committed the context enters the decide phase and sends a request. The
deciding unit takes its data from the writeback data bus, when the marked
step writes back, and answers with the context and a payload. The sequencer
applies the answer in the cycle after it arrives and asks for the next
step, and the context returns to the compute phase. The packer picks the
context in the cycle in which its answer is applied (see Step pipeline for
the exceptions), so its next step can be selected eight cycles later.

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
     - Decision point: ``DEC_PIVOT`` for sorted QRD, ``DEC_RANK`` and
       ``DEC_ROUND`` for GMD, ``DEC_WINDOW`` for EVD. ``DEC_SHIFT`` is
       reserved.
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
       (lo in bits 2:0, hi in bits 5:3, the deflation mask in bits 12:6 and
       the side of the Wilkinson shift in bit 13) or a GMD round plan
   * - ``done``, ``fallback``
     - The job ends, or restarts as sorted QRD
   * - ``flags``, ``iterations``
     - Flags and iteration count for the completion record

The deciding units accept a request in every cycle. The sequencer has one
answer port for the pivot unit (``dec_rsp``), one for ``um_gmd``
(``gmd_rsp``) and one for ``um_evd`` (``evd_rsp``), and applies an answer
from each in the same cycle, because a context waits for one decision at a
time. The point of a request follows from the segment the generator stopped
in: ``SEG_DECIDE`` asks ``DEC_PIVOT``, ``SEG_RANK`` asks ``DEC_RANK``,
``SEG_ROUND`` and ``SEG_START`` ask ``DEC_ROUND``, and ``SEG_WINDOW`` asks
``DEC_WINDOW`` with ``round`` set to the generator's iteration count. The
marked steps before ``SEG_DECIDE`` and ``SEG_WINDOW`` carry the mark on
their write half, so that the pivot unit and ``um_evd`` see their
writeback. GMD steps do not, because ``um_gmd`` waits for the tagged
scalar writes instead. The writeback data bus (``um_wb_data_t``,
from ``um_ctx``) carries, in the writeback cycle of every written step, its
context, kind and ``decide`` mark, the write enable, upper entry bits,
source tag and data of every scalar bank, and the part enables, word and
data of every value-memory bank. The word of a bank that is not written is
zero, so that synthesis keeps a word register for each bank and does not
merge them into one net to all 48 macros. ``um_gmd`` takes the tag of
every bank that is not written as ``GMD_SRC_NONE``.

An EVD answer is applied with ``evd_gen_answer`` of ``um_seq_evd_pkg``.
When ``done`` is set, the answer's flags are added to those of the job and
its ``iterations`` go to the record, as for a final GMD answer. The context
then runs the groups that the generator still has after the answer, such
as the zeroing of deflated elements, and ends its compute phase with the
last of them. If the generator has none (it stops in ``SEG_DONE`` or in a
decision segment), the context enters the reserve phase at once. An answer
without ``done`` returns the context to the compute phase.

A GMD plan can reach a decision with no group in between, for example when
a round has an empty active set and an empty set before it. The pack then
holds an empty compute step with only the decide mark, which issues and
writes nothing, so that every request still follows a committed step.

The pivot unit ``um_seq_pivot`` answers ``DEC_PIVOT``. It takes the norms
that the marked step writes, with the written scalar banks as the candidate
columns, and compares them as unsigned 26-bit integers in a tree of three
registered levels (pairs, quads and the last two), the lower original index
winning a tie. The answer leaves three cycles after the writeback. The
sequencer then swaps the chosen column into the position being decided.

GMD decisions
~~~~~~~~~~~~~

``um_gmd`` answers the ``DEC_RANK`` and ``DEC_ROUND`` requests of GMD
contexts. It keeps its own copies of the scalar entries that the decisions
need, taken from the scalar writes of the writeback, so that it never reads
the scalar file. A request is answered once every write it waits for has
arrived, which may be before or after the marked step writes back.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``glob_cfg_i``
     - in
     - ``rank_shift`` is the exponent p of the rank test
   * - ``start_valid_i``, ``start_ready_i``, ``start_i``
     - in
     - Context starts from ``um_ld`` and the ready of ``um_seq``. A start
       is taken in a cycle with both valid and ready. A start with
       ``mode`` = ``MODE_GMD`` makes the context known and clears its
       state. Any start of the context drops the writes and the answer of
       its previous job that are still inside the unit.
   * - ``wb_data_i``
     - in
     - The writeback data bus (``um_wb_data_t``). The unit takes the scalar
       writes with their source tags, and the value-memory writes, in the
       writeback cycle of every load and compute step.
   * - ``req_valid_i``, ``req_i``
     - in
     - Requests, one per cycle at most. Points other than ``DEC_RANK`` and
       ``DEC_ROUND`` are ignored.
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - Answers, one per request, at most one per cycle

The source tag (``um_gmd_src_e`` in ``um_step_pkg``) names the group that wrote each bank. The sequencer carries it in the flight record and on the writeback data bus, and the unit reads it there.
Every scalar write of a GMD context must carry the tag of its group, and
the unit takes only these combinations:

.. list-table::
   :header-rows: 1

   * - Tag
     - Group
     - Entries taken
   * - ``GMD_SRC_G``
     - The left group that writes G_k (last ``R2Z`` of left step k, or
       ``C2R(N - 1, N - 1)``)
     - 8 to 15
   * - ``GMD_SRC_MEAN``
     - ``GMT`` of the last level L
     - 0
   * - ``GMD_SRC_GMP``
     - ``GMP(d)``
     - 1 to 7
   * - ``GMD_SRC_EQC``
     - ``EQC(k)``
     - T0 and T1 of node k
   * - ``GMD_SRC_EQT``
     - ``EQT(k)``
     - 9 to 15
   * - ``GMD_SRC_EQU1``
     - ``EQU1(j)``
     - 1 to 7
   * - ``GMD_SRC_NONE``
     - Every other group, and banks not written
     - none

A context asks in this order: ``DEC_RANK`` once, then ``DEC_ROUND`` for the
round decision of round 1, then ``DEC_ROUND`` alternately for the start
decision and the round decision of every later round. The unit tells the
two kinds of ``DEC_ROUND`` apart by this order. The ``k``, ``pair`` and
``round`` fields of the request are not used.

.. list-table:: Answers
   :header-rows: 1

   * - Decision
     - Waits for
     - Answer
   * - Rank
     - Nothing
     - Payload zero, never a fallback
   * - Start
     - Nothing
     - The active set K in payload bits 7:0
   * - Round
     - The ``EQC`` writes of T0 and T1 and the ``EQT`` write of every node
       in K, and the ``EQU1`` write of every node in K'. In round 1 also the
       rank test, which the unit runs by itself once the G writes of entries
       8 + ((i + 1) mod 8), i = 0 to N - 1, have arrived.
     - ``done``, with ``FLAG_ROUND_CAP`` when the cap ended the job and a
       zero payload, or K in bits 7:0 and the targets in bits 15:8. In
       round 1, ``fallback`` and ``FLAG_RANK_FALLBACK`` with a zero payload
       when B is rank deficient.

The set K has bit k for node k (bit 0 is zero). The target of node k is in
payload bits 9 + 2j to 8 + 2j with j = (k - 1) / 2, encoded as
``GMD_T0`` = 0 (s1), ``GMD_T1`` = 1 (s2) and ``GMD_T4`` = 2 (t0), and is
zero for a node outside K. ``iterations`` holds the rounds counted before
the decision, which is the record's value when ``done`` is set. In round 1
the unit relies on the ``GMP`` writes reaching it no later than the ``EQT``
writes, which the group order guarantees.

The answer leaves four cycles after the request, five cycles after the
last awaited s1, s2 or t0 write was on ``wb_data_i``, or eight cycles after
the last awaited V_k write, whichever is latest (the unit testbench prints
the first two). The unit picks one context a cycle, a due rank test first and
then the lowest-numbered ready context, so an answer leaves one cycle later
for each rank test or lower-numbered context picked before it. The rank test takes 18 cycles from its own pick (two to
read the copies, 15 stages of the recurrence and one to store the outcome)
and runs ahead of every request in the pick. The request of round 1 follows
the last G write by more than two dependent steps (``HLOG``, the mean tree
and ``EQT`` lie between them), so the outcome is always stored before it
arrives, which an assertion checks. m must reach the unit at least three
cycles before the first ``GMP`` write, which the dependency of ``GMW`` on m
guarantees.

The tolerance test converts m and every V_k write like the ``HEXP``
argument, and stores one bit per node. The unit keeps copies of entries 8
to 15, which hold G_0 to G_(N-1) and later t0 of every node, and of s1 and
s2 of every slot. The rank test reads its copy of G_0 to G_(N-1) before
``EQT`` overwrites entries 9 to 15 with t0, which the group order
guarantees by several steps and an assertion checks.

The unit also keeps the biased exponents of the real and the imaginary part
of every superdiagonal element (k, k + 1), 14 bytes for each context. It
takes every value write of these elements, found by bank and, in the wide
layout of orders above 4, by the row pair in the low word bits, so each
copy holds the element's last value. The last write of element (k, k + 1)
comes from the last ``RR2Z`` of right step k, or from ``RC2R(N - 2, N - 1)``,
and left step k + 1 depends on it, so every copy is final once the last G
write has arrived. An assertion checks that no such write arrives between
then and the pick of the test. All copies are arrays of 32 words or less
and are kept in flops through ``um_ram_1r1w``.

EVD decisions
~~~~~~~~~~~~~

``um_evd`` answers the ``DEC_WINDOW`` requests of EVD contexts and ignores
every other request. It has the ports of ``um_gmd``, and its answers go to
their own port of the sequencer. The unit keeps a copy of the
real parts of t_ii and e_k = Re v_(k+1)k of every context, 15 words of 27
bits for each of the 32 contexts (12,960 bits), in flops through
``um_ram_1r1w``. Every value write of an EVD context, load steps included,
is mapped back from its bank and word to the element through the layout
that the start gave the context, and only the real part of the elements of
the copy is kept.

A request is answered once it and the writeback of its marked step have
both arrived, in either order. The seven deflation tests and the signed
comparisons for the Wilkinson side run in parallel over four registered
stages, which hold the exponent difference, the alignment shift, the sum
and the final comparison. The window, the mask and the answer follow in a
fifth stage. The answer leaves eight cycles after the request or nine
cycles after the marked step was on the writeback data bus, whichever is
later, and one cycle later for each lower-numbered context that is ready at
the same time. A start of the context drops a decision that is still inside
the unit.

The unit counts the iterations of each context itself, because the
``round`` field of the request has six bits and the cap can be 64. An
assertion checks that ``round`` equals the low six bits of that count.

Re-read
~~~~~~~

A GMD job that restarts as sorted QRD keeps its context and asks the load
unit for its input again with ``reread``. Jobs that wait for a context
(reading, screened or waiting for their claim) never hold more than 15 of
the 16 staging slots, and a re-read is taken ahead of a new job. A re-read
therefore finds a free slot at once, or waits only until a job that already
has its context has read its last load step. A slot reserved for re-reads
alone would leave 15 slots to new jobs, and ``tests/test_rate`` (``make
test``) then measured 12.9 cycles per 4x4 QRD against the target of 12. Only one re-read
is in flight at a time. The input is screened as for a sorted-QRD job (read
error, then non-finite parts), and ``reread_done`` returns the outcome.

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
     - Staging slot of the re-read, named by the load steps
   * - ``reread_done_scale_o``, ``reread_done_flags_o``
     - Block scale and ``FLAG_ZERO_LINE`` of the new input, zero unless
       ``ST_OK``

The sequencer presents ``reread`` for a context in the re-read phase once
nothing of it is in flight and no pack is under way, round robin, and only
while no other context waits for its ``reread_done``. It names the context,
the job-table entry, the ring and the order, with the input address, format
and block exponent that the context's start record carried. The sequencer
keeps that record for every context, so the top level only wires these
ports.

With ``ST_OK`` the sequencer loads the context again through ``load_req``
with the answered slot, scale and flags, to which it adds
``FLAG_RANK_FALLBACK``, and the slot is freed by the last load step. The
context then runs sorted QRD from ``SEG_MAG`` with an identity map. With
any other status the job ends. The sequencer reports ``fin`` with that status
and releases the context with ``ctx_free``, and the slot is already free.
From ``reread`` until ``reread_done`` the context stays held, so the
sequencer neither frees it nor lets an abort of its ring release it. The
load unit answers ``ST_ABORTED`` when the ring was aborting at the end of the
read. While ``reread_valid_i`` is low the other request ports are ignored,
so a top level without GMD ties it low and the other inputs to zero.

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
       while a staging slot is free and no other re-read is being read,
       and low in reset.
   * - ``reread_done``
     - load unit to sequencer
     - Valid only, once per accepted ``reread``, at least one cycle after
       the last R beat of the re-read.
   * - ``fin``
     - sequencer to job queue
     - With ``ctx_free`` of an aborted context, status ``ST_ABORTED``, or
       of a context whose re-read failed, with the status of
       ``reread_done``.
   * - ``wb_data``
     - context memory to deciding units
     - Cycle c + ``STEP_WB_OFFSET`` of every load and compute step.
   * - ``dec_req``
     - sequencer to deciding units
     - Valid only, in the cycle after the commit of a marked step.
   * - ``dec_rsp``
     - pivot unit to sequencer
     - Valid only. The pivot unit answers three cycles after the marked
       step's writeback.
   * - ``gmd_rsp``
     - ``um_gmd`` to sequencer
     - Valid only, once per ``DEC_RANK`` or ``DEC_ROUND`` request.
   * - ``evd_rsp``
     - ``um_evd`` to sequencer
     - Valid only, once per ``DEC_WINDOW`` request.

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
     - Column step, the position being chosen in ``SEG_DECIDE``, the level
       in ``SEG_MEAN`` or the node in ``SEG_EQUALIZE``
   * - ``row``
     - Row of a C2R, MAG or HLOG loop, or column of an RC2R loop
   * - ``pair``
     - Pair of a tree, counted over all its rounds
   * - ``part``
     - Part of the GMD round plan (below)
   * - ``active``, ``previous``
     - The GMD active sets K and K', bit k for node k
   * - ``target``
     - The target codes of ``um_gmd``, two bits per node slot
   * - ``first``
     - The GMD job is in its first round
   * - ``round``
     - EVD iterations started, modulo 64
   * - ``lo``, ``hi``, ``mask``
     - The EVD window and the deflated elements still to be cleared
   * - ``side``, ``wilkinson``
     - The side of the Wilkinson shift, and whether the job uses it

The column map m (eight 3-bit entries) is kept beside the state and starts
as the identity. The reservation carries it in ``resv.perm`` in the record's
encoding (m[j] in bits 3j + 2 to 3j for j below N, zero above) whenever the
context runs sorted QRD, a GMD fallback included, and ``perm`` is zero
otherwise.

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
ends in a decision segment (``SEG_DECIDE``, ``SEG_RANK``, ``SEG_ROUND`` or
``SEG_START`` or ``SEG_WINDOW``) marks it ``decide``. Only a step before
``SEG_DECIDE`` or ``SEG_WINDOW`` carries the mark on to its write half (see
Decisions).

GMD sequence
~~~~~~~~~~~~

GMD runs the sequence of ``doc/decompositions.rst``. It starts in
``SEG_C2R`` like QRD. After the tree of left step k it runs ``SEG_BIDIAG``
(``RC2R(k, c)`` over the columns k + 1 to N - 1, with column k + 1 last
when their count is odd and at least three) and then ``SEG_RTREE``, the R2Z
tree of ``TREE_TABLE`` over the columns k + 1 to N - 1 with ``RR2Z``
groups, left out when one column is left. After ``C2R(N - 1, N - 1)`` the
generator stops in ``SEG_RANK``, which ``um_gmd`` answers at once.
``SEG_LOG`` then runs ``HLOG(row)`` for every diagonal element and ``SEG_MEAN`` runs
``GMT(k)`` for the levels of the mean tree. ``SEG_EQUALIZE`` then walks the
parts of the round plan. Each part is one group kind over its node set, in
the direction that ``doc/decompositions.rst`` gives:

.. list-table::
   :header-rows: 1

   * - Parts
     - Groups
     - Then
   * - 0 to 7
     - ``GMW``, ``EQA``, ``GMP(1)``, ``EQB``, ``GMP(2)``, ``EQC``,
       ``GMP(4)``, ``EQT``
     - ``SEG_ROUND`` (part 8)
   * - 9 to 14
     - ``EQD``, ``EQE``, ``EQF``, ``EQR``, ``EQL``, ``EQY``
     - ``SEG_START`` (part 15)
   * - 16 to 21
     - ``EQU0``, ``EQA``, ``EQU1``, ``EQB``, ``EQC``, ``EQT``
     - ``SEG_ROUND`` (part 22)

The node groups run over K, ``EQU0`` and ``EQU1`` over K', a ``GMP`` level
only while its distance is below N, and ``EQY`` over the even nodes in the
first round and over K' later, up to node N - 2. A part with an empty set
is skipped, so a pack can go from one part to the next inside a step.

.. list-table:: Answers of ``um_gmd``
   :header-rows: 1

   * - Segment
     - Answer
     - Next
   * - ``SEG_RANK``
     - Payload zero
     - ``SEG_LOG`` with K the odd nodes, K' empty and ``first`` set
   * - ``SEG_ROUND``
     - ``fallback`` (round 1 only)
     - Re-read phase, then sorted QRD from ``SEG_MAG``
   * - ``SEG_ROUND``
     - ``done``
     - Reserve phase, with the answer's flags and ``iterations``
   * - ``SEG_ROUND``
     - K and targets
     - Part 9
   * - ``SEG_START``
     - K
     - K' takes the old K, ``first`` clears, part 16

A GMD job whose screening found a zero line runs as sorted QRD from the
start, with ``FLAG_RANK_FALLBACK`` added to its flags. The job keeps
``MODE_GMD``, so the store unit writes P from the map. The sequencer takes
a ``fallback`` at any decision, but ``um_gmd`` sends one only at the round
decision of round 1.

EVD sequence
~~~~~~~~~~~~

EVD runs the group order of ``doc/decompositions.rst``. The package
``um_seq_evd_pkg`` describes every EVD group lane by lane (``evd_desc``),
and the packer, the issue expansion and the write half take its banks,
operands and destinations from that description. A group carries its
arguments in the fields of ``um_group_t``:

.. list-table::
   :header-rows: 1

   * - Group
     - ``k``
     - ``s``
     - ``t``
   * - ``TC2R(r, k)``, ``CC2R(r, k)``
     - k
     - r
     - r
   * - ``TR2Z(s, t, k)``, ``CR2Z(s, t, k)``
     - k
     - s
     - t
   * - ``MU(h)``, ``WMID(h)``, ``WRAD(h)``
     - h
     - 0
     - 0
   * - ``WPICK(h, u)``
     - h
     - u
     - 0
   * - ``SHIFT(a, b)``, ``UNSHIFT(a, b)``
     - 0
     - a
     - b
   * - ``CHAIN(i)``
     - i
     - 0
     - hi of the window
   * - ``REPLAY(i)``, ``DEFL(k)``
     - i or k
     - 0
     - 0

The vectoring lane of a group is lane 0, and the rotations of its columns or
rows follow in index order, two per element for ``TR2Z`` and ``CR2Z`` with
the real part first. Replayed rotations name their direction entry and need
no lockstep source. Two writes need more than the one cleared element that a
description carries, and a ``COPY`` of two zeros writes the second:
``DEFL(k)`` clears v_(k+1)k and copies zero to v_k(k+1), and the last
``CR2Z`` of a reduction step copies zero to Im v_ss. These two groups
therefore take one value PE more than the group tables of the EVD chapter
show. ``REPLAY(i)`` writes e_i to v_i(i+1) through the second destination
``xs`` of its lower lane.

.. list-table:: Segments of EVD
   :header-rows: 1

   * - Segment
     - Group
     - Next
   * - ``SEG_TRIDIAG``
     - ``TC2R(row, k)``
     - row + 1, then ``SEG_TTREE``, or ``SEG_TCOL`` when step k has one row
   * - ``SEG_TTREE``
     - ``TR2Z`` of the pair, from ``TREE_TABLE`` over rows k + 1 to N - 1
     - pair + 1, then ``SEG_TCOL`` with row = k + 1
   * - ``SEG_TCOL``
     - ``CC2R(row, k)``
     - row + 1, then ``SEG_CTREE``, or ``SEG_WINDOW`` after step N - 2
   * - ``SEG_CTREE``
     - ``CR2Z`` of the pair
     - pair + 1, then ``SEG_TRIDIAG`` with k + 1
   * - ``SEG_WINDOW``
     - none
     - decided by the answer
   * - ``SEG_DEFL``
     - ``DEFL`` of the lowest bit of ``mask``
     - the bit clears, then ``SEG_DONE`` if hi is zero, else ``SEG_MU``
   * - ``SEG_MU``
     - ``MU(hi)``, or ``WMID``, ``WRAD`` and ``WPICK`` by row
     - ``SEG_SHIFT``
   * - ``SEG_SHIFT``, ``SEG_UNSHIFT``
     - ``SHIFT`` or ``UNSHIFT`` of (lo, lo + 3), then of (lo + 4, hi)
     - ``SEG_CHAIN`` with row = lo, or ``SEG_WINDOW``
   * - ``SEG_CHAIN``
     - ``CHAIN(row)``
     - ``CHAIN(lo + 1)`` after ``CHAIN(lo)``, else ``REPLAY(row - 1)``,
       or ``REPLAY(lo)`` when the window is lo and lo + 1 alone
   * - ``SEG_REPLAY``
     - ``REPLAY(row)``
     - ``CHAIN(row + 2)``, ``REPLAY(hi - 1)`` or ``SEG_UNSHIFT``

``SHIFT`` and ``UNSHIFT`` cover a window of at most four diagonal elements
in one group and a longer one, possible only for N from 5 to 8, in two. The
pair counter of the reduction trees runs over ``TREE_TABLE`` of length
N - k - 1 with its offsets added to row k + 1, which gives the parity rule of
the EVD chapter.

An answer of ``um_evd`` (``evd_rsp``) sets ``lo``, ``hi``, ``mask`` and
``side`` from its payload (``evd_gen_answer``). A non-zero hi starts an
iteration and adds one to ``round``, so the request of the next decision
carries the number of iterations run, modulo 64 in its 6-bit field. The
generator goes to ``SEG_DEFL`` when the mask is not empty, else to
``SEG_DONE`` for a zero hi, else to ``SEG_MU``. A ``done`` answer with a
non-empty mask therefore still computes the ``DEFL`` groups, and the step
that holds the last of them is the last step of the job.

Every EVD group reads and writes at most one word of each bank of V, L, the
scalar file and the direction store, for every order in both layouts. The
unit testbench ``dv/unit/um_seq_evd`` checks this lane by lane for every
group of its cases, walks the generator with the model's answers and
compares each group with the model's, and then runs its jobs through the
sequencer, the context memory, ``um_evd`` and both PE arrays. There it
compares every write to V, L and the scalar file with the model in sequence
order, V and L after the reduction and at the store, and every answer of
``um_evd``. The cases (``dv/tests/cases/evd_seq_jobs.hex``, written from the
model by ``dv/unit/um_seq_evd/make_cases.py``) cover every order from 2 to
8 with both shifts, diagonal inputs including diag(-1, -2), the all-zero
matrix, repeated and low-rank spectra, caps of 1 and 2, and the two equal
Toeplitz blocks, which run to the cap of 64 with the Rayleigh shift. The
testbench also runs each order-8 case alone and prints its compute steps
and the time to its first decision. You can answer from the model instead
of ``um_evd`` with ``+model_answers``.

Sequencer testbench
-------------------

The unit testbench (``dv/unit/um_seq``, run by ``make test``) connects the
sequencer, the context memory, the pivot unit, ``um_gmd`` and both PE
arrays, and stands in for the load and store units. It reads its matrices
and the expected R and Q from ``dv/tests/cases/seq_qrd.hex``, the expected
sorted-QRD results of the same matrices from ``dv/tests/cases/seq_sqrd.hex``,
and GMD matrices of orders 2, 4 and 8 with their expected value memory, Q,
P, rounds, flags and permutation from ``dv/tests/cases/seq_gmd.hex``. All
three are written by ``dv/unit/um_seq/make_cases.py`` from the reference
model. For
every issued step it checks that each group is the next one of its
context's sequence, that every operand of the group names the expected
element of its own context (a step that used one bank for two groups would
fail here), that no element or scalar entry is read before cycle
c + ``STEP_DEP_ISSUE`` of the earlier step issued in cycle c that writes it, that
store steps read only landed writes, and that no PE is active outside a
group. The shortest dependent issue it sees must be ``STEP_DEP_ISSUE``. It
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

GMD jobs are checked through their results only, not group by group. The
value memory, Q and P must match the model bit for bit, and the
reservation must carry the model's flags, permutation and rounds. Of the
five matrices of each order, one has a zero row and runs as sorted QRD from
the start, and one has rank N - 1 and restarts as sorted QRD after a
re-read, which the testbench answers with ``ST_OK`` and a new slot 60
cycles after the request. A fallback job is checked group by group as
sorted QRD from its first load, and its P memory is not compared, because
the store unit builds P from the map.

.. list-table::
   :header-rows: 1

   * - Phase
     - Jobs
   * - Mixed orders
     - Six matrices of every order 2 to 8 (Gaussian, a zero row, a zero
       column, all zero), twice, with up to 32 contexts interleaved
   * - Sorted QRD
     - The mixed set as sorted QRD, then sorted and plain QRD alternating
   * - GMD
     - The GMD set twice, the second time shuffled and alternating with
       QRD and sorted QRD
   * - 4x4 batch
     - 256 matrices started as fast as contexts free up, for the rate
   * - Abort
     - The mixed set again, sorted and plain QRD alternating, with the GMD
       set among them, and ring 2 aborting for 600 cycles
   * - Aborts during decisions
     - The mixed set of order 3 and up as sorted QRD and the GMD set, twice,
       with ring 2 aborting for one cycle whenever one of its contexts waits
       for a decision, at most every 150 cycles
   * - Reset
     - The mixed set as QRD, with a reset of five cycles after 300 cycles, a
       start presented during the reset and the whole set run after it
   * - One-cycle reset
     - The same, with a reset of one cycle that starts in the cycle after a
       final compute step is selected, so that the hold and commit stages
       carry a live step into it
   * - Memory paths
     - Directed steps on a second context memory with echo PEs: load, store,
       scalar and direction-store writes and reads, stored replay, P and
       basis-PE results, and reads of V, L, P, scalar and direction words
       from one cycle before to two cycles after a write half, after one
       write and after a second write of the real parts alone
   * - Expansion
     - The groups of one job of every mode and order, taken from the
       generators with made-up decisions and packed by the rules of the
       packer, run through a second ``um_seq_issue`` and ``um_seq_write``.
       Every field of both halves is compared with an expansion that the
       testbench writes lane by lane from the descriptions, and the phase
       fails unless some EVD group replays a stored direction, stores one
       and passes zero directions.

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

The testbench then packs two EVD jobs of every order, one pack at a time,
answering three window decisions with the full window. Because these groups
come from the same package as the packer's, each step is checked only for
its fit: the groups are the next ones of the generator, no bank, element,
scalar entry or direction entry is used twice, the PE bases are the prefix
sums, the touched elements and entries are those of the groups, and the
step stops only at a group that does not fit. The testbench prints how
many steps a direction bank or entry alone stopped. With the EVD sequences
of this release the count is zero.

The fit itself (``fit_groups``) is therefore also checked on 20,000 sets of
four random candidates, against the testbench's own rule: the number of
groups taken, the PE bases and the touched elements and entries. The
candidates are sparse, so that some sets meet only on a direction bank and
some only on a direction entry, and the phase fails unless both kinds of
stop occur. An entry that two candidates share while their banks differ
cannot come from a real group and is made up for this check.
