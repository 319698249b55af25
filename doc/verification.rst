Top-level verification
======================

The top-level tests drive ``um_mdp`` at its ports only. Each test programs
the rings through the register port, writes descriptors and input matrices
into the memory model, rings the doorbells and reads the completion records
back as software would. Expected values come from the reference model in
``dv/model/`` and, for the factors, from NumPy. Nothing is taken from the
design.

How the bench works
-------------------

``dv/tests/mdp.py`` holds the bench that every module of ``dv/tests/``
imports. It wraps the harness of ``dv/tb/env.py`` (clock, reset, AXI memory
with latency, backpressure and fault injection, register master, cycle
watchdog) and adds three parts:

- A monitor that samples every handshake of both ports on each rising edge.
  It pairs AW with W bursts, R beats with their AR and B with its AW, and
  hands each completed transaction to the ring models.
- One ``ring.RingModel`` per ring. Each descriptor burst that the block
  issues is given to the model with its observed address, length and
  response, so the model checks the burst and computes the jobs it carries.
  Each record burst is checked against the model's outcomes for its
  records, field by field.
- A software side that keeps the submission ring filled within its size,
  reads ``CQ_PROD``, checks the records below it in memory and advances
  ``CQ_CONS``.

Test inputs are built by the tests themselves from NumPy generators with
fixed seeds, so the top-level tests add no files to ``dv/tests/cases/``.

Checks made in every test
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Burst attributes
     - Size 32 bytes, INCR, cache 4'b0011, prot 0, 32-byte aligned address,
       read bursts at most 16 beats and write bursts at most 48, IDs 0 to 19
   * - Outstanding transactions
     - At most 16 reads and 16 writes in total
   * - ID reuse
     - An input or output ID is not given to another job before the last
       response of its transaction
   * - 4 KB boundary and ``wlast``
     - No burst crosses a 4 KB boundary (checked by the memory model)
   * - Descriptor bursts
     - Start at ``SQ_CONS``, at most the smallest of 8, the pending count, the
       slots to the ring's wrap and the slots to the next 4 KB boundary.
       None after an abort or the error state began.
   * - Record bursts
     - Address, 1 to 8 records, no wrap or 4 KB crossing, completion-ring
       space, strobes of exactly the records written, ring order. None once
       the ring's error state began.
   * - Records
     - Every field equal to the model. A job may end ``ST_ABORTED`` only when
       the ports do not show that its status was decided or that it had
       started storing before the abort.
   * - ``CQ_PROD`` and ``SQ_CONS``
     - ``CQ_PROD`` never passes the records written with OKAY, and records
       below it in memory equal the records written. ``SQ_CONS`` never
       passes the descriptor beats that arrived.
   * - Output regions
     - A job with ``ST_OK`` writes exactly the model's bursts and bytes. A job
       with any other status except ``ST_WRITE_ERROR`` leaves its region
       untouched.
   * - Memory accesses
     - Every input or output burst belongs to a job. A job rejected at
       validation is never read or written.
   * - Factors
     - R upper triangular with a real non-negative diagonal. With binary32
       output, normalized reconstruction error and largest unitarity error
       at most 2^-12. With binary16 output the bound is 2^-7, because the
       format itself rounds each part to 2^-11. Jobs with the saturation or
       underflow flag are not checked against a bound.
   * - Counters
     - ``CNT_STATUS[1..12]`` and ``CNT_REC_ERROR`` equal the totals of the
       records (and of jobs ended without a record in the error state) while
       ``GSTATUS.IDLE`` is 1
   * - Quota rule
     - Where a test sets it, the entries that the ports show each ring
       holding, with the quotas, never sum to more than 128

Running the tests
-----------------

Every module runs from ``make test``. You can also run one module or one test
alone::

   python3 dv/run_tests.py tests/test_qrd
   python3 dv/run_tests.py tests/test_qrd.test_special_inputs

