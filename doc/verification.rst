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
  ``CQ_CONS``. A test that writes some other ``CQ_CONS`` value calls
  ``write_cq_cons``, which applies the block's rule: the write is taken only
  when it advances ``CQ_CONS`` over published records, and otherwise the
  register keeps its value and the write counts as an index error. The test
  fails when the outcome depends on when ``CQ_PROD`` moves.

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
       ``GSTATUS.IDLE`` is 1, and ``CNT_INDEX_ERROR`` equals the ``CQ_CONS``
       writes of the test that the block must refuse
   * - Quota rule
     - Where a test sets it, the entries that the ports show each ring
       holding, with the quotas, never sum to more than 128
   * - Completion-ring room
     - Where a test sets it, the descriptors that a ring has fetched in its
       pass never exceed the last ``CQ_CONS`` the bench wrote plus the
       completion ring's size, so a ring never holds more jobs than it has
       free record slots. A refused ``CQ_CONS`` write leaves the room as it
       was.

Running the tests
-----------------

``make test`` runs each top-level test in its own simulation, named
``tests/test_x.test_y``. You can also run one test, or every test of a
module by the module's name::

   python3 dv/run_tests.py tests/test_qrd
   python3 dv/run_tests.py tests/test_qrd.test_special_inputs

Every run starts from random two-state values unless ``RANDOM_START=0`` is
given, so each test is also a run from random initial state. The bench
holds ``rst_ni`` low for half a clock period before the first edge.

Set ``UM_LONG=1`` in the environment for the longer sweeps: four matrices
per order and format pair instead of one, the accuracy set of 300 matrices
instead of 16, and four times the jobs in most ring, error, abort, flow and
reset tests. CI does not set it.

Test plan
---------

The Covers column names the rows (R1 to R23) of the design review table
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
       at 14 unmapped offsets, SLVERR for unaligned reads and writes with the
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
       4 KB boundary. Bit-exact and within the bounds
     - R6, R7, input and output conversion
   * - ``test_special_inputs``
     - All-zero matrices, zero rows and columns, one nonzero element, the
       largest and smallest binary32 and binary16 parts with subnormals,
       parts 2^200 apart, block exponents 127 and -128, reserved descriptor
       bits set, high addresses. Requires ``FLAG_ZERO_LINE``,
       ``FLAG_SATURATED`` and ``FLAG_UNDERFLOW`` to be raised
     - Block exponent, flags
   * - ``test_accuracy_set``
     - Complex 8x8 matrices with condition numbers up to 1,000. At least 99%
       within both bounds, misses printed
     - Accuracy requirement

