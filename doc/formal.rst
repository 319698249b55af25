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
   * - ``formal/um_jobq_order.sby``
     - ``um_jobq`` with ``um_jobq_props`` bound into it, driven by
       ``um_jobq_formal``
     - ``bmc``, depth 20
     - ``smtbmc yices``
   * - ``formal/cover/um_alloc_cover.sby``
     - Reachability of the allocator cases
     - ``cover``, depth 12
     - ``smtbmc bitwuzla``
   * - ``formal/cover/um_jobq_cover.sby``
     - Reachability of the job queue cases
     - ``cover``, depth 24
     - ``smtbmc yices``

Every ``.sby`` file names its sources relative to the top of the repository,
so SymbiYosys is run from there. The two cover files are not part of
``make formal``, which is kept under five minutes on two cores. Run them with
``sby -f -d build/formal/<name> formal/cover/<name>.sby`` after a change to
the environment, because an environment that can no longer reach a record
would make the job queue assertions pass without checking anything.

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

``um_jobq`` takes its sizes from ``um_pkg``: four rings, a 128-entry job
table, 16-bit ring indices and a 16-entry dispatch queue per ring. None of
these is a parameter of the unit, so the proof runs at the full size. The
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
  ring size, and software never consumes records that are not published.
- Descriptor beats return in order within a ring and interleave freely
  between rings. Any beat may carry a read error. A descriptor is a valid
  QRD job, an EVD job (``ST_UNSUPPORTED``) or a reserved mode
  (``ST_BAD_MODE``). Its addresses and tag are zero.
- The job handshake and the record request handshake are free. Record
  responses arrive in the order in which the bursts were accepted, over all
  rings, with up to four bursts in flight, as the store unit guarantees. A
  response may report an error, which puts the ring in its error state. The
  job queue registers each report once, so the properties count a report
  one cycle after it arrives.
- Fins arrive on the load-unit, sequencer and store-unit ports, each for a
  job that was handed out and has not finished, with a status that the
  sending unit can produce, and never two for one job in a cycle.

The cover file shows how deep the interesting cases lie. Counted in cycles
from reset, a descriptor burst is taken by the load unit in cycle 10, a
record is assembled in cycle 14, a job is handed out in cycle 15, a first
record burst is issued in cycle 17, a ring in its error state is idle in
cycle 22, an abort ends after a published record in cycle 23, and in cycle 24
both rings have published, a record burst is issued while another is in
flight and a ring is idle after its fins. The proof checks cycles 0 to 19
(depth 20), so the error, abort, second-ring and bursts-in-flight cases lie
beyond it. They moved out by one to three cycles when the ring configuration,
the free-entry search, the retire pick and the burst reports were registered.
A longer run by hand, with depth 25, checked cycles 0 to 23 without a failure
and was stopped by its 50-minute time limit while checking cycle 24.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Result
   * - ``rec_order``
     - Every record burst carries 1 to 8 records whose indices continue the
       ring's last published index without a gap.
     - no failure to depth 20
   * - ``rec_of_consumed``
     - A burst never carries a record past the last consumed descriptor.
     - no failure to depth 20
   * - ``rec_flight_bound``
     - No record burst is issued while four are in flight.
     - no failure to depth 20
   * - ``index_match``
     - ``SQ_CONS`` equals the descriptors consumed, and ``CQ_PROD`` equals
       the records acknowledged without error.
     - no failure to depth 20
   * - ``idle_nothing_lost``
     - A ring that is not busy and not in its error state has no descriptor
       or job outstanding and has published a record for every consumed
       descriptor.
     - no failure to depth 20
   * - ``abort_done_empty``
     - When ``ring_aborting`` falls, the ring has no descriptor beat, job or
       record burst outstanding, and outside the error state every consumed
       descriptor has an acknowledged record.
     - no failure to depth 20
   * - ``fin_of_live_entry``
     - A fin names a job-table entry that is in use, not yet finished and not
       in an open descriptor burst.
     - no failure to depth 20
   * - ``dispatch_fresh``
     - A job is never handed out while the same entry is still out.
     - no failure to depth 20
   * - ``record_after_fin``
     - A job that was handed out is taken into a record only after its fin.
     - no failure to depth 20
   * - ``record_keeps_fin``
     - The record of a job that was handed out carries the status of its fin.
     - no failure to depth 20
   * - ``record_has_source``
     - A record with a status that only the load, sequencer or store unit
       gives (``ST_OK``, ``ST_NONFINITE``, ``ST_NOT_HERMITIAN``,
       ``ST_READ_ERROR``, ``ST_WRITE_ERROR``) belongs to a job that received
       that fin. A job still waiting in a dispatch queue cannot be published.
     - no failure to depth 20

