Formal proofs
=============

Two units have properties that simulation misses most easily: the context
allocator (``um_alloc``), which must never hand out a context ID or a memory
quarter twice, and the job queue (``um_jobq``), which must complete every
consumed descriptor exactly once and in ring order, and must publish a
finished record within a bound. The job queue must also keep every
descriptor request inside a 4 KB page, which the read engine of the load
unit relies on. All of these are checked with SymbiYosys, using
the ``read_slang`` front end built into Yosys, at sizes small enough for the
solver and large enough to keep every part of the logic. The allocator
rules are proved unbounded. The ordering rules of the job queue are proved
unbounded at a reduced size, by an induction that is split into groups of
invariants. The progress bound of the job queue is proved at the same
reduced size, with a bound of its own (see Progress). The rules of the
descriptor requests are proved unbounded at the reduced size and at full
size.

Each property is written twice. The first copy is an immediate assertion
under ```ifdef FORMAL``, the form that the Yosys proof flow accepts. The
second copy is a concurrent SVA assertion under ```ifndef SYNTHESIS``, for
the simulator. ``read_slang`` defines ``SYNTHESIS``, so the proof never sees
the second copy.

Running the proofs
------------------

The tasks are split into two lists. ``make formal`` runs the tasks of
``formal/ci.txt``, and CI runs that target. ``make formal-open`` runs the
open tasks of ``formal/open.txt``, which do not pass yet or take too long
for CI, and CI does not run it. ``make formal-mutants`` runs the job queue
tasks against deliberate test bugs (see Deliberate test bugs). ``make
formal`` and ``make formal-open`` go through ``formal/run.sh``, which runs
as many tasks at once as there are cores (``FORMAL_JOBS`` overrides the
count). It prints a line as each task starts and ends, and fails unless
every task of its list ends with a pass. A failed, undecided (``UNKNOWN``),
timed-out or crashed task, an unreached cover statement or a missing tool is
a failure. Each task has a time limit in its list (25 minutes for a job
queue task, 10 minutes for an allocator task and ``um_seq_reread``, 20
minutes for the two open tasks), and a task that reaches it is stopped
and fails. At its end, ``make formal`` names every open task with its
reason, so no open task is skipped without a word. Work folders and logs go
to ``build/formal/`` and ``build/formal-open/``.

.. list-table::
   :header-rows: 1

   * - Task
     - File and task
     - Unit and size
     - Mode and engine
     - List
   * - ``um_alloc``
     - ``formal/um_alloc.sby``, ``prove``
     - ``um_alloc`` at full size
     - k-induction, depth 6, ``smtbmc bitwuzla``
     - CI
   * - ``um_alloc_cover``
     - ``formal/cover/um_alloc_cover.sby``, ``cover``
     - ``um_alloc`` at full size
     - cover, depth 12, ``smtbmc bitwuzla``
     - CI
   * - ``um_jobq_<group>`` for 21 groups
     - ``formal/um_jobq_order.sby``, one task per invariant group
     - ``um_jobq`` with 4 table entries and bursts of 4 records
     - induction step of one group, depth 1, ``smtbmc yices``
     - CI
   * - ``um_jobq_cover``
     - ``formal/cover/um_jobq_cover.sby``, ``cover``
     - ``um_jobq`` with 4 table entries and bursts of 4 records
     - cover, depth 30, ``smtbmc yices``
     - CI
   * - ``um_jobq_wrap``
     - ``formal/cover/um_jobq_wrap.sby``, ``wrap``
     - ``um_jobq`` with 4 table entries and bursts of 4 records, narrowed
       environment (see What the proofs leave out)
     - cover, depth 44, ``smtbmc yices``
     - CI
   * - ``um_jobq_progress``
     - ``formal/um_jobq_order.sby``, ``progress``
     - ``um_jobq`` with 4 table entries and bursts of 4 records
     - induction step of the ``progress`` group, depth 1, ``smtbmc yices``
     - CI
   * - ``um_jobq_desc``
     - ``formal/um_jobq_desc.sby``, ``prove``
     - ``um_jobq`` with 4 table entries and bursts of 4 records, free
       environment
     - k-induction, depth 1, ``smtbmc yices``
     - CI
   * - ``um_jobq_desc_full``
     - ``formal/um_jobq_desc.sby``, ``full``
     - ``um_jobq`` at full size, free environment
     - k-induction, depth 1, ``smtbmc yices``
     - CI
   * - ``um_jobq_desc_cover``
     - ``formal/um_jobq_desc.sby``, ``cover``
     - ``um_jobq`` with 4 table entries and bursts of 4 records, free
       environment
     - cover, depth 12, ``smtbmc yices``
     - CI
   * - ``um_seq_reread``
     - ``formal/um_seq_reread.sby``, ``prove``
     - ``um_seq`` with 4 contexts, three submodules as black boxes and
       cut points (see Pending re-read)
     - k-induction, depth 2, ``smtbmc bitwuzla``
     - CI
   * - ``um_seq_reread_full``
     - ``formal/um_seq_reread.sby``, ``full``
     - ``um_seq`` at full size, with the same black boxes and cut points
     - k-induction, depth 2, ``smtbmc bitwuzla``
     - open
   * - ``um_seq_reread_cover``
     - ``formal/um_seq_reread.sby``, ``cover``
     - ``um_seq`` with 4 contexts, with the same black boxes and cut points
     - cover, depth 60, ``smtbmc bitwuzla``
     - open

The two open tasks pass, but they are too long for CI. ``um_seq_reread_full``
takes about 4.5 minutes of processor time, so CI runs the same proof at 4
contexts, and ``um_seq_reread_cover`` about 9 minutes. ``make formal`` ends
by naming them with their reasons.
When ``formal/open.txt`` names no task, ``make formal-open`` prints that the
list names no open task and that no proof was run, and exits with status 0
without a pass line. A task list other than ``formal/open.txt`` that names no
task, or a missing list, fails.

A pass of ``make formal`` proves the allocator rules unbounded, proves every
invariant group of the job queue and so its ordering properties unbounded at
the reduced size, and shows that every environment reaches its cover
statements. It also proves ``rec_progress`` with a bound of 36 counted cycles
at the reduced size, the four rules of the descriptor requests
unbounded at the reduced and at the full size, and the pending re-read
rule of the sequencer unbounded at 4 contexts.

Every ``.sby`` file names its sources relative to the top of the repository,
so SymbiYosys is run from there. To run one task by hand:

.. code-block:: sh

   sby -f -d build/formal/um_jobq_window formal/um_jobq_order.sby window
   sby -f -d build/formal/um_jobq_progress formal/um_jobq_order.sby progress

The sources are read with ``--no-implicit-memories``. Without it,
``read_slang`` turns the per-entry arrays of the job table into memories with
one write port per entry, and the job queue proof slows down several times.