Sorted QRD (``test_sqrd``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every sorted-QRD job is compared bit for bit with the model, output region
and record, ``perm`` included. The factor check of the bench reconstructs
A P from the record's ``perm`` before it applies the bounds.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_orders_and_formats``
     - Every order 2 to 8 in binary16, binary32 and fixed I/Q input and both
       output formats, two jobs each (four with ``UM_LONG=1``) at random
       scales over four rings, some areas across a 4 KB boundary. ``perm``
       a permutation of N columns with zero above, and at least one job
       whose columns move
     - Sorted QRD, pivot order
   * - ``test_ties_zeros_and_rank``
     - Column pairs that are exact copies, negations or i-multiples, three
       equal columns, columns of equal norm, one and two zero columns, a
       zero row, the zero matrix in every input format, and rank N - 1 and
       N - 2 for every order. Equal columns keep their original order, a
       negated column never precedes its original at position 0 (unless a
       real part is zero), zero columns come first, the zero matrix returns
       the identity, a zero R and ``FLAG_ZERO_LINE``, and with binary32 in
       and out the last N - rank diagonal elements of R are at most 2^-12
       of the input norm
     - Ties, zero lines, rank deficiency
   * - ``test_mixed_with_qrd``
     - QRD and sorted-QRD jobs of random order and format mixed on four
       rings, alternating on ring 0. At least one QRD and one sorted-QRD job
       between input read and output write at the same time
     - Modes sharing the contexts
   * - ``test_accuracy_set``
     - The matrices of the QRD accuracy set (the same generator and seed),
       16 of them or 300 with ``UM_LONG=1``. At least 99% with
       ||A P - Q R|| / ||A|| and the largest unitarity error of Q at most
       2^-12, misses printed
     - Accuracy requirement
   * - ``test_cycles``
     - A batch of 256 4x4 and then one of 64 8x8 sorted-QRD jobs with
       binary32 output at a memory latency of 100 cycles, one doorbell each.
       Prints cycles per matrix from the doorbell's B handshake to the last
       record's, divided by the batch size. The requirements give no target.
       At run seed 1 the test fails above the figures that release 1.0
       stated for it, 26.46 (4x4) and 141.34 (8x8), so that work on another
       mode cannot slow sorted QRD unseen. At other seeds it only prints.
     - Sorted-QRD rate
   * - ``test_sqrd4_rate``
     - 256 4x4 sorted-QRD jobs with binary32 input and output (the draw of
       the 4x4 batch of ``test_cycles``) on one ring with submission and
       completion rings of 1,024 entries, ``SQ_PROD`` written once with 256,
       records consumed as they are published, and the memory at exactly 100
       cycles of latency. The cycles from the B handshake of the ``SQ_PROD``
       write to that of the record burst that completes the batch, divided
       by 256, must be at most 26.46, the figure that release 1.0 stated for
       4x4 sorted QRD. Every output is compared bit for bit with the model.
     - Sorted-QRD rate

The accuracy set can also be run through the model alone. From
``dv/tests``, with ``dv`` and ``dv/tests`` on ``PYTHONPATH``, run
``python3 test_sqrd.py`` (or ``python3 test_sqrd.py 16`` for the first
16). It prints every miss and the worst errors and exits with 1 when more
than 1% miss.

Sorted QRD under faults (``test_sqrd_robust``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take sorted QRD through the abort, reset, error and
backpressure paths. Every record and every output region of an ``ST_OK``
job is compared with the model as in ``test_sqrd``, and every ring must
publish each record it owes exactly once, in ring order. A job counts as
computing when the ports show that its input read has ended and that none
of its output bursts has started. The ports cannot show a context that
waits for a pivot choice, so the abort and reset tests wait for many
computing sorted-QRD jobs of large order instead.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_abort_sorted_in_flight``
     - Ring 0 runs 40 sorted-QRD jobs of orders 5 to 8 in each round, while
       ring 1 runs plain QRD and ring 2 sorted QRD of every order. Ring 0
       is aborted up to 63 cycles after six of its jobs are computing, in
       the first wave and then after 10 records (two rounds, or four with
       ``UM_LONG=1``, the other two after 4 and 16 records). In the last
       round the write address channel is held for 400 cycles before the
       abort and 100 after it, so that jobs that have begun storing wait at
       the port across the abort and must keep ``ST_OK``. It is enabled
       again after ``ABORT_DONE`` while rings 1 and 2 still run. Its jobs
       may end only ``ST_OK`` or ``ST_ABORTED``. A job whose descriptor or
       input read ended more than two cycles after the B handshake of the
       abort write must end ``ST_ABORTED``, an aborted job writes no
       output, and at least one job that was computing at the abort must
       end ``ST_ABORTED``. Rings 1 and 2 end every job ``ST_OK``. Then 24
       new sorted-QRD jobs run on ring 0.
     - Abort, decide phase, R1
   * - ``test_reset_sorted_in_flight``
     - Reset asserted in the middle of a cycle while six or more sorted-QRD
       jobs are computing, a write burst is half sent and reads are
       outstanding, on four rings of sorted and plain QRD. Then the checks
       of ``test_reset_mid_traffic`` (quiet outputs, a read and a write in
       the first cycle after reset, reset values) and 48 new mixed jobs
       (192 with ``UM_LONG=1``) on four rings.
     - Reset, R2
   * - ``test_read_error_sorted``
     - 192 sorted and plain QRD jobs of orders 3 and 4 on four rings at a
       memory latency of 100, with SLVERR on the last input beat of one
       sorted-QRD job in the middle of the batch. That job ends
       ``ST_READ_ERROR`` and every other job ``ST_OK``. At least 31 other
       jobs must be between their input read and their output write when
       the error returns.
     - Read error with many contexts in flight, R1
   * - ``test_write_error_sorted``
     - SLVERR on the first beat of an 8x8 region, on the Q half of a 5x5
       binary16 region and on the second burst of a 7x7 region split at a
       4 KB boundary, all sorted QRD, among 123 mixed jobs on four rings.
       Those jobs end ``ST_WRITE_ERROR`` with zero flags and ``perm``, and
       every other job is bit-exact.
     - Write errors
   * - ``test_backpressure_sorted``
     - 112 jobs (224 with ``UM_LONG=1``) on four rings, about three
       quarters of them sorted QRD, with every order from 2 to 8 and every format, and
       every channel of both ports paused with probability 0.3
     - Handshakes under backpressure

The plans of these tests can also be run through the model alone. From
``dv/tests``, with ``dv`` and ``dv/tests`` on ``PYTHONPATH``, run
``python3 test_sqrd_robust.py``. It builds the jobs of every test, runs
each of them through the model as if no abort or reset took effect, checks
the statuses that the test expects and prints a line for each test.

GMD (``test_gmd``)
~~~~~~~~~~~~~~~~~~

Every GMD job is compared bit for bit with the model, output region (R, Q
and P) and record, ``flags``, ``perm`` and ``iterations`` included. For each
GMD job that ends ``ST_OK``, the bench also checks with NumPy that R is upper
triangular with a real non-negative diagonal (and real throughout unless the
job took the fallback), and that ||H - Q R P^H|| / ||H|| and the unitarity
errors of Q and P are at most 2^-12 with binary32 output (2^-7 with
binary16). H is the input after conversion and normalization, scaled back.
A job with ``FLAG_RANK_FALLBACK`` must return a permutation in ``perm``, the
matching permutation matrix as P and zero ``iterations``.
``FLAG_ROUND_CAP`` must come with 2N ``iterations``, and a job may also end
within tolerance after round 2N without the flag. Every order from 2 to 8
must run GMD, and a GMD job that ends ``ST_UNSUPPORTED`` fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_orders_and_formats``
     - Every order 2 to 8 in binary16, binary32 and fixed I/Q input at
       random scales over four rings, 27 jobs. The output format alternates
       so that every order and every input format meets both, and orders 5
       and 8 run all six pairs of formats. With ``UM_LONG=1`` every order
       runs every pair twice. Every job must end ``ST_OK`` without flags.
     - GMD of every order
   * - ``test_special_inputs``
     - For orders 2, 4 and 8: a scaled unitary matrix (all singular values
       equal) in binary32 and fixed I/Q, which must end without flags and
       with zero ``iterations``. The zero matrix in every input format,
       with both fallback flags, a zero R and P = I. A zero row and a zero
       column, with ``FLAG_ZERO_LINE`` and ``FLAG_RANK_FALLBACK``. Rank
       N - 1 and N - 2 in binary32, with ``FLAG_RANK_FALLBACK`` alone and,
       with binary32 output, the smallest N - rank diagonal elements of R
       at most 2^-12 of the input norm.
     - Fallback
   * - ``test_singular_fallback``
     - Exactly singular binary32 inputs of every order from 2 to 8 with
       ``TOL`` at its reset value: the last row a copy of the first
       (entries with a standard deviation of 0.2 per part), one column a
       copy of another, and the product of an N x (N - 1) and an
       (N - 1) x N matrix of complex Gaussian integers (standard deviation
       8 per part), redrawn until no element is zero, whose elements
       binary32 holds exactly. From a pool
       of 40 draws of each kind and order, the test keeps the two row
       copies, the column copy and the product whose ratio of the smallest to
       the largest diagonal element of the model's B (b_min / b_max) is
       largest, the inputs that a plain threshold on that ratio passes
       most easily. Each must end ``ST_OK`` with
       ``FLAG_RANK_FALLBACK`` alone and a sorted QR, whatever the model
       gives. Beside them, two matrices of condition 1,000 per order (the
       two of 20 draws with the smallest b_min / b_max) and four Gaussian
       matrices of condition at most 1,000 at orders 2 and 4 must end
       without a flag. The log gives every job's construction, draw and
       ratio, and every miss with the diagonal of R. With ``UM_LONG=1``
       the pools hold 200 draws, twice as many are kept, and four random
       draws of each kind are added.
     - Rank fallback of exactly singular inputs, R1
   * - ``test_singular_hardest``
     - 18 exactly singular draws of the same kinds at orders 3 to 8,
       whose b_min / b_max in the model's B exceeds 2^-13, found by searching
       1,500 draws of each kind at orders 2 to 5 and 500 at orders 6 to 8.
       The test draws them again from their seeds (``SINGULAR_HARDEST``).
       Each must end ``ST_OK`` with ``FLAG_RANK_FALLBACK`` alone.
     - Rank fallback nearest its threshold, R1
   * - ``test_mixed_modes``
     - Each ring starts with one GMD job of each of the orders 3, 5, 6 and 7,
       each followed by a 2x2 QRD or sorted-QRD job, and goes on with 14
       QRD, sorted-QRD and GMD jobs (48 with ``UM_LONG=1``) of random order
       2 to 8 and format. At least one GMD job must be between input read
       and output write together with another job, at least one output
       region must be written before that of an older job of its ring, and
       for each of the orders 3, 5, 6 and 7 at least one GMD job must have
       its output written after that of a younger job of its ring
     - Modes sharing the contexts, completion reordering
   * - ``test_odd_orders``
     - Orders 3, 5, 6 and 7 (6 shares the ``SCALE`` of the mean tree). Four
       diagonal inputs per order with random phases, all ones except 64 or
       1/64 at the first element (left alone by even rounds) or the last
       (left alone by odd rounds at odd N), which need at least 2 rounds.
       Four inputs per order with singular values from 1 to 1/1,000 and the
       inner ones log-uniform, redrawn from a fixed seed until the model
       needs at least 3, 4, 5 and 5 rounds at orders 3, 5, 6 and 7, in
       binary32, binary32, fixed I/Q and binary16 input. Every job must end
       ``ST_OK`` without flags and with at least the planned rounds, and with
       binary32 output every diagonal element of R must be within 2^-11
       (relative) of the geometric mean of SciPy's singular values.
     - Odd N and the lone diagonal element, ``SCALE``
   * - ``test_odd_special``
     - For orders 3, 5, 6 and 7: a scaled unitary matrix in binary32 and
       fixed I/Q (no flag, zero ``iterations``), the zero matrix in every
       input format (a zero R, P = I), a zero row and a zero column (both
       with ``FLAG_ZERO_LINE`` and ``FLAG_RANK_FALLBACK``), and rank N - 1 (and
       N - 2 at orders 5 and 7) with binary32 input and both output formats
       (``FLAG_RANK_FALLBACK`` alone, reconstruction and unitarity within
       2^-12 with binary32 output, the smallest N - rank diagonal elements
       of R at most 2^-12 of the input norm).
     - Fallback and re-read at odd orders
   * - ``test_round_cap``
     - ``TOL.RANK_SHIFT`` written to 18, because the inputs are nearly
       singular and fall back at the reset value. Matrices of condition
       2^14 (order 2), 2^15 (orders 3 and 4) and 2^16 (orders 5 and 7),
       drawn from a fixed seed until the model reaches the cap, must end
       with ``FLAG_ROUND_CAP`` and 2N ``iterations``. An order-3 matrix that
       the model finishes within tolerance at the decision after round 6
       must end without the flag and with 6 ``iterations``.
     - Round cap
   * - ``test_odd_accuracy``
     - Complex Gaussian matrices of orders 3, 5, 6 and 7, redrawn until the
       condition number is at most 1,000 (the order sets of ``make
       gmd-study``, same generator and seeds), 8 per order, or 100 with
       ``UM_LONG=1``. For each order, at most 1% of the matrices may miss
       the bounds of ``test_accuracy_set``, and misses are printed. The
       model alone meets every bound on all 100 of each order
       (``dv/model/studies/gmd_odd.py``).
     - Accuracy requirement at orders 3, 5, 6 and 7
   * - ``test_accuracy_set``
     - The matrices of the QRD accuracy set (the same generator and seed),
       16 of them or 300 with ``UM_LONG=1``. At least 99% with
       ||H - Q R P^H|| / ||H|| and the largest unitarity errors of Q and P
       at most 2^-12, and every diagonal element of R within 2^-11
       (relative) of the geometric mean of SciPy's singular values of H,
       misses printed
     - Accuracy requirement
   * - ``test_gmd8_rate``
     - 64 8x8 GMD jobs with binary32 input and output on one ring with
       submission and completion rings of 1,024 entries, ``SQ_PROD`` written
       once with 64, records consumed as they are published, at a memory
       latency of exactly 100 cycles for reads and writes. The cycles
       from the B handshake of the ``SQ_PROD`` write to that of the record
       burst that carries the last record, divided by 64, must be at most
       250. The test prints the figure and the rounds per job.
     - GMD rate, R12, R14, R18, R20
   * - ``test_gmd8_rate_batch_1`` to ``test_gmd8_rate_batch_8``
     - The measure of ``test_gmd8_rate`` on eight more batches, each a test
       of its own so that the runner spreads them over its workers. Each
       batch is a fresh draw of 64 complex Gaussian 8x8 matrices from its
       own seed (``RATE_SEEDS``). The seeds are the eight of 1 to 120 whose
       batches need the most equalization rounds in the model (ties to the
       lower seed), so the batches are among the slowest that the draw
       gives. ``python3 dv/tests/test_gmd.py rate_seeds`` draws the 120
       batches again through the model and checks the choice. Each test prints
       the model's round count of its batch and its figure, and fails above
       250 cycles per matrix.
     - GMD rate over several draws, R12
   * - ``test_gmd8_rate_heaviest``
     - The measure of ``test_gmd8_rate`` on one more batch of 64 8x8
       matrices whose entries have independent real and imaginary parts of
       standard deviation 0.25. Of the 120 batches drawn from seeds 7001 to
       7120, it runs the one whose records need the most equalization
       rounds in the model (``HEAVY_SEED``, 236 rounds in all). The test
       fails if the records give another round count, so a change of the
       draw is seen, and above 250 cycles per matrix.
       ``python3 dv/tests/test_gmd.py heavy_seed`` draws the 120 batches
       again through the model and checks the choice.
     - GMD rate over several draws, R12
   * - ``test_gmd8_slot``
     - 546 8x8 GMD jobs measured in the same way, which must complete
       within 136,500 cycles. It runs only with ``UM_LONG=1`` because of its
       length, and is reported as skipped otherwise.
     - GMD slot, R18
   * - ``test_gmd8_rate_rho7_1`` to ``_4`` and ``test_gmd8_rate_rho9_1``
       to ``_4``
     - The measure of ``test_gmd8_rate`` on correlated channels, one batch of
       64 per test. Each input is H = L G L^H, where G has independent real
       and imaginary parts of standard deviation 0.25 and L is the lower
       Cholesky factor of the 8x8 matrix with elements rho^|i - j| (the
       exponential correlation model at both ends). An input of condition
       number above 1,000 is drawn again. The rho 0.7 batches take seeds
       7201 to 7204 and the rho 0.9 batches seeds 7301 to 7304
       (``CORRELATED_SEEDS``), in order and not chosen by their rounds. Each
       test prints the rounds per job from the records and fails above 250
       cycles per matrix.
     - GMD rate on correlated channels, R12
   * - ``test_gmd8_slot_correlated``
     - 546 correlated 8x8 GMD jobs at rho 0.9 (seed 7401), 273 on each of
       rings 0 and 1, whose submission and completion rings hold 1,024
       entries each. Both ``SQ_PROD`` writes are issued together, so the
       second is accepted as soon as the first has its B handshake. The time
       runs from that first B handshake to the B handshake of the last record
       burst of either ring, and must be at most 136,500 cycles. Memory
       latency and checks are those of ``test_gmd8_rate``. It runs only with
       ``UM_LONG=1`` and is reported as skipped otherwise.
     - GMD slot on correlated channels, R18
   * - ``test_reread_abort``
     - A rank-deficient 8x8 GMD job at the head of ring 0, with 24 jobs of
       orders 2 to 8 on ring 1. Once its first read has returned, the read
       latency is raised to 3,000 cycles until its re-read is issued, and
       ring 0 is then aborted. ``STATUS.ABORTING`` must stay set until the
       re-read's last beat, the job must end ``ST_ABORTED`` and write
       nothing, and every job of ring 1 ends ``ST_OK``. Ring 0 is then
       enabled again and runs 20 8x8 jobs.
     - R1
   * - ``test_reread_error``
     - 20 rank-deficient 8x8 GMD jobs (40 with ``UM_LONG=1``) on ring 0
       between 4x4 QRD jobs, and 24 mixed jobs on ring 1. A one-shot SLVERR
       on the first beat of each re-read is armed once the job's first read
       has returned. Each of these jobs ends ``ST_READ_ERROR`` with exactly
       one faulted burst, and every other job ends ``ST_OK``. There are
       more of them than the 16 order-8 contexts, so a context lost with
       each failed re-read would stall the ring, and 24 8x8 jobs follow on
       ring 0.
     - R1

The plans of these tests can also be run through the model alone. Run
``python3 dv/tests/test_gmd.py`` with the Python of ``build/venv`` and any of
``orders``, ``special``, ``odd``, ``odd_special``, ``mixed``, ``accuracy``,
``odd_accuracy``, ``singular``, ``singular_hardest``, ``rate`` and ``heavy`` (all of them by default, and the accuracy sets
of 300 and of 100 per order with ``UM_LONG=1``). It runs every
job of the plan through the model, applies the checks above and prints a
line for each plan.

EVD (``test_evd``)
~~~~~~~~~~~~~~~~~~

Every EVD job is compared bit for bit with the model, output region (V
scaled by S, then U) and record, ``flags`` and ``iterations`` included. For
each EVD job that ends ``ST_OK``, the bench also checks that V is real,
symmetric and zero outside its three central diagonals, that its
off-diagonal elements are zero unless ``FLAG_ITER_CAP`` is set, and that
||C - U V U^H|| / ||C|| and the unitarity error of U are at most 2^-12 with
binary32 output (2^-7 with binary16). C is the Hermitian part that the load
unit wrote, scaled back. The tests also require ``iterations`` at most
``iter_cap``, ``FLAG_ITER_CAP`` only when ``iterations`` equals the cap,
zero ``perm``, and no flag other than ``FLAG_ITER_CAP`` and
``FLAG_ZERO_LINE`` apart from the store flags. Inputs are Hermitian
(C = H H^H, or a random unitary basis around a chosen spectrum), so they
pass the screen unless a test skews them on purpose.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_orders_and_formats``
     - Covariances of every order 2 to 8, each order in binary16, binary32
       and fixed I/Q input, with both output formats and both shifts, at
       random scales over four rings, and 8 random combinations of order,
       formats, shift and a cap from 2 to 64 (32 with ``UM_LONG=1``)
     - EVD, both shifts, R7 (replay of quadrant-flipped words)
   * - ``test_special_inputs``
     - With both shifts: diag(-1, -2) in every input format with a cap of 1
       and in binary32 with a cap of 64, diag(-1, ..., -8) with a cap of 1,
       diag(3, -2, 0.5), a five-element indefinite diagonal and the 8x8
       identity, each with zero ``iterations``, no flag, U the identity and V
       equal to the input. Indefinite and negative-definite matrices of
       orders 3, 5 and 8 and two inputs with repeated eigenvalues, with
       eigenvalues within 2^-14 of SciPy's ``eigh`` (relative to the
       largest) and, for repeated eigenvalues, a deflation at the first
       decision of the model. Rank N - 1 and N - 2 covariances of every
       order, whose null eigenvalues must be at most 2^-12 of ||C|| with
       binary32 output. The zero matrix in every input format
       (``FLAG_ZERO_LINE``, zero ``iterations``, V zero, U the identity) and
       covariances with a dead antenna (``FLAG_ZERO_LINE``).
     - Deflation by magnitudes (R15), zero and rank-deficient inputs
   * - ``test_iteration_cap``
     - Two equal 4x4 tridiagonal Toeplitz blocks: with the Rayleigh shift
       and a cap of 64 in binary32 and in fixed I/Q input, ``FLAG_ITER_CAP``,
       64 ``iterations`` and a V with undeflated elements (the last
       iterate). With the Wilkinson shift in binary32 and binary16 input, no
       flag and 12 ``iterations``. With the Rayleigh shift and a cap of 5,
       the flag and 5 ``iterations``. Covariances of orders 3, 5 and 8 with a
       cap of 1 and both shifts, with the flag and one iteration.
     - Iteration cap
   * - ``test_asymmetry``
     - An 8x8 covariance on a grid of 2^-12 with its largest part in
       [1, 2), skewed in the real part or the imaginary part of one pair, or
       in the imaginary part of one diagonal element. With ``TOL.HERM_SHIFT``
       at its reset value 12, asymmetries of 2^-12 - 2^-16 and exactly
       2^-12 are accepted and 2^-12 + 2^-16 and 2^-11 end
       ``ST_NOT_HERMITIAN``. ``TOL`` is then written with ``HERM_SHIFT`` 10,
       after which 2^-11 and 2^-10 are accepted and 2^-10 + 2^-16 is
       rejected. A rejected job reads its input once and writes nothing.
     - Screening, ``TOL``
   * - ``test_mixed_modes``
     - EVD, QRD, sorted-QRD and GMD (orders 2, 4 and 8) jobs of random
       order, format and shift on four rings (16 per ring, 48 with
       ``UM_LONG=1``). At least one EVD job between input read and output
       write together with another job, and at least one output region
       written before that of an older job of its ring
     - Modes sharing the contexts, completion reordering
   * - ``test_abort_at_decision``
     - The capped Toeplitz job (64 iterations) at the head of ring 0 with
       short jobs behind it, and a mix with another capped job on ring 1.
       3,000 cycles after the job's input read, with no record of ring 0
       out and nothing stored, ring 0 is aborted. The job must end
       ``ST_ABORTED`` without writing its region, ``STATUS.ABORTING`` must
       fall, and every job of ring 1 ends as the model says. Ring 0 is then
       enabled again and runs 20 8x8 EVD jobs, more than the 16 order-8
       contexts.
     - Abort of a computing job
   * - ``test_accuracy_set``
     - Covariances C = H H^H of the matrices H of the QRD accuracy set (the
       same generator and seed), 16 of them or 300 with ``UM_LONG=1``, the
       shift alternating in pairs. At least 99% without a flag and with
       ||C - U V U^H|| / ||C|| and the unitarity error of U at most 2^-12,
       misses printed, with the worst eigenvalue error against ``eigh``
     - Accuracy requirement
   * - ``test_evd8_cycles``
     - A batch of 32 8x8 EVD jobs with the Rayleigh shift, binary32 output,
       a memory latency of 100 cycles and one doorbell, followed with
       ``UM_LONG=1`` by a batch with the Wilkinson shift. Prints cycles per
       matrix from the doorbell's B handshake to the last record's, divided
       by 32, and the iterations. The requirements give no target. At run
       seed 1 the Rayleigh batch fails above 571.0, the figure that release
       1.0 stated for it. The release gave no figure for the Wilkinson
       batch, which only prints.
     - EVD rate

The plans of these tests can also be run through the model alone. Run
``python3 dv/tests/test_evd.py`` with the Python of ``build/venv`` and any of
``orders``, ``special``, ``cap``, ``asymmetry``, ``mixed``, ``abort``,
``accuracy`` and ``cycles`` (all of them by default, and the accuracy set of
300 with ``UM_LONG=1``). It applies the checks above to the model's
outcomes and prints a line for each plan.

Rings (``test_rings``)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_weights``
     - Four rings with quota 0 and 600, 600, 600 and 1,200 jobs that
       validation rejects for their order, so that only descriptors and
       records move, with 2 cycles of memory latency. The weights start at
       0, 1, 5 and 15 and are written to 1, 0, 1 and 2 once 800 descriptors
       have been fetched. Before the first ``WEIGHT`` write, and from 360
       descriptors after the last one until the first ring has fetched its
       last descriptor, the descriptor beats of each ring must stay within
       16 w + 112 of its share w / W over every interval, with weight 0
       counting as 1. The bound holds only while no ring waits for
       completion-ring room, so the test fails if any ring came within 8
       slots of its room while backlogged. Two other arbiters run over
       windows of the same size: plain round robin, and deficit round robin
       that gives a ring of weight 0 no credit. The test fails unless each
       of them breaks the bound in at least one phase (plain round robin in
       the first, the other in the second, where weight 0 is a fifth of the
       share).
     - Weighted arbitration, weight 0, ``WEIGHT`` writes under traffic,
       share bound and completion-ring room
   * - ``test_mixed_rings``
     - Four rings with different weights and quotas, mixed orders and
       formats, long jobs ahead of short ones so that outputs are written out
       of ring order while records stay in order. Quota rule
     - Completion reordering, R4
   * - ``test_backpressure``
     - Mixed traffic on four rings with every channel of both ports paused
       with probability 0.3
     - Handshakes under backpressure
   * - ``test_ring_wrap``
     - A ring of 4 descriptors and 2 records, and a ring whose submission and
       completion rings cross a 4 KB boundary. Requires rewritten slots, a
       wrapped completion ring and a record burst ending at the wrap
     - Ring wrap, 4 KB splits
   * - ``test_abort_stale_cq_cons``
     - Ring 2 fetches 40 jobs behind a long EVD job while rings 0, 1 and 3
       run 144 jobs, software writes back the ``CQ_CONS`` of the ring's
       previous pass with every quota 0, and the ring is aborted. The write
       is refused, so ``CQ_CONS`` reads 0 and ``CNT_INDEX_ERROR`` counts it
       once. The abort ends without any further ``CQ_CONS`` write: every
       held record comes out in ring order, with the head job
       ``ST_ABORTED``, the decided jobs keeping their status and the stored
       jobs ``ST_OK``, and ``ABORT_DONE`` rises on ``irq_o`` after the last
       record's B handshake and at most 64 cycles after it. Rings 0, 1 and
       3 complete every job, and after a re-enable the ring runs four more
       jobs
     - Stale ``CQ_CONS``, abort, R1, R3

Rejections (``test_reject``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_validation``
     - Every validation class and their order of precedence, window edges at
       the base and the limit, a range past 2^40, no memory access for any
       of them
     - Validation
   * - ``test_build_modes``
     - Every reserved mode code (4 to 15) with ``ST_BAD_MODE``. EVD with
       Hermitian inputs and with a Gaussian one, and GMD of every order, each
       expected as the model gives it. This build runs every mode and order,
       so the Gaussian EVD input ends ``ST_NOT_HERMITIAN`` and every other
       job ``ST_OK``, and no job may end ``ST_UNSUPPORTED``
     - Validation rule 6, screening
   * - ``test_nonfinite``
     - NaN and infinity patterns of both float formats at the first, an
       imaginary and the last part, ``ST_NONFINITE`` with each input read
       once and no output. NaN patterns in the padding ignored. Fixed input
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
       latency of 100. Only those jobs end ``ST_READ_ERROR``. Cover point:
       jobs between their input read and their output write when the error
       arrives (aim 31 or more).
     - Read error with many contexts in flight, R1
   * - ``test_desc_error``
     - DECERR on descriptor slots 8 to 15 of one ring and SLVERR on one slot
       of another. Every descriptor of a failed burst ends
       ``ST_DESC_ERROR`` with tag 0 and no other does
     - Descriptor errors
   * - ``test_write_error``
     - Errors on a whole region, on the Q half of one and on the second burst
       of a split one. Those jobs end ``ST_WRITE_ERROR`` and every other job
       is bit-exact
     - Write errors
   * - ``test_record_error``
     - DECERR on a record burst of a ring with 8x8 jobs in flight while three
       rings run. Error state, ``ERR_INDEX``, ``ERR`` interrupt, no record
       after the error, re-enable refused while busy, other rings complete
       every job, ``CNT_REC_ERROR``. After the re-enable the indices are 0,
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
       ring runs. No fetch after the abort, at least one job ends
       ``ST_ABORTED``, ``ABORT_DONE`` and its interrupt, no aborted job writes
       output, the other ring loses nothing, re-enable
     - Abort, R1
   * - ``test_abort_reordering``
     - A capped 8x8 EVD job at the head of a ring with 16 records, and
       behind it a read error, a NaN input, a bad order and five short jobs.
       Once the short jobs have stored and the others are decided, with no
       record out, the write address channel is held and the ring aborted.
       ``ABORTING`` stays set for 1,000 cycles while no record can go out,
       the head job ends ``ST_ABORTED``, the decided jobs keep their status
       and the stored jobs end ``ST_OK``
     - R5, abort during reordering
   * - ``test_abort_error_state``
     - Abort of a ring in its error state with jobs in flight writes no
       record, ``ABORT_DONE`` is raised, ``CQ_PROD`` stays, re-enable
     - R3
   * - ``test_abort_gmd_equalization``
     - Three 8x8 GMD jobs and a QRD job on ring 0, a 7x7 and a 5x5 GMD job on
       ring 1, with QRD, sorted QRD and GMD jobs on rings 2 and 3. A first
       pass without abort times each job's input and output at the ports.
       Two repeats after a reset, which must match the first pass at the
       ports up to the abort, abort rings 0 and 1 at offsets that the
       model's group sequence and the step rules of ``doc/core.rst`` place
       in the first, a middle and the last equalization round. Jobs that
       cannot have finished end ``ST_ABORTED``, records stay in ring order,
       ``ST_OK`` outputs are bit-exact, aborted outputs are not written,
       the counters match, rings 2 and 3 lose nothing, and both rings run
       new jobs once enabled again
     - Abort, GMD equalization, R1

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
       together. No deadlock, every output bit-exact
     - R17
   * - ``test_full_cq_shared_table``
     - Every quota 0. Ring 0 has 160 2x2 jobs behind a completion ring of 4
       records that is filled and not consumed, while rings 1 to 3 run 30
       mixed QRD, sorted-QRD, EVD and GMD jobs each (orders 2 to 5). Rings 1
       to 3 complete every job while ring 0 fetches at most 4 descriptors,
       publishes 4 records and then holds no job-table entry (``BUSY`` 0). Ring 0 is then consumed and completes all
       160 in order. The completion-ring room check is on.
     - Completion-ring room with a shared table, R4, R23
   * - ``test_stale_cq_cons``
     - Ring 0 runs 24 jobs and is disabled and enabled again (indices
       cleared). While rings 1 to 3 run 20 mixed jobs each, ring 0 gets
       ``CQ_CONS`` 0x0100, which is refused: it reads back 0,
       ``CNT_INDEX_ERROR`` counts it once, and neither ``STATUS.REFUSED``
       nor ``CNT_REFUSED`` shows it. Ring 0 then runs 16 new jobs in
       order beside the other rings, every ring completes, and the counter
       does not move again.
     - Stale ``CQ_CONS``, index error, R22
   * - ``test_stale_cq_cons_shared_entries``
     - Every quota 0. Ring 0 holds all 128 job-table entries with 255
       jobs rejected for their order behind an 8x8 GMD job, and gets
       ``CQ_CONS`` 0x8000. The write is refused (``CQ_CONS`` reads 0,
       ``CNT_INDEX_ERROR`` 1), and ring 1 then completes its four jobs
       within 30,000 cycles of its doorbell. Ring 0 completes all 256
       jobs in order. After a re-enable of ring 0, with both rings
       fetching, a late write of the old ``CQ_CONS`` 0x0100 is refused and
       counted, and both rings complete within 30,000 cycles. Cover point:
       entries ring 0 holds at the refused write (aim 128).
     - Stale ``CQ_CONS`` with a shared table, index error, R22
   * - ``test_small_cq_rate``
     - 128 4x4 QRD jobs with binary32 output on one ring with a completion
       ring of 32 records, at 100 cycles of memory latency, consumed every
       few cycles. The time between the records of jobs 32 and 96, divided
       by 64, must be at least the 23 cycles per matrix that the interface
       states for a completion ring of 32 records.
     - Rate limit of a small completion ring, R21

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
       reset together. Quiet outputs, accesses in the first cycle after
       reset, reset values, then traffic on four rings again
     - R2
   * - ``test_one_cycle_reset``
     - ``rst_ni`` asserted 0.1 ns after a rising edge and released just
       after the next one, so that exactly one rising edge sees it low,
       while a write burst is half sent and reads are outstanding. A read
       and a write queued during the reset must be accepted in the first
       cycle after it, then reset values, then 40 jobs on four rings (160
       with ``UM_LONG=1``) checked bit-exact.
     - Reset of one cycle, R2
   * - ``test_power_up_stopped_clock``
     - Power-up with the clock held low from time 0 and every register at
       its random start value. ``rst_ni`` falls, stays low for 3 ns with no
       clock edge and rises while the clock is still low, and the clock
       then starts low. A read and a write queued during the reset must be
       accepted in the first cycle, then reset values, no memory traffic,
       and 12 jobs on four rings checked bit-exact, with no assertion
       failing.
     - Reset without a clock edge, R2
   * - ``test_reset_clock_stopped_irq``
     - The same power-up, then jobs on four rings with ``INT_ENABLE.CPL``
       set on rings 0 and 1, left pending so that ``irq_o`` of both is
       high. The clock is stopped low, ``rst_ni`` is low for 3 ns with no
       edge, and the clock restarts on its old grid of edges. ``irq_o``
       must be low, the accesses of the first cycle accepted, reset values
       read, and 12 further jobs complete with no assertion failing.
     - Reset without a clock edge after activity, R2
   * - ``test_reset_without_edge_mid_traffic``
     - While a write burst is half sent and reads are outstanding,
       ``rst_ni`` is low from 0.1 to 0.4 of a period after a falling edge,
       so no rising edge sees it. The bench clears its monitor and models
       at the reset. Accesses in the first cycle after it, reset values,
       and 40 jobs on four rings again, with no assertion failing.
     - Reset without a clock edge in traffic, R2

The compiled build tests ``disable iff`` only at clock edges, where the
standard ends an attempt as soon as the condition holds. After a reset
without a clock edge it therefore disables an assertion only if the
disable condition still holds at the first edge after the reset, and an
attempt that began before the reset is otherwise kept. The event-driven
simulator ends such an attempt at the reset. ``test_reset_without_edge_mid_traffic``
therefore passes on the compiled build only if the disable condition of
every assertion with a multi-cycle sequence or ``|=>`` still holds at the
first clock edge after the reset.

From a random two-state start, both simulators give ``$past`` at the first
clock edge of a run the value after the reset, not the start value. An
assertion that looks back across the power-up reset therefore fails
``test_power_up_stopped_clock`` only in a run from X (``RANDOM_START=0``),
where that value is unknown. ``test_reset_clock_stopped_irq`` resets after
activity, so it finds such an assertion in every mode.

Corner cases (``test_corners``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_failures_in_flight``
     - 40 jobs each on rings 0 and 2 with 600 cycles of write latency, so
       that several record bursts of a ring wait for their B responses.
       Every record burst of ring 2 from record 12 on returns SLVERR. At
       least one failed burst must come behind the first failure, on a ring
       already in its error state, and ring 0 must finish bit-exact
     - Record write errors in flight
   * - ``test_abort_in_check``
     - Twelve 8x8 EVD jobs on ring 0, aborted once three inputs have been
       read and later ones still wait for the Hermitian check. ``ABORT_DONE``
       must rise, at least one job must end ``ST_ABORTED``, and every record
       must match the model
     - Abort during the Hermitian check

Ring index wrap (``test_wrap``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_index_wrap``
     - 66,560 jobs on ring 0 (1,024 descriptors, 256 records) and 69,632 on
       ring 1 (512 descriptors, 128 records) at 2 cycles of memory latency,
       so that all four indices of both rings pass the 16-bit wrap, each
       while the other ring has jobs pending. Nine order-2 QRD, sorted-QRD,
       EVD and GMD jobs of ring 0 and five of ring 1 around the wrap are
       checked against the model, and every other job is rejected with one
       of five statuses and a tag of its own. ``SQ_PROD`` steps across the wrap
       (65533, 65535, 0, 1, 6) with no fetch beyond it, and a full
       completion ring is held across the wrap and refilled by ``CQ_CONS``
       writes of 65535, 0 and 3. Every record's index is its number modulo
       2^16, every record read meets the validity rule, the occupancy never
       exceeds the ring's size, and the coalesced CPL interrupt
       (``COAL_COUNT`` 100 and 48) rises 6 cycles after each predicted
       record burst's B response
     - Index wrap at the top level

Rate (``test_rate``)
~~~~~~~~~~~~~~~~~~~~

The rate and cycle tests of every mode (``test_qrd4_rate``,
``test_sqrd.test_cycles``, ``test_sqrd4_rate``, the GMD rate tests and
``test_evd8_cycles``) give each batch to its ring with one ``SQ_PROD``
write and fail if that write does not carry the whole batch. They take the
start from the B handshake of that write as the monitor saw it. They fail
if a read was answered sooner than the memory latency, if the memory runs
with no further delay and no read was answered at exactly the latency, or
if a record burst of the ring got its B after the one that completes the
batch. A figure is compared with one that release 1.0 stated at the number
of decimals that the release gave.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_qrd4_rate``
     - 256 4x4 QRD jobs with binary32 Q and R on one ring, one doorbell, the
       memory at 100 cycles of latency with no further delay. The time
       between the records of jobs 64 and 192 (the B handshakes of the
       record bursts that carry them), divided by 128, must be at most 12.
       At run seeds 1 to 4 it must also be at most the figure that release
       1.0 stated for that seed: 11.59, 11.53, 11.36 and 11.43. Also prints
       the time from the doorbell's B handshake to the last record, divided
       by 256.
     - R9, R11, R21, rate target
   * - ``test_record_rate``
     - 512 jobs with order 9 on one ring, so that only descriptors and
       records move, at 100 cycles of read and write latency. The time
       between the records of jobs 64 and 448, divided by 384, must be at
       most 12 cycles per record. Also prints the descriptor arrival rate
       over the same jobs and the most record bursts in flight at once.
     - Record throughput

Host side (``test_host``)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_wrr_shares``
     - Four rings with weights 1, 2, 3 and 4 and quota 0, backlogged with
       200, 320, 440 and 560 2x2 QRD jobs from one doorbell each, and
       completion rings of 1,024 records. From the doorbells until the first
       ring has fetched its last descriptor, the descriptor beats of each
       ring must stay within 16 w + 112 of its share w / 10 of all
       descriptor beats, over every interval. The bound holds only while no
       ring waits for completion-ring room, so the test also fails if a ring
       came within 8 slots of its room in that period. Prints each ring's
       share of the records published in the same period, after the first
       64
     - Weighted arbitration, share bound and completion-ring room, R23
   * - ``test_quota_under_traffic``
     - Four rings with quota 32 each and 140 4x4 and 8x8 QRD jobs each.
       Every 500 cycles a ``QUOTA`` write lowers or raises one ring,
       moves a ring to the shared entries or back, or would take the sum
       past 128. ``QUOTA``, ``QUOTA_SUM``, ``STATUS.REFUSED`` and
       ``CNT_REFUSED`` are read after every write, and the three refused
       writes must keep the old value. Every job completes once and in
       ring order. At each descriptor AR, the descriptors issued less the
       records published must not exceed the ring's quota (the larger of
       the old and new value for 34 cycles after a change), must not
       exceed 128 in total, and a ring with quota 0 must leave the sum of
       max(held, quota) over the rings at or below 128
     - Quotas, R4

Random regression (``test_random``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test runs one seed in two phases. Every seed draws the memory (read
and write latency of 2, 20, 60 or 100 cycles, answers in order or out of
order across IDs with a further delay of up to 0, 8, 32 or 64 cycles) and,
for each phase, four rings: submission and completion rings of 2 to 128
entries, weights 0 to 15, quotas that are all 0 or random up to 48 with a
sum of at most 128, and some rings at high addresses. Jobs draw their mode,
order (small orders more often), input and output format, shift, iteration
cap (1 to 64, at most 6 for EVD of order 6 to 8 outside ``UM_LONG=1``) and
reserved descriptor bits at random, and some areas cross a 4 KB boundary.
About a third of them are special: a zero row, column or matrix, rank
deficiency, NaN or infinity, asymmetry of 2^-8 to 2^-16 of the largest part
(EVD), a bad order, mode, format or iteration cap, a misaligned address, a
buffer outside the window, or SLVERR or DECERR on one beat of the input read
or the output write. Expected values come from the model.

Each phase draws its own events: backpressure of 0 to 0.5 on the memory
port or on both ports, changed three times, completion rings left
unconsumed for 300 to 1,500 cycles, an abort of one ring (enabled again
once ``ABORTING`` and ``BUSY`` fall), a one-shot SLVERR or DECERR on a
record burst of one ring (error state, checked and enabled again once
idle), and a one-shot error on a descriptor slot. The first phase ends
with a reset of one to three rising edges, asserted at a random point of a
cycle once part of its records are out (waiting up to 2,000 cycles for
reads and writes in flight, and for either after 1,000), and with a read and a write in the first cycle after it.
Records and outputs published before the reset are checked at that point.
The second phase runs new rings and jobs to the end, and every check of the
bench is made, the completion-ring room and quota rules included.

A second random stream of each seed draws, without changing its rings, jobs
and events, the ``TOL`` fields of each phase, one coalescing setting of each
kind for the four rings (count alone, timer alone, both and neither), two
``QUOTA`` and two ``WEIGHT`` writes under traffic in each phase, and SLVERR or
DECERR on the re-reads of GMD jobs that may fall back, armed once the job's
first read has returned. The bench checks that no ``irq_o`` rise comes
without a published record burst, that the count and timer rules hold, and
that every record burst is signalled within ``COAL_TIMER`` plus 53 cycles
(see ``dv/README.rst``). After the reset, four jobs of known outcome run on
rings that no event strikes: EVD inputs exactly at and just beyond the
asymmetry tolerance, a rank-deficient GMD job whose re-read fails and a GMD
job with a zero line, which must not read its input again.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``test_seed_1101``, ``test_seed_1102``, ``test_seed_1103``
     - One seed each, 4 random jobs per ring before the reset and 4 after
       it (16 each with ``UM_LONG=1``). The three seeds share the 28 pairs of
       mode and order between them, each pair running as a plain job after
       the reset, so that every mode of every order completes, and share
       the 14 special kinds in the same way, one job of each (order 2 to
       4), and run the four jobs of known outcome.
     - Invariants of the requirements under random traffic, R1 to R5
   * - ``test_long_seed_2101`` to ``test_long_seed_2104``
     - Four more seeds, each with all 28 pairs and all 14 special kinds
       after the reset, run only with ``UM_LONG=1`` and skipped otherwise
     - The same, longer

A seed that fails is kept as a directed test under its own name, and is
listed in ``dv/known_issues.txt`` while the fault is open.

Memory order (every module)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - What it exercises
     - Covers
   * - Answers out of order (default)
     - Every top-level test runs with the memory model answering bursts of
       different IDs in a random order drawn from the test's seed, R beats
       of different IDs interleaved and each burst delayed by up to 32
       further cycles. ``test_rate`` keeps the order random but adds no
       delay. The model prints how many bursts passed older ones and how
       many R beats were interleaved in the tests that log it
       (``test_rate``, ``test_host``)
     - AXI4 ordering across IDs

Assertions
~~~~~~~~~~

Every module checks its handshakes and invariants with the macros of
``rtl/um_assert.svh`` (``UM_ASSERT``, ``UM_ASSERT_KNOWN`` and ``UM_COVER``).
Each is clocked by ``clk_i``, disabled while the module's ``rst_ni`` is low,
and left out of synthesis. Inside ``um_mdp`` that input is the reset stage
of ``um_regs`` for every unit but ``um_regs``, so their assertions start one
edge later than those of ``um_regs``.

Because ``rst_ni`` is asynchronous, a reset can begin and end between two
rising edges, for example at power-up with the clock stopped. At the edge
after such a reset, ``$past``, ``$rose``, ``$fell`` and ``$stable`` still
see the values sampled before it, and a simulator that tests
``disable iff`` only at clock edges keeps the ``|=>`` and ``##N`` attempts
that began before it. A module whose assertions look back therefore places
``UM_ASSERT_EDGES(depth)``, with ``depth`` its deepest look-back. It
declares ``since_reset_q``, whose bit n is set by the n-th rising edge after
a reset. An assertion that looks n edges back starts only where
``since_reset_q[n]`` is set, and a consequent checked n edges after the
attempt began is written ``!since_reset_q[n] || expr``, which also holds
when a reset came in between. You must guard a new assertion that looks back
in the same way. Only the first n edges after a reset go unchecked.

``unit/um_regs`` pulses the reset for 3 ns with no rising edge inside it
at power-up with the clock stopped and again in mid-traffic, and
``unit/um_alloc``, ``unit/um_jobq`` and ``unit/um_seq`` do so in
mid-traffic. ``unit/um_regs`` also checks ``core_rst_no``, the reset of the
other units. It must be low in each reset, with or without a clock edge,
still low after ``rst_ni`` rises and before the next edge, and high after
that edge (see ``doc/implementation.rst``, Reset stage).

Unit testbenches
~~~~~~~~~~~~~~~~

The unit testbenches below check EVD and the step expansion below the top
level. They run from ``make test`` as ``unit/NAME``.

.. list-table::
   :header-rows: 1

   * - Testbench
     - What it checks
   * - ``unit/um_evd``
     - Jobs of every order 2 to 8 written from the model
       (``dv/unit/um_evd/make_cases.py``) replay their value writes on the
       writeback data bus, with noise and jobs of other modes on the same
       bus. Every window answer (payload, ``done``, flags and
       ``iterations``) is compared with the model and must leave eight
       cycles after the request or nine after the marked step, later only
       behind another context. Requests come before and after the marked
       step, jobs are dropped and restarted while a decision is inside the
       unit, and resets arrive in mid-traffic. In idle cycles a start is
       offered with the ready low, or the ready is raised alone, mostly on
       the context of a running job, which must go on unharmed. Each
       deflation shift runs as its own phase.
   * - ``unit/um_seq_evd``
     - The EVD sequence against the model, group by group and through the
       sequencer, the context memory, ``um_evd`` and both PE arrays, as
       described in the EVD sequence section of ``doc/core.rst``
   * - ``um_seq_expand_direct`` in ``unit/um_seq``
     - The Expansion phase of the sequencer testbench. The groups of one
       job of every mode and order pass through a second ``um_seq_issue``
       and ``um_seq_write``, and every field of both halves is compared with
       an expansion written lane by lane from the group descriptions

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
   * - ``descriptors_ahead_of_cq_cons``
     - Most descriptors fetched past the last ``CQ_CONS`` written, where the
       room check is on
   * - ``cq_cons_refused``, ``entries_held_at_refused_cq_cons``
     - ``CQ_CONS`` writes that the bench expects the block to refuse, and
       the most job-table entries their ring held at such a write
   * - ``random_kind_KIND``, ``random_mode_M_order_N``
     - Jobs drawn by the random regression, by special kind and by mode
       and order, before and after the reset
   * - ``random_abort``, ``random_record_error``, ``random_cq_held``
     - Ring aborts, record errors recovered by a re-enable, and steps in
       which a completion ring was left unconsumed
   * - ``random_reset_in_traffic``, ``random_reads_at_reset``,
       ``random_writes_at_reset``
     - A reset with jobs not yet complete, and the bursts outstanding then
   * - ``sqrd_first_pivot_C``
     - Sorted-QRD jobs whose first pivot is original column C
   * - ``sqrd_perm_moved_nN``
     - Sorted-QRD jobs of order N whose permutation is not the identity
   * - ``sqrd_copy``, ``sqrd_negated``, ``sqrd_times_i``,
       ``sqrd_three_copies``, ``sqrd_unit_columns``, ``sqrd_equal_norms``
     - Sorted-QRD jobs with equal column norms, by kind
   * - ``sqrd_zero_column``, ``sqrd_zero_columns``, ``sqrd_zero_row``,
       ``sqrd_zero_matrix``, ``sqrd_rank``
     - Sorted-QRD jobs with zero lines or rank deficiency
   * - ``sqrd_qrd_pairs_in_flight``
     - Pairs of a QRD and a sorted-QRD job between input read and output
       write at the same time
   * - ``sqrd_abort_computing_aborted``, ``sqrd_abort_computing_stored``
     - Jobs of an aborted ring that were computing at the abort and ended
       ``ST_ABORTED``, or were stored and ended ``ST_OK``
   * - ``sqrd_abort_stored_ok``, ``sqrd_abort_late_load_aborted``,
       ``sqrd_abort_unloaded_aborted``
     - Jobs of an aborted ring whose output had started before the abort,
       whose input read ended after it, or whose input was never read
   * - ``sqrd_computing_at_reset``
     - Sorted-QRD jobs computing when reset was asserted
   * - ``evd_order_N``, ``evd_rayleigh``, ``evd_wilkinson``
     - EVD jobs that ended ``ST_OK``, by order and by shift
   * - ``evd_iter_cap``, ``evd_zero_iterations``
     - EVD jobs that reached their cap, and those that needed no iteration
   * - ``evd_capped``, ``evd_deflated``
     - EVD jobs whose factors the bench checked, with and without
       undeflated elements
   * - ``evd_other_pairs_in_flight``
     - Pairs of an EVD job and a job of another mode between input read and
       output write at the same time
   * - ``evd_aborted_computing``
     - An EVD job aborted while it computed, which ended ``ST_ABORTED``
   * - ``sqrd_in_flight_at_read_error``
     - Jobs between input read and output write when the input read of a
       sorted-QRD job failed (aim 31 or more)
   * - ``gmd_order_N``
     - GMD jobs of order N that ended ``ST_OK`` after equalization
   * - ``gmd_rank_fallback_nN``, ``gmd_zero_line``
     - GMD jobs of order N that failed the rank test, and jobs sent to the
       sorted QRD by a zero row or column
   * - ``gmd_exact_singular_nN``
     - Exactly singular GMD inputs of order N that took the fallback
   * - ``reset_without_clock_edge``
     - A reset in which no rising clock edge saw ``rst_ni`` low
   * - ``gmd_round_cap_nN`` (N = 2, 3, 4, 5, 7), ``gmd_last_round``,
       ``gmd_zero_iterations``
     - GMD jobs that ended with ``FLAG_ROUND_CAP``, jobs that ended after
       round 2N without the flag, and jobs that needed no round
   * - ``gmd_odd_lone_first``, ``gmd_odd_lone_last``
     - Odd-order diagonal inputs with the outlier first or last
   * - ``gmd_beside_other_modes``
     - Pairs of a GMD job and a job of another mode between input read and
       output write at the same time
   * - ``gmd_overtaken_nN`` (N = 3, 5, 6, 7)
     - GMD jobs whose output a younger job of their ring wrote first
   * - ``gmd_aborted_at_reread``, ``gmd_reread_error``
     - A fallback job aborted with its re-read outstanding, which ended
       ``ST_ABORTED``, and jobs whose re-read failed and ended
       ``ST_READ_ERROR``
   * - ``gmd_aborted_in_equalization``
     - A GMD job that ended ``ST_ABORTED`` after its first equalization
       group had surely issued

Results
-------

CI (``bash .ci/run`` in a clean clone with an empty ``HOME``) runs every
top-level and unit test with seed 1 from a random start. ``make test`` in
the 6-core ``.ci/run`` of commit ``9c7c6dc`` gave 129 passed, none failed,
and 6 skipped by the tests themselves because they run only with
``UM_LONG=1``.
``dv/README.rst`` gives the time of each CI step.

.. list-table::
   :header-rows: 1

   * - Module
     - Tests
     - Result
   * - ``test_regs``
     - 7
     - pass
   * - ``test_counters``
     - 2
     - pass
   * - ``test_qrd``
     - 3
     - pass
   * - ``test_sqrd``
     - 6
     - pass
   * - ``test_sqrd_robust``
     - 5
     - pass
   * - ``test_evd``
     - 8
     - pass
   * - ``test_gmd``
     - 32
     - 30 pass, ``test_gmd8_slot`` and ``test_gmd8_slot_correlated`` skipped
       without ``UM_LONG=1``
   * - ``test_rings``
     - 5
     - pass
   * - ``test_reject``
     - 3
     - pass
   * - ``test_errors``
     - 5
     - pass
   * - ``test_abort``
     - 4
     - pass
   * - ``test_corners``
     - 2
     - pass
   * - ``test_wrap``
     - 1
     - pass
   * - ``test_flow``
     - 6
     - pass
   * - ``test_reset``
     - 6
     - pass
   * - ``test_rate``
     - 2
     - pass
   * - ``test_host``
     - 2
     - pass
   * - ``test_random``
     - 7
     - 3 pass, the four long seeds skipped without ``UM_LONG=1``
   * - Unit testbenches (``um_regs``, ``um_jobq``, ``um_alloc``, ``um_seq``,
       ``um_seq_pack``, ``um_seq_evd``, ``um_evd``, ``um_gmd``, ``um_st``)
       and cocotb unit tests (6 of ``um_ld``, 14 of ``um_pe``)
     - 29
     - pass

The figures below come from the same run of commit ``9c7c6dc`` at run
seed 1. Run seed 2 was measured for the GMD rate batches on commit
``f7a5b48``, whose RTL is the same (see the README).

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Measured
     - Target
   * - 4x4 QRD, binary32 Q and R, records 64 to 192 over 128
     - ``test_qrd4_rate``
     - 11.32 cycles per matrix
     - at most 12
   * - The same, doorbell to last record over 256
     - ``test_qrd4_rate``
     - 14.45 cycles per matrix
     - none
   * - Records from one ring, records 64 to 448 over 384
     - ``test_record_rate``
     - 7.00 cycles per record
     - at most 12
   * - 8x8 GMD, Q, R and P in binary32, 64 jobs, ``SQ_PROD`` write to the
       last record
     - ``test_gmd8_rate``
     - 216.7 cycles per matrix
     - at most 250
   * - The same on the eight batches of seeds 1 to 120 that need the most
       rounds
     - ``test_gmd8_rate_batch_1`` to ``_8``
     - 220.5, 225.2, 226.3, 221.8, 221.6, 225.9, 222.8 and 224.1 cycles per
       matrix
     - at most 250
   * - The same on the heaviest batch of deviation 0.25 (seed 7095)
     - ``test_gmd8_rate_heaviest``
     - 226.5 cycles per matrix
     - at most 250
   * - The same on four correlated batches at rho 0.7 (seeds 7201 to 7204)
     - ``test_gmd8_rate_rho7_1`` to ``_4``
     - 236.8, 236.4, 234.5 and 237.6 cycles per matrix
     - at most 250
   * - The same on four correlated batches at rho 0.9 (seeds 7301 to 7304)
     - ``test_gmd8_rate_rho9_1`` to ``_4``
     - 247.7, 246.2, 244.7 and 246.5 cycles per matrix
     - at most 250
   * - 4x4 sorted QRD, binary32 in and out, ``SQ_PROD`` write to the last
       record
     - ``test_sqrd4_rate``
     - 25.29 cycles per matrix
     - at most 26.46 (release 1.0)
   * - 4x4 and 8x8 sorted QRD, doorbell to last record
     - ``test_sqrd.test_cycles``
     - 25.75 and 136.06 cycles per matrix
     - at most 26.46 and 141.34 (release 1.0)
   * - 8x8 EVD, Rayleigh shift, V and U in binary32, 32 jobs, doorbell to last record
     - ``test_evd8_cycles``
     - 539.6 cycles per matrix
     - at most 571.0 (release 1.0)
   * - Descriptor drift from the weighted share, ring 3 (weight 4)
     - ``test_wrr_shares``
     - 24.6 descriptors
     - at most 176
   * - Jobs between input read and output write at a read error
     - ``test_read_error_in_flight``
     - 30 to 37 at the three read errors
     - 31 or more at one of them
   * - 4x4 QRD behind a completion ring of 32 records, records 32 to 96
       over 64
     - ``test_small_cq_rate``
     - 25.14 cycles per matrix
     - at least 23 (the interface's limit for 32 records)
   * - Output bursts started while the write data channel was stalled
     - ``test_store_stall``
     - 3
     - 3 or more

The 546-job GMD batches (``UM_LONG=1``) took 108,262 cycles
(``test_gmd8_slot``) and 124,647 cycles (``test_gmd8_slot_correlated``)
against 136,500 on commit ``f7a5b48``, and ``test_gmd8_slot`` 124,569 cycles
on commit ``efa7b23``, in 20 minutes on the compiled build on one core. ``test_gmd8_rate`` gave 247.6 and 249.2 cycles per matrix
at seeds 2 and 3 on the same commit, and the same on ``cf07a39``. The three
CI seeds of ``test_random`` passed on the design with the completion-ring
room rule, with the room and quota checks on, in 174 to 216
s each (one simulation beside another on a loaded machine). Two earlier
runs of the same seeds, with other job draws and the room check off on the
design without the rule, passed as well. One run of seed 1103 failed in
the bench itself, because backpressure on the register port delayed the
accesses after the reset, and the bench now frees the port before it
resets. No failure pointed at the design.

The accuracy sets of 300 matrices, the odd-order GMD set and the four long
seeds of ``test_random`` were run at the top level with ``UM_LONG=1`` on
commit ``41b3a46``, on the compiled build, six at a time::

   UM_LONG=1 TEST_TIMEOUT=7200 python3 dv/run_tests.py tests/test_qrd.test_accuracy_set \
      tests/test_sqrd.test_accuracy_set tests/test_gmd.test_accuracy_set \
      tests/test_evd.test_accuracy_set tests/test_gmd.test_odd_accuracy \
      tests/test_random.test_long_seed_2101 ... tests/test_random.test_long_seed_2104 --jobs 6

All nine passed, and the factors were compared bit for bit with the model in
every run. They were run again on commit ``a028aad``, whose RTL differs in
the used count of the completion ring only, two at a time, together with
``tests/test_gmd.test_gmd8_slot``. All ten passed with the same figures as
below, and the slot took 124,569 cycles again. The wall times of that run,
at a load average of 14 to 17, were 373 s (QRD), 505 s (sorted QRD), 895 s
(GMD), 1,047 s (EVD), 395 s (odd-order GMD), 107 to 180 s for the long
seeds and 1,840 s for the slot. The five accuracy sets and the slot ran again on
commit ``2caf5f2``, with the narrowed crossbars of ``um_ctx`` and the shared
modules, six at a time on six cores, and gave the same figures and the
same 124,569 cycles (146 s for QRD to 676 s for the slot). The long seeds
ran on ``a1f797a`` with the widened draws.

.. list-table::
   :header-rows: 1

   * - Test
     - Within the bounds
     - Worst errors
     - Wall time
   * - ``test_qrd.test_accuracy_set``
     - 300 of 300
     - reconstruction 2^-17.48, unitarity 2^-16.80
     - 240 s
   * - ``test_sqrd.test_accuracy_set``
     - 300 of 300
     - reconstruction 2^-17.55, unitarity 2^-17.00
     - 365 s
   * - ``test_gmd.test_accuracy_set``
     - 300 of 300
     - reconstruction 2^-16.96, unitarity 2^-16.74, diagonal 2^-12.44
       (relative, against the geometric mean of SciPy's singular values)
     - 830 s
   * - ``test_evd.test_accuracy_set``
     - 300 of 300
     - reconstruction 2^-16.01, unitarity 2^-16.16, eigenvalues 2^-16.88 of
       the largest against ``eigh``
     - 971 s
   * - ``test_gmd.test_odd_accuracy``
     - 100 of 100 at each odd order
     - worst diagonal 2^-13.75
     - 420 s
   * - ``test_random.test_long_seed_2101`` to ``2104``
     - pass
     - every output and record bit-exact
     - 71 to 133 s each, on commit ``a1f797a`` with the widened draws

Checks not yet run
------------------

- ``test_gmd8_slot`` and ``test_gmd8_slot_correlated`` run only with
  ``UM_LONG=1``, which CI does not set, because of their length (508 s and
  582 s of wall time on commit ``f7a5b48``, where both passed).
- The accuracy sets of 300 matrices (QRD, sorted QRD, GMD and EVD) and the
  odd-order GMD set of 100 matrices per order run only with ``UM_LONG=1``.
  The default run takes 16 of the 300, and 8 per order of the odd-order set.
- The synthesized netlist of the whole design has run only the netlist
  tests (``make gate-test``: the reset from unknown values, and the short
  job list on the compiled build), not these tests. The netlist of each
  unit, inside the RTL of ``um_mdp``, passed the netlist tests in both
  modes (``make gate-test GATE_UNIT=<unit>``, see
  ``doc/implementation.rst``).
- The random regression writes ``TOL`` and the coalescing registers only
  before the first doorbell of each phase, never with jobs in flight. With
  the timer off it checks only that no CPL rises before enough records were
  published, not the exact record at which the count is reached, and it
  allows 48 cycles beyond the earliest publication of a record, because the
  interface gives no latest time. A record whose window opens while
  ``irq_o`` is still high from an earlier event counts as signalled, because
  the sticky ``CPL`` bit hides the new event. It does not measure the
  arbitration share after its ``WEIGHT`` writes. Jobs in flight at its reset
  are checked only through the bursts they issued, and the CI seeds complete
  about 30 jobs each after the reset.
- The completion-ring room check takes the last ``CQ_CONS`` that the bench
  wrote, which can be one consumer step newer than the register at the
  descriptor's AR handshake, so it is looser than the interface's rule by
  that step. The check that no ring waits for room in the share tests is
  made at every descriptor AR and ``CQ_CONS`` write with a margin of one
  burst, and fails the test rather than passing it when a ring comes near.
- The misses of ``make coverage`` were last classified line by line on the
  design before the register-file macros (see Coverage).
- Reset of one clock domain alone does not apply, because the block has one
  clock and one reset.

Coverage
--------

``make coverage`` builds ``um_mdp`` in Verilator with line, branch and
cover-property counters and runs every test of ``dv/tests/`` against that
build with seed 1, ``JOBS`` at a time. It leaves out the rate batches that
repeat the 8x8 GMD jobs of ``test_gmd8_rate`` with other data
(``test_gmd8_rate_batch_1`` to ``_8``, ``test_gmd8_rate_heaviest`` and
``test_gmd8_rate_rho7_1`` to ``test_gmd8_rate_rho9_4``, ``COVERAGE_LEFT_OUT``
in ``dv/coverage.py``) unless you name them, so that CI stays within its
time limit on 2 cores. ``make test`` runs them. Only the top-level ports are
public in this build, because the tests reach nothing below them. The
instances of one source line or branch arm count as one point, which is hit
when any instance is, and a line is hit when a block or branch arm holding
it ran. ``make coverage`` fails unless all of these are met:

- 90% of the lines and 90% of the branch arms of ``rtl/`` are hit;
- every cover property of the RTL is hit;
- every plan point (``PLAN_POINTS`` and ``PLAN_MAXIMA`` in
  ``dv/coverage.py``) is reported in the test logs, with
  ``contexts_in_flight_at_read_error`` and ``sqrd_in_flight_at_read_error``
  at 31 or more. The plan points are the points of the table above except
  ``descriptors_ahead_of_cq_cons``, the two ``CQ_CONS`` refusal points and
  the ``random_`` points, which are printed but not required;
- every test passes or is listed in ``dv/known_issues.txt``.

The status points take every status except ``ST_UNSUPPORTED``. This build
runs every mode and order, so validation never reports that status and it
is not a plan point. You find the points not hit in
``build/coverage/missed.txt`` and the annotated sources in
``build/coverage/annotated/``.

Exclusions and tool limits
~~~~~~~~~~~~~~~~~~~~~~~~~~

Lines inside ``ifndef SYNTHESIS`` blocks are excluded (360 points on commit
``95f12c4``), because
they are checker logic that feeds an assertion, is not synthesized, and
takes its error branch only when the design is wrong. The other exclusions
are listed in ``EXCLUSIONS`` of ``dv/coverage.py``, each with its reason,
and ``make coverage`` prints the number of points each one removed. An
exclusion that matches no line fails the run.

.. list-table:: Exclusions besides checker logic
   :header-rows: 1

   * - Source
     - Points
     - Reason
   * - ``um_pe_csa_tree.sv`` (``rows_after``, ``level_count``),
       ``um_pe_gain.sv`` (``base_row``)
     - 24
     - Constant functions called only for parameters, which run at
       elaboration and are never counted
   * - ``um_ld_ctl.sv``, ``um_ld_herm.sv``
     - 4
     - Default arms of state cases that name every value of the state
   * - ``um_ld_ctl.sv`` (start held)
     - 1
     - The sequencer always takes a context start, because a claimed context
       comes from a free that it sends after setting the context idle
   * - ``um_jobq_rec.sv`` (record request held)
     - 1
     - The collector starts only while its burst FIFO has room, and the
       store unit releases each burst no later than that FIFO
   * - ``um_pe_rot_stage.sv`` (short angle add arm)
     - 1
     - Built only in the basis PE, which ties the angle direction low
   * - ``um_pe_basis.sv`` (mirrored replay)
     - 1
     - Every step generator gives a basis lane a lock source, so no stored
       direction is replayed
   * - ``um_pe_hexp.sv``, ``um_gmd_fix.sv``, ``um_pe_norm.sv`` (saturation)
     - 7
     - Operands of 2^9 or more and results of 2^128 or more do not occur,
       because the load unit scales each matrix below 2 and the rank test
       bounds the spread of the GMD diagonal

The reasons of the last five rows are argued from the design and are not
proved. The saturation row rests on the value bounds given in its reason.

Two limits of Verilator 5.052 shape the figures. It writes no point for a
function declared in a package, so the functions of the ``*_pkg.sv`` files
(about 1,800 lines, most of them the sequencer's step generators in
``um_step_pkg.sv``, ``um_step_desc_pkg.sv`` and ``um_seq_*_pkg.sv``) are not
in the table and are unmeasured. These tests check what the generators
produce:

- ``unit/um_seq`` compares the group sequence of its QRD, sorted-QRD and
  GMD contexts (GMD of orders 2, 4 and 8) with the reference model, and its
  ``um_seq_expand_direct`` compares both halves of the step expansion with
  one written lane by lane from the group descriptions;
- ``unit/um_seq_evd`` runs the EVD sequence through the sequencer, the
  context memory, ``um_evd`` and both PE arrays against the model;
- ``unit/um_seq_pack`` checks the step packer;
- the top-level tests of each mode (``test_qrd``, ``test_sqrd``,
  ``test_gmd`` and ``test_evd``) compare every output region byte for byte
  with the bit-exact model.

Line coverage of the generators themselves is therefore not known. It also counts zero for a branch arm or case item of a
function that ends in ``return``, even when that arm runs. A small example
in which every arm of such functions ran showed both. These arms stay in
the figures as misses.

Measured coverage
~~~~~~~~~~~~~~~~~

The table gives the figures of ``make coverage JOBS=3`` on commit
``95f12c4`` (18 min 40 s wall, of which 303 s for the build). Every test
passed, and every plan point was hit. Both goals are met. The run failed
only on a cover property of ``um_ctx_fwd.sv`` that no top-level test can
reach, which has since left the RTL (see Cover points reached).

.. list-table:: Line and branch coverage from ``make coverage``, commit ``95f12c4``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``um_regs``
     - 358 of 361 (99.2%)
     - 103 of 106 (97.2%)
   * - ``um_jobq``
     - 836 of 842 (99.3%)
     - 194 of 197 (98.5%)
   * - ``um_alloc``
     - 77 of 77 (100.0%)
     - 30 of 30 (100.0%)
   * - ``um_ld``
     - 1,087 of 1,089 (99.8%)
     - 306 of 307 (99.7%)
   * - ``um_st``
     - 541 of 541 (100.0%)
     - 176 of 176 (100.0%)
   * - ``um_ctx``
     - 214 of 214 (100.0%)
     - 22 of 22 (100.0%)
   * - ``um_pe``
     - 457 of 463 (98.7%)
     - 126 of 126 (100.0%)
   * - ``um_seq``
     - 980 of 990 (99.0%)
     - 168 of 170 (98.8%)
   * - ``um_evd``
     - 147 of 147 (100.0%)
     - 46 of 46 (100.0%)
   * - ``um_gmd``
     - 279 of 283 (98.6%)
     - 95 of 95 (100.0%)
   * - FIFO and RAM wrappers
     - 48 of 48 (100.0%)
     - 28 of 28 (100.0%)
   * - ``um_mdp``
     - 9 of 9 (100.0%)
     - 2 of 2 (100.0%)
   * - Total
     - 5,033 of 5,064 (99.4%)
     - 1,296 of 1,305 (99.3%)

Misses
~~~~~~

The run on ``95f12c4`` missed 31 lines and 9 branch arms, which are listed
in ``build/coverage/missed.txt``. They were not classified again on that
commit. The classification below is that of the run on ``3d8c49b``.

Of the 42 lines and 12 branch arms missed, 31 lines and 6 arms are function
arms that end in ``return``, which Verilator does not count even when they
run. They are in ``pick_operand`` (``um_ctx``), ``merge`` and
``float_greater`` (``um_gmd``), ``place`` (``um_ld_herm``), ``gain_coef``
(``um_pe_value``), ``rr_pick`` (``um_seq``), ``src_in_mem``
(``um_seq_issue``), ``dest_in_mem`` (``um_seq_write``), ``least``
(``um_seq_pivot``) and the ring check of ``um_jobq_check``. Whether each of
them runs is argued, not measured. ``rr_pick`` runs on every context pick
and ``place`` on every EVD load of order 4 or less. No step generator
produces the ``SRC_ONE`` operand of ``pick_operand``, so that arm may be
unreachable.

The remaining 11 lines and 6 arms are logic that the top-level tests do not
reach. Each is reached by a unit testbench.

.. list-table:: Logic not reached by the top-level tests
   :header-rows: 1

   * - Unit
     - Source
     - Logic
     - Reached by
   * - ``um_jobq``
     - ``um_jobq_rec.sv`` 302 to 305, 361 to 364
     - Abandoning a record collection when a record burst of the same ring
       fails, and clearing its in-record bits
     - ``unit/um_jobq``, phase "record burst failing during a collection".
       One coverage run of the top-level tests hit it, the next did not,
       because it depends on cycle timing
   * - ``um_regs``
     - ``um_regs.sv`` 265, 274, 275, ``um_regs_ring.sv`` 353, 379
     - Saturation of an event counter, of the pending record count and of
       the coalescing timer, which takes 2^16 to 2^32 events
     - ``unit/um_regs``, ``test_limits``, which loads the counters near
       their limits

Cover points reached
~~~~~~~~~~~~~~~~~~~~

The run on ``95f12c4`` hit 12 of the 13 cover properties of the RTL then:
``WriteSameCycle`` (15,459 times), ``WriteAddressFirst`` (33),
``WriteDataFirst`` (17), ``EnableRefused`` (2), ``QuotaRefused`` (6),
``CqConsRefused`` (20), ``CqConsAcceptedAcrossWrap`` (3),
``ClearMeetsIncrement`` (1), ``ClearMeetsCause`` (1), ``TimerEvent`` (22),
``fwd_newer`` (1,105,792) and ``fwd_older`` (299,175). It missed
``fwd_newer_over_older``, a read that matches both the write landing in its
own cycle and the write half of the same cycle, where the newer write must
win. That case needs one context to issue in two consecutive cycles, which
the sequencer never does, so the cover property was taken out of the RTL.
``unit/um_seq`` builds the case on purpose (forwarding cases 13, 15 and 16
of ``um_ctx_direct``, which read a word 33 cycles after the first of two
writes to it at consecutive edges) and checks the word that is read.
``test_counters`` hits the two clear points. It moves a ``CNT_CLEAR``
write and an ``INT_STATUS`` write-one-to-clear over the counted event of a
rejected job, one cycle at a time by bisection, until two clears one cycle
apart fall on either side of it, and checks that the outcome falls once
from 1 to 0 as the clear moves later.

Every burst, boundary, error, status and mode point of the plan was
reported. A point that a test records after ``bench.finish()`` has printed
its report is printed at once, so the coverage run finds it in the log. The
highest counts reported were the following.

.. list-table::
   :header-rows: 1

   * - Point
     - Highest
   * - ``reads_outstanding``, ``writes_outstanding``
     - 16, 16
   * - ``entries_held``
     - 127
   * - ``contexts_in_flight_at_read_error``
     - 36
   * - ``sqrd_in_flight_at_read_error``
     - 36
   * - ``sqrd_computing_at_reset``
     - 23
   * - ``output_bursts_started_in_stall``
     - 3
   * - ``descriptors_ahead_of_cq_cons``
     - 32
   * - ``sqrd_qrd_pairs_in_flight``, ``evd_other_pairs_in_flight``
     - 2,047, 840
   * - ``worst_recon_log2``, ``worst_unitarity_log2``
     - -11, -11 (binary16 outputs, whose bound is 2^-7)