The immediate assertions inside ``um_jobq`` are part of the proof as well.
Among them, the quota check states that a ring with a nonzero quota never
holds more entries than its quota unless it held at least as many in the
previous cycle, and that the rings together never hold more than 128.

Together, ``rec_order``, ``rec_of_consumed`` and ``idle_nothing_lost`` state
that each consumed descriptor completes exactly once and in ring order: at
most once and in order because indices never repeat or skip, and at least
once because a ring cannot become idle with a descriptor unpublished. Abort
is part of the environment, so the properties hold across aborts.

Results
-------

Run times are wall-clock times on a shared machine. The first two rows were
measured by ``make formal``, which took 2 min 26 s in all. The
``um_jobq_cover`` row was run by hand with the command above, and the
``um_alloc_cover`` row was not run again after the job queue changes.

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
     - 12 s
     - pass
   * - ``um_jobq_order``
     - bounded model check
     - 20 cycles (cycles 0 to 19)
     - 2 min 12 s
     - pass
   * - ``cover/um_alloc_cover``
     - cover
     - 12 cycles
     - 1 s
     - both cases reached by cycle 4
   * - ``cover/um_jobq_cover``
     - cover
     - 28 cycles
     - 3 min 59 s
     - all nine cases reached by cycle 24

What the proofs leave out
-------------------------

- The job queue proof is bounded at 20 cycles. Orderings that need more
  cycles (a burst of eight records, a full job table, a second record burst
  in flight, the end of an abort after a published record, an idle ring in
  its error state, or a ring error after several bursts) are not reached. The
  full-size table and the 16-bit indices rule out induction without
  invariants on the internal queues, which have not been written.
- Only rings 0 and 1 are used, with fixed sizes, bases, weights and quotas.
  Weighted round robin, quota writes and their refusal are not checked. The
  quota check runs only against the fixed quota of 2 on ring 0. The unit
  testbench covers quota writes under traffic and the weight shares.
- Progress of the job queue is not proved. A job can stay held forever
  without failing any property. ``idle_nothing_lost`` only shows that a job
  is never silently dropped.
- Reset is applied only in the first cycle of the job queue proof. The
  allocator proof allows reset in any cycle.
- The descriptor contents are fixed apart from the mode, so validation,
  window checks and the copy of the tag into the record are not checked here.
- The allocator's claim order and the staging order of the load unit are not
  proved.
- The pending re-read rule of review row R1 is not proved, because the re-read
  is not built.

Checking the checks
-------------------

The deliberate test bugs below were applied by hand to copies of the RTL in
``build/formal/``, never to ``rtl/``, and each copy was run through the same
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
     - FAIL at cycle 16: ``rec_order``
   * - ``um_jobq``
     - ``busy`` ignores the record assembler and the bursts in flight
     - No failure in cycles 0 to 19 before the run was stopped. It is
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

Both unit testbenches were run by hand in the simulator with the property
files bound this way (seed 1). All their tests passed and no property failed.
A copy of each property file with one assertion inverted failed at once,
which shows that the bind takes effect.

The bound module connects by name (``.*``) to the unit's ports and to a few
of its internal signals (the allocator's occupancy, picks and release mask,
and the job queue's ``used``, ``done``, ``in_burst``, ``in_record_set``,
``in_record_job``, ``read_status`` and ``ring_error``). A rename of any of
them breaks the bind at compile time. The environment rules are written as
``assume property``, which the simulator checks like assertions, so a
testbench that breaks the interface is reported too. No ``FORMAL`` define is
needed in simulation.