Context allocator
-----------------

The allocator is proved at its full size: 32 context IDs and 64 quarters in
16 aligned groups. The environment starts from reset and may present a claim
of either size in any cycle. A claim that is not granted stays presented with
the same size until it is granted, and a release names only an ID that is
held. Reset may be asserted again at any time.

The property module records every grant as the claimant sees it: the held
IDs, and for each quarter of one watched group, whether it is held and by
which ID. The watched group is an arbitrary constant chosen by the solver, so
a proof for it holds for every group. In simulation, one watcher is built for
each of the 16 groups.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``id_once``
     - A granted ID is not held.
   * - ``id_held_match``
     - The allocator's held IDs equal the IDs granted and not released.
   * - ``quarter_once``
     - A grant covers no quarter that is held.
   * - ``quarter_exclusive``
     - Each quarter is covered by at most one held context, and only by the
       ID that was granted it.
   * - ``quarter_held_match``
     - The allocator's quarter map equals the quarters granted and not
       released.
   * - ``large_aligned``, ``large_held_aligned``
     - A large grant starts on a group boundary, so it takes the four quarters
       of one group, and every held large context stays aligned.
   * - ``free_exact``
     - A release frees exactly the quarters of the released grant, so a
       claim is freed once and frees nothing of another claim.
   * - ``grant_progress``
     - A presented claim is granted in cycle t if its space (a free ID and a
       free quarter, or a free ID and an empty group) was free at the start of
       cycle t - 1 and no claim was granted in cycle t - 1.
   * - ``picks_fresh``
     - While the registered picks are valid, they name a free ID, a free
       quarter and an empty group.

All of them are proved unbounded. The progress bound follows from the
registered picks. A release in cycle t updates the occupancy at t + 1, the
picks are registered from it at t + 2, and a waiting claim is granted in
cycle t + 2. After a grant the picks are stale for one cycle, so claims are
granted at most every second cycle. A large claim that waits for an empty
group holds the claim port, so later claims wait behind it and it cannot be
starved by them.

``picks_fresh`` looks inside the allocator. It is the invariant that makes the
proof close by induction. The induction step closes in seconds with
bitwuzla. With yices it had not closed after ten minutes, so the engine is
set in the ``.sby`` file.

Pending re-read
~~~~~~~~~~~~~~~

A GMD job that restarts as sorted QRD keeps its context while its input is
read again, and that context must be neither freed nor claimed until the
re-read is answered. The allocator has no notion of a re-read. The free
requests come from ``um_seq``, whose phase machine frees a context only from
its free phase, so the rule is proved on ``um_seq``, at its ports and on the
signals of its phase machine. The properties are in
``formal/um_seq_reread_props.sv``, which is bound into ``um_seq``, and the
tasks in ``formal/um_seq_reread.sby``.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``reread_not_freed``
     - No ``ctx_free`` names the context from the first cycle of its
       ``reread`` request to the cycle of its ``reread_done``, both included.
   * - ``reread_not_claimed``
     - No ``start`` of the context is accepted in that window.
   * - ``reread_held``
     - While ``reread`` is presented, its context is in the re-read phase
       (``seq_reread_held`` of ``um_seq_release``).
   * - ``reread_answer``
     - The cycle after ``reread_done``, the answered context is in the held
       phase (``seq_reread_answer`` of ``um_seq``).

The allocator claims a context in ``um_ld`` before ``start`` reaches the
sequencer, and it grants only an ID that is not held, which the allocator
proof shows. An ID is released only by ``ctx_free``, so
``reread_not_freed`` also keeps the allocator from claiming the context in
the window. That step is reasoning over the two proofs, and no proof of the
load unit and sequencer together was run.

The elaboration of ``um_seq`` as a whole stops in ``um_seq_write`` with
``unroll limit of 4000 exhausted``, the front end's default. The harness therefore reads
``um_seq_pack``, ``um_seq_issue`` and ``um_seq_write`` as black boxes
(``--blackboxed-module``), and ``cutpoint -blackbox`` turns their outputs
into free inputs. It also cuts the generator state (``gen_q``), the column
maps (``map_q``) and the pending masks of elements, scalars and directions
(``pending_q``, ``spending_q``, ``dpending_q``) of the context table
``um_seq_ctx`` (``u_ctx``), which then take any value
in every cycle, so the sequence generator functions drop out. Every cut only
adds behaviour, so a pass holds for the real ``um_seq``, because the
properties are safety properties. The inputs of ``um_seq`` are free, apart
from these rules:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
     - Checked by
   * - Reset is asserted in the first cycle. It may be asserted again in
       any later cycle.
     - Start from reset.
     - Not applicable
   * - ``reread_done`` comes only for the re-read that the load unit has
       accepted and not answered, and names its context.
     - Interface rule of ``reread_done`` (doc/core.rst, Signals).
     - ``ld_reread_answered`` of ``um_ld`` in simulation, and
       ``seq_reread_answered_only`` of the property file
   * - Every packed step that the packer hands over is a compute step.
     - ``um_seq_pack`` sets the kind of every packed step to
       ``STEP_COMPUTE``. Without it, the free packer output could hand a
       store step to a context that waits for its re-read.
     - ``seq_pack_compute`` of the property file, in simulation

Starts, ring aborts, the pivot, GMD and EVD answers, ``reread_ready``,
``resv_ready`` and the writebacks are free in every cycle, also where the
interface would not allow it. The two simulation rules are written as
``assume property``, which the simulator checks, and the property file also
checks ``reread_not_freed`` and ``reread_not_claimed`` in simulation. A
testbench runs them once its file list compiles the property file after
``rtl/um_seq.sv``. ``dv/unit/um_seq/tb.f`` does not do that yet. With the
file added to a copy of that list, ``unit/um_seq`` passed with seed 1,
including its 13 re-reads, and a copy of the property file in which the
window check fails whenever a re-read is held made the same run fail, so
the bound checks do run there. In that bench the re-read answers come from
the testbench, not from ``um_ld``.

The properties are proved by induction of depth 2 with the invariants of
the property module (the ``reread_inv_`` assertions). They state that a
held context is the one whose re-read the load unit holds, or the one just
answered, that at most one re-read is presented or held, and that the
reservation and release stages name a context in the phase they expect.
They also state that a context is ready, in the hold or commit stage, or
holds a load or store step only in a phase that allows it, that the hold and
commit stages never name the same context and agree with the head of the
flight line, and that the in-flight count of each context equals its steps
in the flight line up to its retire tap.

