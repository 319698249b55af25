Formal proofs
=============

Two units have properties that simulation misses most easily: the context
allocator (``um_alloc``), which must never hand out a context ID or a memory
quarter twice, and the job queue (``um_jobq``), which must complete every
consumed descriptor once and in ring order. Both are checked with SymbiYosys,
using the ``read_slang`` front end built into Yosys. ``make formal`` runs
every ``formal/*.sby`` file and fails if any of them does not pass. Its work
folders and logs are written to ``build/formal/``.

Each property is written twice in its property file. The first copy is an
immediate assertion under ```ifdef FORMAL``, the form that the Yosys proof
flow accepts. The second copy is a concurrent SVA assertion under
```ifndef SYNTHESIS``, for the simulator. ``read_slang`` defines
``SYNTHESIS``, so the proof never sees the second copy.

Running the proofs
------------------

.. list-table::
   :header-rows: 1

   * - File
     - Unit
     - Mode
     - Engine
   * - ``formal/um_alloc.sby``
     - ``um_alloc`` with ``um_alloc_props`` bound into it
     - ``prove`` (k-induction, depth 6)
     - ``smtbmc bitwuzla``
   * - ``formal/um_jobq_order.sby``, task ``bmc`` (the default)
     - ``um_jobq`` with ``um_jobq_props`` bound into it, driven by
       ``um_jobq_formal``, with 8 table entries
     - ``bmc``, depth 22
     - ``smtbmc yices``
   * - ``formal/um_jobq_order.sby``, task ``prove``
     - The same, with the invariants of ``um_jobq_formal``
     - ``prove`` (k-induction, depth 2)
     - ``smtbmc bitwuzla``
   * - ``formal/um_jobq_order.sby``, task ``progress``
     - The same, proving ``rec_progress`` with every other assertion assumed
     - ``prove`` (k-induction, depth 24)
     - ``smtbmc bitwuzla``
   * - ``formal/cover/um_alloc_cover.sby``
     - Reachability of the allocator cases
     - ``cover``, depth 12
     - ``smtbmc bitwuzla``
   * - ``formal/cover/um_jobq_cover.sby``
     - Reachability of the job queue cases, with 8 table entries
     - ``cover``, depth 28
     - ``smtbmc yices``

Every ``.sby`` file names its sources relative to the top of the repository,
so SymbiYosys is run from there. ``make formal`` runs the default task of
each file. The ``prove`` and ``progress`` tasks of the job queue are run by
hand, because each takes longer than the ten minutes that a job of
``make formal`` may take, and so are the two cover files:

.. code-block:: sh

   sby -f -d build/formal/um_jobq_prove formal/um_jobq_order.sby prove
   sby -f -d build/formal/um_jobq_progress formal/um_jobq_order.sby progress
   sby -f -d build/formal/um_jobq_cover formal/cover/um_jobq_cover.sby

Run the cover files after a change to the environment, because an
environment that can no longer reach a record would make the job queue
assertions pass without checking anything.

The sources are read with ``--no-implicit-memories``. Without it,
``read_slang`` turns the per-entry arrays of the job table into memories with
one write port per entry, and the job queue proof slows down several times.
Every array is then an ordinary register array, which does not change what is
proved.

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
     - Result
   * - ``id_once``
     - A granted ID is not held.
     - proved unbounded
   * - ``id_held_match``
     - The allocator's held IDs equal the IDs granted and not released.
     - proved unbounded
   * - ``quarter_once``
     - A grant covers no quarter that is held.
     - proved unbounded
   * - ``quarter_exclusive``
     - Each quarter is covered by at most one held context, and only by the
       ID that was granted it.
     - proved unbounded
   * - ``quarter_held_match``
     - The allocator's quarter map equals the quarters granted and not
       released.
     - proved unbounded
   * - ``large_aligned``, ``large_held_aligned``
     - A large grant starts on a group boundary, so it takes the four quarters
       of one group, and every held large context stays aligned.
     - proved unbounded
   * - ``free_exact``
     - A release frees exactly the quarters of the released grant, so a
       claim is freed once and frees nothing of another claim.
     - proved unbounded
   * - ``grant_progress``
     - A presented claim is granted in cycle t if its space (a free ID and a
       free quarter, or a free ID and an empty group) was free at the start of
       cycle t - 1 and no claim was granted in cycle t - 1.
     - proved unbounded
   * - ``picks_fresh``
     - While the registered picks are valid, they name a free ID, a free
       quarter and an empty group.
     - proved unbounded

The progress bound follows from the registered picks. A release in cycle t
updates the occupancy at t + 1, the picks are registered from it at t + 2, and
a waiting claim is granted in cycle t + 2. After a grant the picks are stale
for one cycle, so claims are granted at most every second cycle. A large claim
that waits for an empty group holds the claim port, so later claims wait
behind it and it cannot be starved by them. The claim order itself is the
order in which the load unit presents claims on the single port. It is not a
property of the allocator and is not proved here.

``picks_fresh`` looks inside the allocator. It is the invariant that makes the
proof close by induction, and it is also a useful check in simulation. The
induction step closes in seconds with bitwuzla. With yices it had not closed
after ten minutes, so the engine is set in the ``.sby`` file.

The allocator has no notion of a context whose input is being read again,
because the re-read state is kept in the load unit. The rule of review row
R1, that no context is freed or claimed while its re-read is pending, is
therefore not proved. It is checked in simulation by the assertions
``ld_reread_not_freed`` and ``ld_reread_not_claimed`` of ``um_ld``, in
``unit/um_ld`` and every top-level test.

Job queue
---------

``um_jobq`` takes its sizes from ``um_pkg``, and none of them is a parameter
of the unit. The job queue checks therefore read a copy of the package that
the script in ``formal/um_jobq_order.sby`` writes into the work folder, with
``JOB_ENTRIES`` set to 8 and ``JOB_ID_W`` to 3. Nothing else changes: four
rings, 16-bit ring indices, record bursts of up to eight records, up to four
record bursts in flight and 16-entry dispatch queues, all as built. The
completion rings of the environment below limit a burst to four records. The table of 8
entries is still shared by two rings, fills up, and is searched and retired
by the same group logic as the full table, which has 16 groups of 8. The
environment keeps the state space small in other ways:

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
  control writes (enable, disable or abort) of one ring are at least two
  cycles apart, because the register port answers each write before it takes
  the next one.
- Descriptor beats return in order within a ring and interleave freely
  between rings. Any beat may carry a read error. A descriptor is a valid
  QRD job, a QRD job of order 1 (``ST_BAD_ORDER``) or a reserved mode
  (``ST_BAD_MODE``). Its addresses are zero, and its tag is a free 2-bit
  value, so that a record that carries another descriptor's tag is caught.
- The job handshake and the record request handshake are free. Record
  responses arrive in the order in which the bursts were accepted, over all
  rings, with up to four bursts in flight, as the store unit guarantees. A
  response may report an error, which puts the ring in its error state. The
  job queue registers each report once, so the properties count a report
  one cycle after it arrives.
- Fins arrive on the load-unit, sequencer and store-unit ports, each for a
  job that was handed out and has not finished, with a status that the
  sending unit can produce, and never two for one job in a cycle.
- Reset is applied in the first cycle only.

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
       that fin. A job still waiting in a dispatch queue cannot be published.
   * - ``rec_progress``
     - The oldest unpublished descriptor of a ring, once its job has
       finished, is issued in a record burst within ``PROGRESS_BOUND``
       counted cycles (see below).

Together, ``rec_order``, ``rec_of_consumed``, ``rec_tag_match`` and
``idle_nothing_lost`` state that each consumed descriptor completes exactly
once and in ring order: at most once and in order because indices never
repeat or skip, with the record of the right descriptor because the tags
match, and at least once because a ring cannot become idle with a descriptor
unpublished. Aborts and record errors are part of the environment, so the
properties hold across both.

The immediate assertions that ``um_jobq`` and its submodules carry under
```ifndef SYNTHESIS`` (the quota check among them) are not seen by the
proof, because ``read_slang`` defines ``SYNTHESIS``. They run in simulation
only.

Invariants
~~~~~~~~~~

``um_jobq_formal`` also holds 88 invariant assertions, most of them in loops
over rings, entries and slots, written for the induction step. It records,
for each table entry, the ring index of its descriptor and its dispatch queue
slot, and for each record burst in the FIFO the index of its first record.
Its invariants state, among others:

- the harness's descriptor bursts, the props' beats due and the fetch unit's
  reservations, outstanding bursts and fetch pointer agree, and the fetch
  pointer never passes ``SQ_PROD``;
- the four burst sizing stages of the fetch unit are current once the quiet
  count has fallen past them, so a grant never takes more table entries or
  dispatch queue slots than are free;
- the states of a table entry (open descriptor burst, dispatch queue,
  dispatch register, load unit, finished, in a record, retiring) exclude each
  other, and the held count of each ring equals its entries in use;
- each position between ``CQ_PROD`` and ``SQ_CONS`` of a ring outside its
  error state names a distinct entry of that ring, through the order queue,
  the record being assembled or a burst in the record FIFO, and the held
  count equals the window plus the records in flight plus the entries
  retiring;
- the record being assembled carries the indices, statuses and tags of
  those entries, and the props' copy of the FIFO, its counts and the
  pending report match the job queue's.

Progress
~~~~~~~~

``rec_progress`` is a liveness property turned into a safety property. For
each ring, a counter runs while the ring's oldest unpublished descriptor has
a finished job and the ring is not in its error state. It is cleared when a
burst of the ring is issued, and the assertion fails when it reaches
``PROGRESS_BOUND``. A cycle counts only if the environment lets the job
queue proceed: the completion ring has a free slot, fewer than four record
bursts are in flight, and no burst waits for the store unit. Cycles in which
memory or software hold the job queue back are therefore not counted, so in
simulation the check does not depend on their latency. The proof bounds that
latency with the two environment rules given below.

``PROGRESS_BOUND`` is ``NUM_RINGS * (REC_BURST_MAX + 8)``, 64 cycles. By
design, a burst of n records holds the record assembler for at most n + 6
cycles, and the round robin lets every other ring issue at most one burst
ahead of the waiting ring. The bound adds two cycles per ring to that. Later records of the ring follow in the same burst or become
the oldest in turn. The proof environment has two rings and bursts of at most
four records, so the bound for four rings and bursts of eight records is
checked in simulation only.

The proof of ``rec_progress`` runs as its own task with the other
assertions turned into assumptions, which is sound only together with a
proof of those assertions. It also adds two environment rules under
```ifdef JOBQ_PROGRESS``, which the task defines: the store unit stalls a
burst for at most one cycle, and memory answers each burst within four
cycles of the previous answer.

Results
-------

Run times are wall-clock times on a shared machine. The ``um_alloc`` and
``um_jobq_order`` (task ``bmc``) rows were measured by ``make formal``, which
took 4 min 17 s in all while another solver run shared the machine. The
other rows were run by hand with the commands above. The ``um_alloc_cover``
row was not run again after the job queue changes.

.. list-table::
   :header-rows: 1

   * - Proof
     - Mode
     - Depth
     - Run time
     - Result
   * - ``um_alloc``
     - k-induction
     - proved unbounded
     - 13 s
     - pass
   * - ``um_jobq_order``, task ``bmc``
     - bounded model check of the properties
     - 22 cycles (cycles 0 to 21)
     - 4 min 2 s
     - pass
   * - ``um_jobq_order``, task ``prove``
     - k-induction of the properties and invariants
     - depth 2
     - stopped after 39 min
     - undecided, see below
   * - ``um_jobq_order``, task ``progress``
     - k-induction of ``rec_progress``
     - depth 24
     - 17 min 37 s to the failure
     - induction fails at depth 24, see below
   * - ``cover/um_alloc_cover``
     - cover
     - 12 cycles
     - 1 s
     - both cases reached by cycle 4
   * - ``cover/um_jobq_cover``
     - cover
     - 28 cycles
     - 8 min 26 s
     - 9 of 11 cases reached by cycle 24, ``cover_table_full`` and
       ``cover_long_burst`` not reached

The cover run, counted in cycles from reset, takes a descriptor burst to the
load unit in cycle 10, assembles a record in cycle 14, hands out a job in
cycle 15, issues a first record burst in cycle 17, has a ring in its error
state idle in cycle 22, ends an abort after a published record in cycle 23,
and in cycle 24 has both rings published, a record burst issued while
another is in flight and a ring idle after its fins. A full table and a
burst of four records need more than 28 cycles, and a deeper cover run was
not made.

Each earlier run of the ``prove`` task ended with a counterexample to
induction within four minutes, and each was closed by a new or corrected
invariant. Since the last of these, no run has found one, and none has
finished. The last run was stopped after 39 minutes while the solver was
still deciding the induction step, so no unbounded result is claimed. The
base case (cycles 0 and 1) passes. A bounded run by hand with the invariants
included passed cycles 0 to 18, and ``make formal`` checks the properties,
though not the invariants, in cycles 0 to 21.

The ``progress`` task passes its base case (cycles 0 to 23), and its
induction fails at depth 24. In the failing trace the counter of ring 1
starts at 62, which the proof does not constrain, and the window of 24
cycles holds only two counted cycles, because the record FIFO is full or the
store unit stalls in the others. Plain k-induction therefore cannot close
this property at any depth, since uncounted cycles can fill any window. It
needs an invariant that bounds each counter by the state of the record
assembler and the round robin, which has not been written. The failure is
not a trace from reset, and ``rec_progress`` has not failed in simulation.

What the proofs leave out
-------------------------

- The job queue properties are checked to a bounded depth only. The
  induction of the ``prove`` task did not finish, so the invariants are
  checked in bounded runs only. Orderings that need more cycles than the
  bounded check (a burst of eight records, a full job table, a ring error
  after several bursts) are not reached.
- ``rec_progress`` is not proved. Its task fails the induction step as
  described above, and its base case covers cycles 0 to 23 only, where no
  counter can reach 64. The property is checked in ``unit/um_jobq``.
- The job table has 8 entries instead of 128. The group search of the free
  entry and of the retire pick runs in one group of 8, so the choice between
  groups is not exercised.
- Only rings 0 and 1 are used, with fixed sizes, bases, weights and quotas.
  Weighted round robin, quota writes and their refusal are not checked. The
  unit testbench covers quota writes under traffic and the weight shares.
- Reset is applied only in the first cycle of the job queue checks. The
  allocator proof allows reset in any cycle.
- The descriptor contents are fixed apart from the mode, order and tag, so
  validation and window checks are not checked here.
- The allocator's claim order and the staging order of the load unit are not
  proved.
- The pending re-read rule of review row R1 is not proved. It is checked
  only in simulation, by the tests and assertions that the row names.

Checking the checks
-------------------

The deliberate test bugs below were applied by hand to copies of the RTL
under ``build/``, never to ``rtl/``, and each copy was run through the same
``.sby`` file. A proof that cannot close by induction ends UNKNOWN, which
``make formal`` reports as a failure like FAIL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Deliberate test bug
     - Result
   * - ``um_alloc``
     - The picks stay valid after a grant (``fresh_q`` held at 1)
     - FAIL in the base case: ``id_once``, ``quarter_once``, ``picks_fresh``
   * - ``um_alloc``
     - A large release frees only the quarter at its base
     - FAIL in the base case: ``free_exact``
   * - ``um_alloc``
     - A claim is granted without a free ID
     - UNKNOWN, induction step fails on ``id_once`` (a trace needs 32
       grants, about 64 cycles, beyond the base case)
   * - ``um_alloc``
     - A group counts as empty while its top quarter is held
     - UNKNOWN, induction step fails on ``picks_fresh``
   * - ``um_jobq_rec``
     - Record indices start one past the issue pointer
     - FAIL at cycle 17: ``rec_order`` (task ``bmc``, 8 table entries). The
       previous full-size check failed at cycle 16.
   * - ``um_jobq_rec``
     - The tag of a record with ``ST_DESC_ERROR`` is not cleared
     - FAIL at cycle 18: ``rec_tag_match`` (task ``bmc``)
   * - ``um_jobq``
     - ``busy`` ignores the record assembler and the bursts in flight
     - With the previous full-size check, no failure in cycles 0 to 19
       before the run was stopped. Not run again. It is
       probably equivalent, because the jobs of a burst in flight still hold
       their entries, but this was not proved.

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

With the current job queue properties, ``unit/um_jobq`` passed with seeds 1
and 2 and no property failed. In simulation ``rec_progress`` counts against
the full-size bound of 64 cycles with four rings and bursts of eight records.
An earlier bound of 24 cycles failed there, with all four rings waiting
their turn, which shows that the property is evaluated. The allocator
properties were run when they were written (seed 1), and a copy of each
property file with one assertion inverted failed at once.

The bound module connects by name (``.*``) to the unit's ports and to a few
of its internal signals (the allocator's occupancy, picks and release mask,
and the job queue's ``alloc_job``, ``used``, ``done``, ``in_burst``,
``in_record_set``, ``in_record_job``, ``read_status`` and ``ring_error``). A rename of any of
them breaks the bind at compile time. The environment rules are written as
``assume property``, which the simulator checks like assertions, so a
testbench that breaks the interface is reported too. No ``FORMAL`` define is
needed in simulation.