Every run starts from random two-state values unless ``RANDOM_START=0`` is
given, so each test is also a run from random initial state. The bench
holds ``rst_ni`` low for half a clock period before the first edge.

Set ``UM_LONG=1`` in the environment for the longer sweeps: four matrices
per order and format pair instead of one, the accuracy set of 300 matrices
instead of 16, and four times the jobs in most ring, error, abort, flow and
reset tests. CI does not set it. The default suite is sized to run in a few
minutes on two cores.

Test plan
---------

The Covers column names the rows (R1 to R19) of the design review table
where a test covers one.

Registers (``test_regs``)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_reset_values``
     - Reset value of every global and ring register, ``irq_o`` low
     - Register map
   * - ``test_read_write``
     - Five patterns in every plain read-write field of every ring and in
       ``TOL``, unlisted bits read 0, byte strobes honoured, nothing counted
       as refused
     - Register map, strobes
   * - ``test_read_only_and_unmapped``
     - Writes to read-only registers ignored with OKAY, SLVERR and read data 0
       at 15 unmapped offsets, SLVERR for unaligned reads and writes with the
       write ignored
     - Register interface rules
   * - ``test_w1c_and_counters``
     - ``STATUS.REFUSED`` from a size of 0, W1C with and without the byte
       strobe, ``ABORT_DONE`` from an abort of an idle ring, ``irq_o`` and
       ``GSTATUS.IRQ`` follow ``INT_STATUS AND INT_ENABLE``, ``CNT_CLEAR``
     - Interrupts, counters
   * - ``test_quota``
     - Quota writes past 128 refused with the old value kept, ``REFUSED``
       sticky, ``CNT_REFUSED`` counts, ``QUOTA_SUM`` follows
     - R4
   * - ``test_locked_and_enable``
     - Locked registers refused while enabled, enable refused while busy after
       a disable, fetched jobs complete, enable accepted once idle with the
       four indices and ``ERR_INDEX`` cleared, a second enable has no effect
     - R16
   * - ``test_coalescing``
     - CPL by count (not at 3 of 4, raised at 4), by timer alone (``irq_o``
       400 to 420 cycles after the record's B handshake for a timer of 400),
       and at once when the count is lowered to the pending records
     - Interrupt coalescing

QRD (``test_qrd``)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_orders_and_formats``
     - Every order 2 to 8 in binary16, binary32 and fixed I/Q input and both
       output formats, at random scales, over four rings, some areas across a
       4 KB boundary; bit-exact and within the bounds
     - R6, R7, input and output conversion
   * - ``test_special_inputs``
     - All-zero matrices, zero rows and columns, one nonzero element, the
       largest and smallest binary32 and binary16 parts with subnormals,
       parts 2^200 apart, block exponents 127 and -128, reserved descriptor
       bits set, high addresses; requires ``FLAG_ZERO_LINE``,
       ``FLAG_SATURATED`` and ``FLAG_UNDERFLOW`` to be raised
     - Block exponent, flags
   * - ``test_accuracy_set``
     - Complex 8x8 matrices with condition numbers up to 1,000; at least 99%
       within both bounds, misses printed
     - Accuracy requirement

Rings (``test_rings``)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_weights``
     - Descriptor bursts of four backlogged rings with weights 0, 1, 2 and 3
       follow the weights within 25%. The jobs end ``ST_UNSUPPORTED``
       without memory access and the memory answers after 2 cycles, so that
       the job table keeps room and no ring waits long on its own
       descriptor burst. Otherwise the rings are not eligible most of the
       time and every ring takes an equal share.
     - Weighted arbitration
   * - ``test_mixed_rings``
     - Four rings with different weights and quotas, mixed orders and
       formats, long jobs ahead of short ones so that outputs are written out
       of ring order while records stay in order; quota rule
     - Completion reordering, R4
   * - ``test_backpressure``
     - Mixed traffic on four rings with every channel of both ports paused
       with probability 0.3
     - Handshakes under backpressure
   * - ``test_ring_wrap``
     - A ring of 4 descriptors and 2 records, and a ring whose submission and
       completion rings cross a 4 KB boundary; requires rewritten slots, a
       wrapped completion ring and a record burst ending at the wrap
     - Ring wrap, 4 KB splits

Rejections (``test_reject``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_validation``
     - Every validation class and their order of precedence, window edges at
       the base and the limit, a range past 2^40, modes 1 to 3 with
       ``ST_UNSUPPORTED``, no memory access for any of them
     - Validation
   * - ``test_nonfinite``
     - NaN and infinity patterns of both float formats at the first, an
       imaginary and the last part, ``ST_NONFINITE`` with each input read
       once and no output; NaN patterns in the padding ignored; fixed input
       never rejected
     - Screening

Errors (``test_errors``)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_read_error_in_flight``
     - SLVERR and DECERR on three input reads among 128 4x4 jobs at a memory
       latency of 100; only those jobs end ``ST_READ_ERROR``. Cover point:
       jobs between their input read and their output write when the error
       arrives (aim 31 or more).
     - Read error with many contexts in flight, R1
   * - ``test_desc_error``
     - DECERR on descriptor slots 8 to 15 of one ring and SLVERR on one slot
       of another; every descriptor of a failed burst ends
       ``ST_DESC_ERROR`` with tag 0 and no other does
     - Descriptor errors
   * - ``test_write_error``
     - Errors on a whole region, on the Q half of one and on the second burst
       of a split one; those jobs end ``ST_WRITE_ERROR`` and every other job
       is bit-exact
     - Write errors
   * - ``test_record_error``
     - DECERR on a record burst of a ring with 8x8 jobs in flight while three
       rings run; error state, ``ERR_INDEX``, ``ERR`` interrupt, no record
       after the error, re-enable refused while busy, other rings complete
       every job, ``CNT_REC_ERROR``; after the re-enable the indices are 0,
       ``CQ_PROD`` stays 0 with stale records in memory, and a new pass
       completes
     - R3, R16, R19

Abort (``test_abort``)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_abort_mid_traffic``
     - Abort (written with ``ENABLE`` set too) of a ring with jobs rejected,
       screened out and failing their reads among its traffic, while another
       ring runs; no fetch after the abort, at least one job ends
       ``ST_ABORTED``, ``ABORT_DONE`` and its interrupt, no aborted job writes
       output, the other ring loses nothing, re-enable
     - Abort, R1
   * - ``test_abort_reordering``
     - Abort while a full completion ring holds finished jobs back;
       ``ABORTING`` stays set until the records are out, jobs with a read
       error, a NaN input or a bad order keep their status, stored jobs end
       ``ST_OK``
     - R5, abort during reordering
   * - ``test_abort_error_state``
     - Abort of a ring in its error state with jobs in flight writes no
       record, ``ABORT_DONE`` is raised, ``CQ_PROD`` stays, re-enable
     - R3

Flow control (``test_flow``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_full_completion_rings``
     - Every ring reserves 32 entries, so that no entry is shared. Two rings
       whose completion rings are full hold at most their 32 entries, while
       the other two finish a batch, from doorbell to last record, within
       15% of their time with the full rings idle. Then everything drains.
     - R4
   * - ``test_store_stall``
     - Order-8 jobs on four rings with the write data channel stalled for
       4,000 cycles once storing begins, then write address and data stalled
       together; no deadlock, every output bit-exact
     - R17

Reset (``test_reset``)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_initial_reset``
     - Quiet outputs during the first reset from a random start, checked
       from its second clock edge (a port that starts low gives the
       asynchronous reset no edge, so the flops reset at the first clock
       edge), a read and a write in the first cycle after reset accepted at
       once, known control outputs, no memory traffic with every ring
       disabled
     - Reset, random initial state
   * - ``test_reset_mid_traffic``
     - Reset asserted in the middle of a cycle while a write burst is half
       sent and reads are outstanding, memory model and register master
       reset together; quiet outputs, accesses in the first cycle after
       reset, reset values, then traffic on four rings again
     - R2

Rate (``test_rate``)
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_qrd4_rate``
     - 256 4x4 QRD jobs with binary32 Q and R at a memory latency of 100
       cycles, one doorbell. Prints cycles per matrix from the doorbell's B
       handshake to the last record's, divided by 256, and from the first to
       the last record, divided by 255. The second must be at most 12.
     - R9, rate target

Cover points
------------

The bench prints its cover points at the end of each test.

.. list-table::
   :header-rows: 1

   * - Point
     - Meaning
   * - ``desc_burst_N``, ``record_burst_N``
     - Descriptor and record bursts of each length
   * - ``desc_burst_to_page_end``, ``desc_burst_to_sq_wrap``,
       ``record_burst_to_cq_wrap``, ``cq_wrapped``, ``sq_slot_rewritten``
     - Bursts cut by a boundary, and rings used past their size
   * - ``desc_burst_error``, ``record_burst_error``, ``output_write_error``
     - Error responses seen by the block
   * - ``status_NAME``
     - Records of each status
   * - ``output_out_of_ring_order``
     - An output written before that of an earlier job of the same ring
   * - ``reads_outstanding``, ``writes_outstanding``, ``entries_held``
     - Highest counts seen
   * - ``contexts_in_flight_at_read_error``
     - Jobs between input read and output write at an input read error
   * - ``output_bursts_started_in_stall``
     - Output bursts issued while the write data channel was stalled
   * - ``worst_recon_log2``, ``worst_unitarity_log2``
     - Largest factor errors, as powers of two

Results
-------

All 28 tests passed when run by ``dv/run_tests.py``, the runner of
``make test``, with seeds 1 and 2 and a random start, on the design as first
integrated. They took about five minutes with two simulator runs at a time.
No test is listed in ``dv/known_issues.txt``. The unit testbenches, which
``make test`` also runs, are not part of this table.

.. list-table::
   :header-rows: 1

   * - Module
     - Tests
     - Result
   * - ``test_regs``
     - 7
     - pass
   * - ``test_qrd``
     - 3
     - pass
   * - ``test_rings``
     - 4
     - pass
   * - ``test_reject``
     - 2
     - pass
   * - ``test_errors``
     - 4
     - pass
   * - ``test_abort``
     - 3
     - pass
   * - ``test_flow``
     - 2
     - pass
   * - ``test_reset``
     - 2
     - pass
   * - ``test_rate``
     - 1
     - pass

Figures measured by the ``test`` target (through ``dv/run_tests.py``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Measured
     - Target
   * - 4x4 QRD, binary32 Q and R, first to last record over 255
     - ``test_qrd4_rate``
     - 11.21 cycles per matrix
     - at most 12
   * - The same, doorbell to last record over 256
     - ``test_qrd4_rate``
     - 14.37 cycles per matrix
     - none
   * - Jobs between input read and output write at a read error
     - ``test_read_error_in_flight``
     - 36 to 43
     - 31 or more
   * - Output bursts started while the write data channel was stalled
     - ``test_store_stall``
     - 3
     - 3 or more

The same 28 tests also passed with ``UM_LONG=1``, in eleven minutes, with
all 300 matrices of the accuracy set within 2^-12.

A run started from X (``RANDOM_START=0``) first ended with a failed
assertion of the store unit on every cycle after reset, because its
reservation ready signal was unknown. After the store unit's fix, all 28
tests passed from X as well. CI starts from random values, so the run from
X is not part of ``make test``.

Checks not yet run
------------------

- GMD, EVD and sorted QRD are not built, so their tests (every N, rank
  fallback, iteration cap, the GMD rate of 250 cycles per matrix over 64
  jobs and the 546-job slot within 136,500 cycles) are not written. The
  validation test only checks that these modes end ``ST_UNSUPPORTED``
  without memory access.
- The GMD re-read cases of R1 (abort and SLVERR during the re-read) need
  GMD. The ID-reuse check of the bench runs in every test.
- ``ST_NOT_HERMITIAN`` and the ``TOL`` thresholds need EVD. The EVD tests
  are to include indefinite, negative-definite and rank-deficient matrices,
  which check that deflation compares magnitudes (for example diag(-1, -2)
  must deflate at once and not run to its cap).
- The accuracy requirement on the full set of 300 matrices runs only with
  ``UM_LONG=1``, which CI does not set. The default run takes 16 of them.
- The synthesized netlist has not been run against these tests.
- Reset of one clock domain alone does not apply, because the block has one
  clock and one reset.

Coverage
--------

``make coverage`` builds ``um_mdp`` in Verilator with line, branch and
assertion cover counters, runs every module of ``dv/tests/`` against it
with seed 1 and merges the counters. The instances of one source line or
branch arm count as one point, hit when any instance is. A line is hit when
a block or branch arm holding it ran. The target is 90% of the lines and
90% of the branch arms of ``rtl/``, every cover property of the RTL hit,
and every cover point of the table above reported, with
``contexts_in_flight_at_read_error`` at 31 or more. ``make coverage`` fails
on any miss, and ``build/coverage/missed.txt`` lists the points not hit.

Lines inside ``ifndef SYNTHESIS`` blocks are excluded (120 points),
because they are checker logic that feeds an assertion, is not
synthesized, and takes its error branch only when the design is wrong. No
other point is excluded.

.. list-table:: Line and branch coverage from ``make coverage``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``um_regs``
     - 332 of 332 (100.0%)
     - 93 of 96 (96.9%)
   * - ``um_jobq``
     - 602 of 622 (96.8%)
     - 168 of 172 (97.7%)
   * - ``um_alloc``
     - 76 of 76 (100.0%)
     - 28 of 28 (100.0%)
   * - ``um_ld``
     - 804 of 879 (91.5%)
     - 210 of 246 (85.4%)
   * - ``um_seq``
     - 512 of 514 (99.6%)
     - 77 of 78 (98.7%)
   * - ``um_ctx``
     - 127 of 135 (94.1%)
     - 18 of 18 (100.0%)
   * - ``um_pe``
     - 312 of 377 (82.8%)
     - 88 of 126 (69.8%)
   * - ``um_st``
     - 421 of 428 (98.4%)
     - 131 of 138 (94.9%)
   * - FIFO and RAM wrappers
     - 20 of 20 (100.0%)
     - 16 of 16 (100.0%)
   * - Package functions
     - 51 of 124 (41.1%)
     - 17 of 26 (65.4%)
   * - Total
     - 3,257 of 3,507 (92.9%)
     - 846 of 944 (89.6%)

Line coverage meets the target and branch coverage does not. Most of the
missed arms are in logic that only GMD and EVD use: the hyperbolic
operations of the value PEs (``um_pe_value``, ``um_pe_rot_stage``,
``um_pe_angle``) and the Hermitian check of ``um_ld_herm`` and
``um_ld_ctl``. Jobs of those modes end ``ST_UNSUPPORTED`` at validation,
so no top-level test reaches this logic yet.

Every bench cover point of the table was hit except two.
``status_ST_NOT_HERMITIAN`` needs EVD. ``contexts_in_flight_at_read_error``
is recorded by ``test_read_error_in_flight`` after the bench has printed
its report, so it never reaches the report. That test's own log gives 36,
41 and 43 jobs in flight at its three read errors. Of the eight cover
properties in the RTL, ``ClearMeetsIncrement`` (``um_regs``) and
``ClearMeetsCause`` (``um_regs_ring``) were never hit.