The ``prove`` task runs at a reduced size of 4 contexts (``NUM_CTX`` = 4,
``CTX_W`` = 2, in a copy of ``um_pkg`` that the script of the ``.sby`` file
writes and checks). The ``full`` task runs at the full 32 contexts. Nothing
else changes. The contexts meet only in the shared stages (select, hold,
commit, reservation, release and the one re-read request), each of which
holds one context, so 4 contexts allow a held context, a context in the hold
or commit stage, one in the release stages and one waiting for its
reservation at once. The ``full`` task passes too, so the reduced size
only keeps the CI task short. The ``full`` task takes about 4.5 minutes of
processor time, so it is an open task. The ``cover`` task, at 4 contexts,
shows that the window is reached. In cycle 45 it reached ``cover_answer``,
an answered re-read, and ``cover_other_free`` and ``cover_other_start``,
another context freed or started while a re-read is held. It takes about
9 minutes of processor time, so it is an open task too. It writes no VCD
(``vcd off``), because writing the VCD of the first trace of this model
alone took more than 35 minutes. The traces are written as Yosys witness
files (``.yw``).

What this proof leaves out:

- Whether ``um_ld`` keeps the assumption on ``reread_done`` is checked in
  simulation only.
- The black-boxed submodules and the cut generator state are not checked
  here. The proof says nothing of which steps issue, only of when a context
  changes phase.

The rule is also checked in simulation, by ``ld_reread_not_freed`` and
``ld_reread_not_claimed`` of ``um_ld`` in ``unit/um_ld``, by
``seq_reread_held`` and ``seq_reread_answer`` of ``um_seq_release`` in
``unit/um_seq``, and by all four in every top-level test.

Job queue
---------

``um_jobq`` takes its table size and job ID width from ``um_pkg``, and its
dispatch depth from a parameter. The job queue tasks read a copy of
``um_pkg`` that the script in the ``.sby`` file writes into the work folder
and checks, and set the dispatch depth through the parameter
``DISPATCH_DEPTH`` (``JOBQ_DISPATCH_DEPTH=4`` in the ``.sby`` file). The
table size parameter ``TABLE_ENTRIES`` of ``um_jobq`` follows ``JOB_ENTRIES``,
and the search group of ``um_jobq_table`` follows the table size.

.. list-table::
   :header-rows: 1

   * - Constant
     - As built
     - In the proof
     - Set by
   * - ``JOB_ENTRIES`` (``um_pkg``), so also ``TABLE_ENTRIES``
     - 128
     - 4
     - copy of ``um_pkg``
   * - ``JOB_ID_W`` (``um_pkg``)
     - 7
     - 2
     - copy of ``um_pkg``
   * - ``REC_BURST_MAX`` (``um_pkg``), the records of one record burst
     - 8
     - 4
     - copy of ``um_pkg``
   * - ``GROUP`` (``um_jobq_table``), the width of the entry search groups
     - 8
     - 4
     - derived, the smaller of 8 and the table size
   * - ``DISPATCH_DEPTH`` (``um_jobq``)
     - 32
     - 4
     - parameter

Nothing else changes: four rings, 16-bit ring indices, descriptor bursts of
up to eight, two descriptor bursts and four record bursts in flight, all as
built. The record burst of 4 removes no behaviour of this environment,
because a record burst stops at the end of the completion ring and the
largest completion ring here has 4 slots. It removes the record slots 4 to
7, which no burst can fill at this size. The table of 4 entries is shared by two rings, fills
up, and is searched and retired by the same logic as the full table, and a
dispatch queue of 4 can hold every entry of the table, so its room check can
bind. The environment keeps the state space small in other ways:

- Rings 0 and 1 are used. Rings 2 and 3 are never enabled, but their logic is
  present.
- Ring 0 has two submission and two completion slots and a quota of 2. Ring 1
  has four of each, weight 2, and bases two slots below a 4 KB boundary, so
  that both the ring wrap and the 4 KB split of bursts occur.
- The ring enable, disable and abort writes, the doorbell and the completion
  consumer index are free. They follow the register rules: an enable is
  accepted only while the ring is not busy, not aborting and not failing a
  record burst, the doorbell never makes ``SQ_PROD - SQ_CONS`` exceed the
  ring size, and software never consumes records that are not published. Two
  control writes of one ring are at least two cycles apart, and no doorbell
  or ``CQ_CONS`` write falls in the cycle of an accepted enable or the cycle
  after it, because the register port answers each write before it takes
  the next one. No rule limits the index values, so the indices wrap at
  2\ :sup:`16` as the interface defines.
- Descriptor beats return in order within a ring and interleave freely
  between rings. Any beat may carry a read error. A descriptor is a valid
  QRD job, a QRD job of order 1 (``ST_BAD_ORDER``) or a reserved mode
  (``ST_BAD_MODE``). Its addresses are zero, and its tag is a free 2-bit
  value, so that a record that carries another descriptor's tag is caught.
- The job handshake and the record request handshake are free. Record
  responses arrive in the order in which the bursts were accepted, over all
  rings, with up to four bursts in flight, as the store unit guarantees. A
  response may report an error, which puts the ring in its error state.
- Fins arrive on the load-unit, sequencer and store-unit ports, each for a
  job that was handed out and has not finished, with a status that the
  sending unit can produce, and never two for one job in a cycle.
- Reset is applied in the first cycle only.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``rec_order``
     - Every record burst carries 1 to 8 records whose indices continue the
       ring's last issued index without a gap.
   * - ``rec_of_consumed``
     - A burst never carries a record past the last consumed descriptor.
   * - ``rec_tag_match``
     - Every record carries the tag of the descriptor at its index, or zero
       for ``ST_DESC_ERROR``.
   * - ``rec_flight_bound``
     - No record burst is issued while four are in flight.
   * - ``index_match``
     - ``SQ_CONS`` equals the descriptors consumed, and ``CQ_PROD`` equals
       the records acknowledged without error.
   * - ``idle_nothing_lost``
     - A ring that is not busy and not in its error state has no descriptor
       or job outstanding and has published a record for every consumed
       descriptor.
   * - ``abort_done_empty``
     - When ``ring_aborting`` falls, the ring has no descriptor beat, job or
       record burst outstanding, and outside the error state every consumed
       descriptor has an acknowledged record.
   * - ``fin_of_live_entry``
     - A fin names a job-table entry that is in use, not yet finished and not
       in an open descriptor burst.
   * - ``dispatch_fresh``
     - A job is never handed out while the same entry is still out.
   * - ``record_after_fin``
     - A job that was handed out is taken into a record only after its fin.
   * - ``record_keeps_fin``
     - The record of a job that was handed out carries the status of its fin.
   * - ``record_has_source``
     - A record with a status that only the load, sequencer or store unit
       gives (``ST_OK``, ``ST_NONFINITE``, ``ST_NOT_HERMITIAN``,
       ``ST_READ_ERROR``, ``ST_WRITE_ERROR``) belongs to a job that received
       that fin.
   * - ``rec_progress``
     - The oldest unpublished descriptor of a ring, once its job has
       finished, is issued in a record burst within ``PROGRESS_BOUND``
       counted cycles (see below).

Together, ``rec_order``, ``rec_of_consumed``, ``rec_tag_match`` and
``idle_nothing_lost`` state that each consumed descriptor completes exactly
once and in ring order: at most once and in order because indices never
repeat or skip, with the record of the right descriptor because the tags
match, and at least once because a ring cannot become idle with a descriptor
unpublished. Aborts, the ring error state and re-enables are part of the
environment, so the properties hold across them.

The immediate assertions that ``um_jobq`` and its submodules carry under
```ifndef SYNTHESIS`` (the quota check among them) are not seen by the
proof. They run in simulation only.

Invariants and the split induction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``um_jobq_formal`` holds about 90 invariant assertions, most of them in loops
over rings, entries and slots. With them, every property and every invariant
is proved by induction of depth 1: if all of them hold in one cycle, they
hold in the next. It records, for each table entry, the ring index of its
descriptor, its dispatch queue slot, whether it has been taken into the
burst being assembled and at which place, and whether it has been sent in a
record burst and in which FIFO slot and place. It also records the entry
freed in the last cycle. The invariants fall into these groups:

.. list-table::
   :header-rows: 1

   * - Group
     - Invariants
   * - ``fetch``
     - The harness's descriptor bursts, the beats due, the fetch unit's
       reservations, outstanding bursts and fetch pointer agree, the fetch
       pointer never passes ``SQ_PROD``, the four burst sizing stages are
       current once the quiet count has fallen past them, the registered
       configuration matches the registers, and the control write rules hold.
   * - ``check``
     - The descriptor in the check stage and every entry of an open burst
       belong to the burst being read, with its parity.
   * - ``table``
     - The states of a table entry exclude each other, the held count of
       each ring equals its entries in use, the free pick is the lowest entry
       that is unused and was not freed in the last cycle, and entries in use,
       reserved and just freed never exceed the table.
   * - ``queue0``, ``queue1``, ``handout``
     - Every slot of a dispatch queue, its head register and the dispatch
       register name a distinct entry of that ring in the right state, and
       rings 2 and 3 stay empty.
   * - ``window``, ``count``, ``hint``
     - Between ``CQ_PROD`` and ``SQ_CONS`` of a ring outside its error state,
       the window stays within the table, the records in flight and the
       acknowledged records match the pointers, the held count equals the
       window plus the records in flight plus the entries retiring, and a
       remembered unfinished head is the entry at the issue pointer.
   * - ``order0``, ``order1``, ``tag0``, ``tag1``
     - Each position in the window of ring 0 or 1 names a distinct entry of
       that ring through the order queue, and the tag store holds the
       descriptor's tag for it.
   * - ``fifo``
     - The record FIFO's pointers and count, the property module's copy of
       the bursts in flight and the pending report agree, and every burst in
       the FIFO carries 1 to 4 records of ring 0 or 1.
   * - ``sums``
     - The records in flight of each ring equal the records of its bursts in
       the FIFO, and the property module's burst count equals its bursts not
       yet reported.
   * - ``burst``
     - Every record of a burst in the FIFO names an entry that is recorded as
       sent at that FIFO slot and place, and every entry recorded as sent
       sits there, is in use, finished and in a record, of the burst's ring,
       and is neither retiring nor in the burst being assembled.
   * - ``assembly``
     - The burst being assembled has room in the FIFO and takes at most its
       limit. Every entry taken into it is recorded at its place, and every
       entry recorded as taken sits at that place of the list, is in use,
       finished and in a record, is not sent, and is the job and carries the
       tag of the descriptor at its ring index, also in the error state.
   * - ``records``
     - Each record assembled so far carries the index, status and tag of the
       descriptor at its place.
   * - ``collect``
     - The read pointer, the reads issued and the two pipeline stages of the
       collect state agree, and the order queue read in flight names the
       entry at the last ring index read.
   * - ``room``
     - A ring outside its error state never holds more descriptors, consumed
       or reserved, than its completion ring has slots: ``SQ_CONS`` plus the
       reserved entries minus ``CQ_CONS`` is at most the completion ring
       size, and so are the published records that software has not read.
       The fetch unit's sizing stages, which read a copy of ``CQ_CONS`` one
       cycle old, never promise more completion slots than are free once the
       quiet count has fallen past them, and its registers keep their reset
       values until the configuration is registered.
   * - ``props``
     - The properties above, except ``rec_progress``.
   * - ``progress``
     - ``rec_progress`` and the invariants of its proof (see Progress). This
       group is proved only by the ``progress`` task, and no other task
       assumes it.

One induction over all of them at once did not finish in 15 minutes, and
some single groups took more than 10 minutes until they were split further.
The proof is therefore split. Under ```ifdef JOBQ_SPLIT`` the harness
registers each group and assumes it, so it assumes that every invariant held
in the previous cycle. Each task keeps the assertion of one group and removes
the rest, and its induction step shows that group one cycle on. Because
every group holds in the cycle after reset and every task passes, all
invariants hold in every reachable cycle. The assumption is on the previous
cycle only, so no task assumes what it proves. Each group has an assumption
of its own (``was_<group>``), so that a task can drop groups it does not
need. The tasks of ``formal/um_jobq_order.sby`` drop none.

The former ``flight``, ``burst`` and ``assembly`` tasks stated the entries
of a record burst and of the burst being assembled per FIFO slot and list
place, each naming its entry through the FIFO or list contents, and had not
finished in 30 minutes. Their invariants are now split into six groups and
stated per table entry, through the sent and taken records of the harness,
and each of these tasks passes in under two minutes of processor time. The ring
indices of records in flight are no longer stated, because no other
invariant and no property needs them.

The collect invariant of the former ``assembly`` group was false on the
current RTL. The assembler issues an order queue read in the cycle in which
it finds an unfinished entry, and drops that read a cycle later, so after a
miss the reads issued can exceed the entries taken by two, and the read in
flight is the one after the entry that missed. The former invariant allowed
one, and its induction step fails in seconds on the state it excludes. A
cover run from reset on a copy of the harness, with a cover statement on a
stopped collect state with a read in flight, reached that state in cycle 15.
The groups that passed before were therefore proved under an assumption that
does not hold in every reachable state. The ``collect`` group states the two cases, and every group has
been proved again under it (see Results).

Progress
~~~~~~~~

``rec_progress`` is a liveness property turned into a safety property. For
each ring, a counter runs while the ring's oldest unpublished descriptor has
a finished job and the ring is not in its error state. It is cleared when a
burst of the ring is issued, and the assertion fails when it reaches
``PROGRESS_BOUND``. A cycle counts only if the record path is not stalled:
the completion ring has a free slot, fewer than four record bursts are in
flight, and no burst waits for the store unit. Cycles in which memory or
software hold the job queue back are therefore not counted, so in
simulation the check does not depend on their latency.

In simulation, ``PROGRESS_BOUND`` is ``NUM_RINGS * (REC_BURST_MAX + 8)``,
64 counted cycles, which allows one burst of every other ring ahead of the
waiting ring. That figure is not proved (see below). The ``progress`` task
proves the property at the reduced size with ``PROGRESS_BOUND`` = 36
counted cycles (set by ``JOBQ_PROGRESS_BOUND``).

The task is one more step of the split induction. Like the other tasks, it
assumes that every group held in the previous cycle, and it proves the
``progress`` group one cycle on, by induction of depth 1. The group holds
``rec_progress`` and the invariants below. Because an uncounted cycle leaves
the counter alone, the proof needs no fairness from the environment: the
store unit may hold a burst or its answer, and software may leave records
unread, for any number of cycles.

The central invariant gives each waiting ring a rank, an upper bound on the
counted cycles that the record assembler may still spend before it issues
the ring's head, and states that the counter plus the rank is at most 35.
The rank is built from these figures:

- A burst whose limit is L collects for at most 3L + 1 cycles, 13 for the
  bursts of 4 in the proof. After each order queue read the assembler can
  wait two cycles for the next descriptor to arrive before it closes the
  burst, so a burst whose descriptors arrive one by one collects for about
  three cycles per record.
- The waiting ring's own turn costs the pick and its collect cycles, 14.
- A burst of the other ring ahead of it costs the pick, 13 collect
  cycles, the request, the settle cycle and one idle cycle in which the
  record FIFO is full and answers a burst, 17 in all.
- The burst limit of a ring reads a registered copy of ``CQ_CONS``, so it
  sees freed room up to two cycles late. In those cycles the other ring can
  be picked again.

The largest rank is 34. The counter plus the rank is largest, 35, in the
settle cycle after the waiting ring's own burst or after a read of its head
that found the job unfinished, where the round robin favours the other ring
and the counter is at most 1. The bound is therefore 36. It is the bound the
proof reaches, not a tight one. The former figure of 24 counted cycles
assumed that a burst of n records holds the assembler for at most n + 6
cycles, which the one-by-one arrival above breaks. Whether a ring can wait more than 24 counted cycles at this size
was not checked, and neither was the full-size bound of 64.

The other invariants of the group support the rank:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - ``rec_progress_room``
     - A ring whose head is finished has a zero counter while its completion
       ring has no free slot. The room only grows until the head is issued.
   * - read miss
     - A ring's counter is zero while its burst ends after a read of its
       head that found the job unfinished, and at most 1 in the settle
       cycle after its own burst.
   * - space
     - The registered burst space of a ring is at most the space computed
       from the registered ``CQ_CONS``, except in the cycle after a burst of
       the ring moved its issue pointer.
   * - index order
     - On a ring outside its error state, the distances from the issue
       pointer to ``CQ_PROD``, from ``CQ_PROD`` to ``CQ_CONS`` and from
       ``CQ_CONS`` to its registered copy, each taken modulo 2\ :sup:`16`,
       add up to at most the completion ring size.
   * - round robin
     - The assembler's ring and round-robin pointer name active rings, the
       pointer is one past the ring of a burst that ended without error,
       and a burst starts only with a nonzero limit.

``rec_progress`` and ``rec_progress_room`` are in the property module, as an
immediate assertion for the proof and a concurrent one for simulation, so
``unit/um_jobq`` checks them against the full-size bound. The simulation
copy of ``rec_progress_room`` is checked only while ``CQ_CONS`` lies within
the published records, because the testbench writes a stale ``CQ_CONS`` on
purpose. The rank and the other invariants of the table are in the harness
(```ifdef JOBQ_PROGRESS``) and are checked by the proof only, because the
rank is written for the two active rings of the proof environment and the
other invariants name registers of ``um_jobq_rec`` and of the harness's
register model.

The proof found a real fault in ``um_jobq_rec``. The first version of the
proof kept ``SQ_PROD`` below the 16-bit index wrap by an assumption, because
without it the induction step failed. The used count of the completion ring, from which
the burst limit is taken, was formed at 17 bits, so the difference of the
issue pointer and ``CQ_CONS`` was not taken modulo 2\ :sup:`16` as the
interface defines the indices. Once the issue pointer had wrapped past zero
and ``CQ_CONS`` had not, the used count came out near 2\ :sup:`17`, the
burst limit was zero, and the ring published no record, although its
completion ring had room, until software had read every record before the
wrap. The counterexample had an issue pointer of 0x0000 and ``CQ_CONS`` of
0xFFFD on a ring of 4 slots. The job queue did not hang, but the wait was
counted and had no bound. The RTL now truncates the difference to 16 bits
before it widens it, and ``unit/um_jobq`` drives a ring past the wrap.

The proof now holds for every index value. The task has no assumption of its
own: it uses the environment rules above and the invariant groups of the
previous cycle, like every other task. The index order invariant bounds
distances taken modulo 2\ :sup:`16` and not the indices themselves, and
the rank takes its used count at 16 bits, as the RTL does. On a copy of the
RTL from before the fix, the induction step of the same task fails.

Descriptor requests
~~~~~~~~~~~~~~~~~~~

The read engine of ``um_ld`` issues each descriptor request as one AXI burst,
and it relies on the job queue to end every request at a 4 KB boundary. It
checks the request rules in simulation with ``rd_desc_req_beats``,
``rd_desc_req_aligned``, ``rd_desc_req_page`` and ``rd_desc_req_stable`` of
``um_ld_rd``. The tasks of ``formal/um_jobq_desc.sby`` prove the same rules on
the request output of ``um_jobq``:

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``desc_beats``
     - A request asks for 1 to 8 descriptors (``DESC_BURST_MAX``).
   * - ``desc_aligned``
     - The request address is a multiple of 32 bytes.
   * - ``desc_page``
     - The last descriptor of a request ends at or before the next 4 KB
       boundary, so address bits 11:5 plus the descriptor count are at most
       128.
   * - ``desc_stable``
     - A request that is not accepted is presented again, unchanged, in the
       next cycle, unless reset is asserted in either cycle.

The harness (``formal/um_jobq_desc_formal.sv``) drives every input of
``um_jobq`` freely in every cycle. It assumes only that reset is asserted in
the first cycle and that bits 4:0 of every submission ring base are zero,
because the register file stores ``SQ_BASE_LO`` from bit 5 up and returns
bits 4:0 as 0. Reset may be asserted again in any cycle. Ring bases, sizes,
indices, weights, quotas, enables and aborts may change in any cycle,
including the changes that the register file refuses while a ring is
enabled or busy, and beats, fins and record answers need not answer
anything. The rules therefore hold for every register value and for every
behaviour of the other units.

The request is loaded from the fourth of the sizing stages of
``um_jobq_fetch``, and each stage carries the address and the burst length
that were sized from the same fetch pointer. The invariant ``desc_stages``
states that the registered ring bases and the address of every stage are
aligned, that the 4 KB offset kept by stage 1 equals bits 11:5 of its
address, and that the lengths of stages 1 to 4 are at most 8 and, from stage
2 on, fit in the page of their address. With it the induction closes at
depth 1.

The ``prove`` task runs at the reduced size of the other job queue tasks
(the same copy of ``um_pkg`` and a dispatch depth of 4). The ``full`` task
reads ``um_pkg`` as built, with 128 table entries, a dispatch depth of 32 and
record bursts of 8. The ``cover`` task reaches a request of more than one
descriptor that ends exactly at a 4 KB boundary in cycle 7, and a request
that the load unit holds for a cycle in cycle 8.

Results
-------

You get the results below from ``nice -n 10 make formal FORMAL_JOBS=3`` on
the 8-core build machine, run once from start to end on commit 9aca839 of
the harness and RTL, while other jobs kept the load average between about
17 and 32. All 29 tasks passed, every cover statement was reached, and the
target took 20 min 18 s of wall time. ``make formal FORMAL_JOBS=3`` on commit ``95f12c4``
passed all 30 tasks of ``formal/ci.txt`` in 494 s of wall time (18 min 48 s of user
time), at a load average of 5 to 23. Its task times are not
given in the table below.

The wall times below stretch with the load, so the processor time, which
``sby`` reports for each task and its solver, is the better guide to another
machine. The processor times of the 29 tasks add up to 19 min 3 s, of which
the three descriptor request tasks take 1 min 10 s. On an idle 8-core
machine, ``make formal`` needs at least the longest task, ``um_jobq_wrap``
with 2 min 43 s, and about an eighth of the sum, so it should stay under about
10 minutes. On 2 cores, it needs at least half of the sum, about 10
minutes. These estimates come from the processor times and were not
measured. The time limits in ``formal/ci.txt`` are 25 minutes for a job
queue task, to stop a task that hangs on a loaded machine, and 10 minutes
for an allocator task.

.. list-table::
   :header-rows: 1

   * - Task
     - Wall time
     - Processor time
     - Result
   * - ``um_alloc``
     - 59 s
     - 17 s
     - pass
   * - ``um_alloc_cover``
     - 6 s
     - 3 s
     - both statements reached
   * - ``um_jobq_fetch``
     - 1 min 53 s
     - 37 s
     - pass
   * - ``um_jobq_check``
     - 1 min 11 s
     - 19 s
     - pass
   * - ``um_jobq_table``
     - 1 min 32 s
     - 23 s
     - pass
   * - ``um_jobq_queue0``
     - 1 min 13 s
     - 26 s
     - pass
   * - ``um_jobq_queue1``
     - 1 min 15 s
     - 22 s
     - pass
   * - ``um_jobq_handout``
     - 1 min 25 s
     - 20 s
     - pass
   * - ``um_jobq_window``
     - 1 min 36 s
     - 23 s
     - pass
   * - ``um_jobq_count``
     - 1 min 57 s
     - 32 s
     - pass
   * - ``um_jobq_hint``
     - 44 s
     - 15 s
     - pass
   * - ``um_jobq_order0``
     - 1 min 16 s
     - 24 s
     - pass
   * - ``um_jobq_order1``
     - 1 min 49 s
     - 39 s
     - pass
   * - ``um_jobq_tag0``
     - 1 min 51 s
     - 28 s
     - pass
   * - ``um_jobq_tag1``
     - 6 min 32 s
     - 2 min 3 s
     - pass
   * - ``um_jobq_fifo``
     - 1 min 0 s
     - 21 s
     - pass
   * - ``um_jobq_sums``
     - 1 min 24 s
     - 27 s
     - pass
   * - ``um_jobq_burst``
     - 1 min 26 s
     - 29 s
     - pass
   * - ``um_jobq_assembly``
     - 7 min 31 s
     - 2 min 20 s
     - pass
   * - ``um_jobq_records``
     - 2 min 1 s
     - 37 s
     - pass
   * - ``um_jobq_collect``
     - 1 min 23 s
     - 26 s
     - pass
   * - ``um_jobq_props``
     - 1 min 27 s
     - 32 s
     - pass
   * - ``um_jobq_room``
     - 1 min 23 s
     - 29 s
     - pass
   * - ``um_jobq_progress``
     - 1 min 15 s
     - 23 s
     - pass
   * - ``um_jobq_cover``
     - 3 min 53 s
     - 1 min 35 s
     - all 12 statements reached
   * - ``um_jobq_wrap``
     - 8 min 17 s
     - 2 min 43 s
     - statement reached
   * - ``um_jobq_desc``
     - 21 s
     - 6 s
     - pass
   * - ``um_jobq_desc_full``
     - 2 min 37 s
     - 53 s
     - pass
   * - ``um_jobq_desc_cover``
     - 35 s
     - 11 s
     - both statements reached
   * - ``um_seq_reread``
     - 43 s
     - 21 s
     - pass
   * - ``um_seq_reread_full`` (open)
     - 4 min 58 s
     - 4 min 26 s
     - pass
   * - ``um_seq_reread_cover`` (open)
     - 9 min 0 s
     - 9 min 7 s
     - all 3 statements reached, in cycle 45

The three ``um_seq_reread`` rows do not come from that run. Each task was run
once by hand with ``sby``, as shown above, on the sources of this commit,
while other jobs shared the machine.

The job queue cover task reached every one of its 12 cover statements, and
the wrap task its one, each counted in cycles from reset (cycle 0 is the
reset cycle):

.. list-table::
   :header-rows: 1

   * - Cover statement
     - Case
     - Cycle
   * - ``cover_fetch``
     - A descriptor burst is requested
     - 10
   * - ``cover_assemble``
     - A finished job is taken into a record
     - 14
   * - ``cover_dispatch``
     - A job is handed to the load unit
     - 15
   * - ``cover_record``
     - A record burst is issued
     - 17
   * - ``cover_table_full``
     - All four table entries are in use
     - 18
   * - ``cover_multi_record``
     - A record burst carries at least two records
     - 18
   * - ``cover_abort_held``
     - Ring 0 aborts while it holds entries, after a published record
     - 20
   * - ``cover_error_idle``
     - Ring 0 is idle in its error state after consuming descriptors
     - 22
   * - ``cover_abort_done``
     - An abort of ring 0 ends after a record burst of the ring
     - 23
   * - ``cover_bursts_in_flight``
     - A record burst is issued while another is in flight
     - 24
   * - ``cover_second_ring``
     - Ring 1 issues a burst after ring 0 has issued one
     - 24
   * - ``cover_idle_after_fin``
     - Ring 0 is idle after two acknowledged records
     - 24
   * - ``cover_cq_wrap`` (``um_jobq_wrap``)
     - Ring 0 writes record 2 into completion slot 0 again, after
       ``CQ_PROD`` has passed the ring size of 2, so that index bit 1 has
       toggled
     - 34

Deliberate test bugs
--------------------

Every invariant group of the split proof and the descriptor request proof
were run against deliberate test bugs. Each bug is a one-line edit of a
copy of the RTL, listed with its file, line and text in
``formal/mutants/mutants.tsv``. The design never contains them. ``make
formal-mutants``, which CI does not run, copies ``rtl/`` and ``formal/``
into ``build/formal-mut/<id>/``, applies one edit and runs on the copy the
task of the named group (``prove`` of ``formal/um_jobq_desc.sby`` for the
descriptor request bugs). It prints each result as it comes, writes them to
``build/formal-mut/results.tsv`` and fails unless every bug is killed.

A bug is killed when its task fails with a counterexample and the failed
assertion is the group's own. An edit that no longer matches its line, a
build error, a crash or a time-out is no kill. The tasks prove with depth 1,
so their base case covers only the reset cycle, and a kill is then a
counterexample to the induction step: a state in which every group held,
followed by one in which the named group does not. It shows that the proof
fails on the faulty copy, but not that the fault can be reached from reset.
For that, ``formal/mutants/run.py`` takes ``--bounded N``, which turns each
task into a bounded check of N cycles from reset, with every group assumed
in the cycle before as in the proof. A bounded check that passes shows only
that the fault does not break the group within N cycles.

The proof results below come from ``python3 formal/mutants/run.py
formal/mutants/mutants.tsv build/formal-mut --jobs 2``, the command of
``make formal-mutants FORMAL_JOBS=2``, run for F01 to F22 and then with
``--only`` for F23 and F24 and for F25. All 25 bugs were killed in the induction step,
each task taking between 5 and 34 s of processor time. The bounded checks
from reset were run with ``--bounded 20 --limit 1200`` for every bug, and
with ``--bounded 30 --limit 1500`` for the bugs not reached in 20 cycles,
except F24. The
column gives the cycle of the first failure, counted from the reset cycle
(cycle 0), and the bound of the run where it is not 20.

.. list-table::
   :header-rows: 1

   * - Bug
     - Group
     - Edit
     - Proof
     - Bounded check from reset
   * - F01
     - ``fetch``
     - ``um_jobq_fetch``: a grant moves the fetch pointer one descriptor past the burst.
     - killed in the induction step
     - cycle 10
   * - F02
     - ``check``
     - ``um_jobq_check``: the check stage registers the inverse of the burst parity.
     - killed in the induction step
     - cycle 12
   * - F03
     - ``table``
     - ``um_jobq_table``: a freed entry is taken off the held count of every ring except its own.
     - killed in the induction step
     - cycle 22 (30 cycles)
   * - F04
     - ``queue0``
     - ``um_jobq_dispq``: the head is read up to the write pointer instead of the commit pointer, so a job of an open burst can be dispatched.
     - killed in the induction step
     - cycle 14
   * - F05
     - ``queue1``
     - ``um_jobq_dispq``: a rollback keeps the write pointer, so the jobs of a failed burst stay queued.
     - killed in the induction step
     - cycle 14
   * - F06
     - ``handout``
     - ``um_jobq``: the dispatch register names the ring after the picked one.
     - killed in the induction step
     - cycle 15
   * - F07
     - ``window``
     - ``um_jobq_rec``: an acknowledged burst moves ``CQ_PROD`` one record too far.
     - killed in the induction step
     - cycle 20 (30 cycles)
   * - F08
     - ``count``
     - ``um_jobq_table``: the entries of an acknowledged burst are not marked for retirement.
     - killed in the induction step
     - cycle 20 (30 cycles)
   * - F09
     - ``hint``
     - ``um_jobq_rec``: a ring keeps its unfinished-head hint when it is picked.
     - killed in the induction step
     - cycle 17
   * - F10
     - ``order0``
     - ``um_jobq_rec``: the order queue is written at the ``SQ_CONS`` of ring 1 for every ring.
     - killed in the induction step
     - cycle 13
   * - F11
     - ``order1``
     - ``um_jobq_rec``: the order queue is written at the ``SQ_CONS`` of ring 0 for every ring.
     - killed in the induction step
     - cycle 13
   * - F12
     - ``tag0``
     - ``um_jobq``: the tags of ring 0 are stored as zero.
     - killed in the induction step
     - cycle 12
   * - F13
     - ``tag1``
     - ``um_jobq``: the tags of ring 1 are stored as zero.
     - killed in the induction step
     - cycle 12
   * - F14
     - ``fifo``
     - ``um_jobq_rec``: a burst enters the record FIFO with one record more than it carries.
     - killed in the induction step
     - cycle 18
   * - F15
     - ``sums``
     - ``um_jobq_rec``: an issued burst adds one record less to the records in flight, unless a burst of the ring returns in the same cycle.
     - killed in the induction step
     - cycle 18
   * - F16
     - ``burst``
     - ``um_jobq_rec``: an acknowledged burst also marks the entry named after its last record for retirement.
     - killed in the induction step
     - cycle 25 (30 cycles)
   * - F17
     - ``assembly``
     - ``um_jobq_rec``: the burst limit is taken one record too large.
     - killed in the induction step
     - not reached in 20 cycles, and the 30-cycle run was stopped at its 25-minute limit in cycle 26
   * - F18
     - ``records``
     - ``um_jobq_rec``: a record takes the ring index one place past its own.
     - killed in the induction step
     - cycle 16
   * - F19
     - ``collect``
     - ``um_jobq_rec``: the assembler issues one order queue read more than its limit.
     - killed in the induction step
     - not reached in 30 cycles
   * - F20
     - ``props``
     - ``um_jobq``: an abort ends once the record path is idle, while jobs may still be held.
     - killed in the induction step
     - cycle 11
   * - F21
     - ``room``
     - ``um_jobq_fetch``: the completion room of the fetch counts one slot more than is free.
     - killed in the induction step
     - cycle 5
   * - F22
     - ``progress``
     - ``um_jobq_rec``: the round robin of the record assembler stays on the ring it has just served.
     - killed in the induction step
     - cycle 15
   * - F23
     - ``um_jobq_desc``
     - ``um_jobq_fetch``: the room left in the 4 KB page is taken one descriptor too large.
     - killed in the induction step
     - cycle 4
   * - F24
     - ``um_jobq_desc``
     - ``um_jobq_fetch``: the 4 KB offset of stage 1 drops bit 6 of the ring slot.
     - killed in the induction step
     - not reached in 20 cycles
   * - F25
     - ``assembly``
     - ``um_jobq_rec``: the assembler takes a job into the burst before its fin.
     - killed in the induction step
     - cycle 15
   * - F26
     - ``reread``
     - ``um_seq``: a ring abort also drains a context whose re-read the load unit holds.
     - killed in the induction step
     - cycle 46 (56 cycles, run by hand, see below)
   * - F27
     - ``reread``
     - ``um_seq``: ``start_ready`` is also high for a context whose re-read the load unit holds.
     - killed in the induction step
     - not run

The counterexample to the induction step of F17 starts from a burst limit of
4 on ring 1. The fixed bases and sizes of the environment never give a limit
above 2, because ring 0 has two completion slots and the completion ring of
ring 1 starts two slots below a 4 KB boundary. The kill of F17 therefore
does not show that the ``assembly`` group catches it in a reachable state,
and no bounded check reached it. F25 was added to the group for that reason.

The counterexample of F19 starts in the collect state with a burst limit of
0. That state is not reachable, because a burst starts only with a nonzero
limit, which is an invariant of the ``progress`` group and is not assumed by
the ``collect`` task. By reading, F19 breaks the group in a reachable state
once a ring waits with more consumed descriptors than its burst limit, but
the bounded check of 30 cycles did not reach such a state.

F23 and F24 fail at the stage invariant ``desc_stages``, before the request
is loaded. F24 changes the page offset only at ring slots of 64 and more, so
it needs at least 64 fetched descriptors, in bursts of at most 8 with four
quiet cycles after each grant. No bounded check of that length was run.

F26 and F27 break the pending re-read rule, F26 by a release and F27 by a
claim. They name the group ``reread``, whose task is ``prove`` of
``formal/um_seq_reread.sby``, and every assertion of the property module
counts as its own, because all their names begin with ``reread_``.
``python3 formal/mutants/run.py formal/mutants/mutants.tsv build/fm
--only F26 F27`` (the command of ``make formal-mutants`` for these two
rows) killed both in the induction step on commit ``026ca60``, each task
taking 11 s of processor time, and again at their moved lines on commits
``e60b9a0``, ``5797ffb`` and ``e05f47d``, and at lines 172 and 293 of
``um_seq_ctx.sv`` on commit ``95f12c4``, with write forwarding and the
answer pick of the packer (47 s and 51 s of processor time, both
side by side in 51 s wall). On ``95f12c4`` F26 failed
``reread_inv_pending_held`` again. F27 failed
``reread_not_claimed`` itself. F26 failed ``reread_inv_pending_held``, the
invariant that the held re-read's context stays in the held phase, because
the abort moves it to the drain phase, from which it is released as soon as
nothing of it is in flight. On ``e05f47d`` alone the induction step of F26
failed ``reread_answer`` instead, which the same release breaks. The script's
``--bounded`` option expects a task of depth 1, so the bounded check of F26
was run by hand, on a copy
with the edit, with the ``prove`` task set to ``mode bmc`` and ``depth 56``
and the ``reread_inv_`` invariants removed (``chformal -remove -assert
c:*reread_inv_*``), so that only the four properties were checked. It
failed ``reread_answer`` in cycle 46, after about 14 minutes, because the
context had left the held phase when its answer came. No bounded check was
run for F27.

What the proofs leave out
-------------------------

- The job table has 4 entries instead of 128, the dispatch queues 4 slots
  instead of 32 and a record burst 4 records instead of 8. The group search of the free entry and of the retire
  pick runs in one group, so the choice between groups is not exercised.
- The ordering and progress tasks use only rings 0 and 1, with fixed sizes,
  bases, weights and quotas.
  Weighted round robin, quota writes and their refusal are not checked. The
  unit testbench covers quota writes under traffic and the weight shares.
- Reset is applied only in the first cycle of the ordering and progress
  tasks. The allocator proof and the descriptor request proof allow reset
  in any cycle.
- The descriptor contents are fixed apart from the mode, order and tag, so
  validation and window checks are not checked here.
- The job queue properties are proved unbounded only at the reduced size
  above. The ring indices of the records in flight are not stated as
  invariants.
- ``rec_progress`` is proved with a bound of 36 counted cycles, at the
  reduced size and two active rings. The simulation bound of 64 counted
  cycles at full size is not proved, and no cover shows how close a ring
  comes to either bound. The rank and the invariants of the harness that
  support it are not checked in simulation.
- The ring wrap cover (``JOBQ_WRAP_COVER``) narrows the environment so that
  the wrap is reached within its depth: ring 1 stays off, every descriptor
  has a reserved mode and finishes at the check stage, no job is handed out,
  every request is accepted at once, every burst is answered in the cycle
  after it is issued, and there are no aborts, disables or error answers. A
  cover trace is a valid trace of the full environment, so the narrowing
  weakens no proof. No cover shows a wrap of ring 1, whose bursts also split
  at the 4 KB boundary.
- The allocator's claim order and the staging order of the load unit are not
  proved.
- The pending re-read rule is proved on ``um_seq`` alone, with black
  boxes and cut points (see Pending re-read).
- The descriptor request rules are proved at the output of ``um_jobq``.
  How ``um_ld_rd`` turns a request into AXI bursts is not proved.
- Each invariant group was run against one deliberate test bug (the
  ``assembly`` group against two), and the descriptor request proof against
  two (see Deliberate test bugs). One bug per group shows that the group
  can fail, not that it catches every fault it states. A kill in the
  induction step can start from a state that is not reachable, as those of
  F17 and F19 do. F17, F19 and F24 were not reached by a bounded check from
  reset. The ``holds_handout`` assertion, which also covers rings 2
  and 3, was run against a bug of rings 0 and 1 only.

Binding the properties in simulation
------------------------------------

Each property file ends with a ``bind`` statement, so a testbench picks up the
properties by compiling the file after the unit:

- ``dv/unit/um_alloc/tb.f``: add ``formal/um_alloc_props.sv`` after
  ``rtl/um_alloc.sv``.
- ``dv/unit/um_jobq/tb.f``: add ``formal/um_jobq_props.sv`` after
  ``rtl/um_jobq.sv``.

Both file lists already do this, so ``unit/um_alloc`` and ``unit/um_jobq``
run the properties in every test run. The top-level tests compile
``rtl/um_mdp.f``, which does not bind them.

The bound module connects by name (``.*``) to the unit's ports and to a few
of its internal signals (the allocator's occupancy, picks and release mask,
and the job queue's ``alloc_job``, ``used``, ``done``, ``in_burst``,
``in_record_set``, ``in_record_job``, ``read_status`` and ``ring_error``). A
rename of any of them breaks the bind at compile time. The environment rules
are written as ``assume property``, which the simulator checks like
assertions, so a testbench that breaks the interface is reported too. No
``FORMAL`` define is needed in simulation.
