Design review
=============

Before design work, the architecture was reviewed by working concrete cases
through it: requests that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Each row below is a
case that the plan failed, with the fix now in the architecture and the
interface specification. The last column names a test or run only once it
exists.

The changes made to close the design (register-file macros for the memories,
the completion-ring room rule for job-table entries, and the timing fixes)
were reviewed in the same way before they were built. Rows R20 to R23 come
from that review. No fault was shown in the macro change, because a
dependent step reads a word one edge after its write, store steps wait until
the context has no step in flight, and a freed context is written again at
least 36 cycles after its last write, so no macro word is read and written
in the same cycle.

The second round of timing changes was reviewed in the same way, case by
case, and showed no fault, so it adds no row.

The write forwarding of the context memory, which lets a dependent step
read a word up to two cycles before its write lands and so shortens T to
32 cycles, and the packer's pick of pivot and EVD answers were reviewed in
the same way. Rows R24 to R26 come from that review. The cases worked that
showed no fault were dependent reads 32 and 33 cycles after a whole-word
write, two contexts on one bank in the same cycles, the first compute step
after the last load step, a store step right after retirement, scalar
entries and direction replay between consecutive steps, the pivot, EVD and
GMD start and rank decisions, m ahead of the first ``GMP`` write, an abort
with steps in flight, ``ctx_free`` and a new job on the same context, a
reset with steps in flight, and three answers in one cycle.

The GMD round plan in one node order, with ``EQY`` last, and GMD groups
without pending bits for left-basis elements were reviewed in the same way.
Rows R27 and R28 come from that review. The cases worked that showed no
fault were every order from 2 to 8 with round 1 and every node subset of
rounds 2 to 4, with and without a last second half, checking that every
pair of groups that share an element, basis column or scalar entry, one of
them writing, keeps its order and its place between decisions (including
``EQU1`` reading Y_k before ``EQT`` writes it), ``EQY`` after the node
groups of K in round 1, the last round, the round cap and odd orders, the
waits of the GMD decision unit, the rank and zero-line fallbacks, and store
steps. Two groups on one left-basis column r always share a value element
of row r, so the pending bits still order every read after the write it
needs.

The store buffer now writes each bank from its own register one cycle after
the row look-up. A job is still handed on in the look-up cycle of its last
step, and the beat generator's first read of it comes two cycles after that
write lands. The cases worked were steps of two contexts in consecutive
cycles, a row freed and reserved again with a step in the next cycle, and
write errors and aborts in flight (``unit/um_st`` and its
``buf_read_landed`` assertion, ``tests/test_errors``, ``tests/test_abort``).

The sequencer now registers the ring abort levels and reads the banks one
stage later, so the select leads the issue by four cycles and a pack takes
eight. The pending bits then cleared four cycles before the write, so T
stayed 34 cycles until the write forwarding reviewed above. An abort that rises in the cycle in which a context is picked for
its store reservation now lets the job end with its own status instead of
``ST_ABORTED``, which the interface allows, because it leaves free the
outcome of an abort that meets a job's final status. The last step of an
aborted context issues up to five cycles after the abort rises instead of
three (``unit/um_seq``, ``tests/test_abort``,
``tests/test_gmd.test_reread_abort``).

``um_gmd`` no longer clears a context's waits at its start, because the
answer at the rank point sets every one of them before they are read. A
restart after an abort in mid-round, a start in the cycle of an old answer
or of a copied write, and a restart as another mode were worked through
(``unit/um_gmd``, which drops and restarts jobs at random, and
``tests/test_gmd.test_reread_abort``).

The read engine of ``um_ld`` now has a skid register behind its AR register
and no longer splits descriptor requests, which ``um_jobq`` already ends at
each 4 KB boundary. AR back-pressure with bursts waiting, input reads across
4 KB, a ring wrap, read errors in flight and aborts in mid-traffic were
worked through (``unit/um_ld`` with the skid and page assertions,
``tests/test_rings``, ``tests/test_errors``, ``tests/test_abort``).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A GMD job that restarts as sorted QRD keeps its context while its
       input is read again. A ring abort frees the context at once because
       no step is in flight, another job claims it, and the late re-read's
       load steps overwrite the new job. A failing re-read leaks the context.
       An aborted job's staging ID is reused while its read is outstanding,
       so old R beats land in the new job.
     - critical
     - Nothing that an AXI transaction refers to (job-table entry, staging
       slot and its ID, context) is freed before the transaction's last
       response. A failing or rejected re-read completes the job and frees
       its context like any other failure.
     - ``tests/test_errors.test_read_error_in_flight`` (SLVERR and DECERR
       on three input reads, and ``make coverage`` requires 31 or more other
       jobs in flight at one of them),
       ``tests/test_sqrd_robust.test_read_error_sorted`` (fails with fewer
       than 31 in flight) and ``tests/test_abort.test_abort_mid_traffic``,
       with the bench's ID-reuse check in every test. ``make formal`` proves
       that the allocator never holds an ID or quarter twice. The re-read
       cases are covered by ``tests/test_gmd.test_reread_abort`` and
       ``tests/test_gmd.test_reread_error`` (order 8) and by ``unit/um_ld``
       (``test_reread_errors``, ``test_reread_with_staging_full``), with
       the assertions ``ld_reread_not_freed`` and ``ld_reread_not_claimed``.
       ``tests/test_gmd.test_odd_special`` takes the re-read of a
       rank-deficient input at orders 3, 5, 6 and 7, without an abort or a
       read error. The re-read rule is not proved.
   * - R2
     - Reset in mid-traffic with a write burst half sent and reads
       outstanding. The subordinate takes the next job's W beats as the rest
       of the old burst, and old R beats match new staging IDs.
     - critical
     - ``rst_ni`` is ARESETn of both AXI interfaces, so the interconnect and
       the subordinates are reset with the block.
     - ``tests/test_reset.test_reset_mid_traffic``,
       ``tests/test_reset.test_one_cycle_reset`` and
       ``tests/test_sqrd_robust.test_reset_sorted_in_flight``
   * - R3
     - A completion-record write returns DECERR. The ring stops, its later
       jobs hold job-table entries for ever, an abort would have to write
       records to the failing ring and never finishes, and only a reset
       recovers, dropping the jobs of the other rings.
     - critical
     - The ring enters an error state. It latches the first unreported
       index, stops fetching, lets its jobs finish without records and
       raises its interrupt. An abort of such a ring writes nothing, and an
       accepted re-enable clears its indices.
     - ``tests/test_errors.test_record_error``,
       ``tests/test_abort.test_abort_error_state``, ``unit/um_jobq`` and
       ``unit/um_regs``
   * - R4
     - Quotas of 32 on each ring with a 64-entry job table. Two rings whose
       completion rings are full take every entry, and the other two rings
       stall.
     - major
     - A nonzero quota reserves that many entries for its ring and caps the
       ring there, and quota 0 shares the free entries. A quota write that
       would make the four sum to more than the 128 entries of the job
       table is refused and flagged, and a lowered quota stops the ring's
       fetching until it holds fewer entries. A ring also takes an entry
       only while its completion ring has a free slot for that job's
       record, so a ring with quota 0 and a full completion ring holds no
       shared entry.
     - ``tests/test_flow.test_full_completion_rings``,
       ``tests/test_flow.test_full_cq_shared_table`` (every quota 0),
       ``tests/test_regs.test_quota``, ``tests/test_host.test_quota_under_traffic``,
       ``unit/um_regs`` and ``unit/um_jobq`` (assertion
       ``held_within_quota``)
   * - R5
     - A job fails its input read and waits behind a long EVD job. A ring
       abort then reports it as aborted, so the record and the counters
       disagree.
     - minor
     - Only a job that has no final status becomes ``ST_ABORTED``.
     - ``tests/test_abort.test_abort_reordering`` and ``unit/um_jobq``
   * - R6
     - Order-8 QRD. The last C2R rotates all of column 7 of Q, but the store
       step for rows 0 and 1 checks only value rows 0 and 1, which are final
       long before, so it reads Q before the rotation lands.
     - critical
     - A store step issues only when its context has no step in flight,
       tracked by a per-context counter.
     - ``tests/test_qrd.test_orders_and_formats`` and
       ``tests/test_gmd.test_orders_and_formats`` (Q of every order compared
       bit for bit with the model), ``unit/um_seq``, and the assertion
       ``seq_store_idle`` in ``um_seq`` that no store step issues with steps
       in flight
   * - R7
     - C2R of an element with a negative real part (-0.8 + 0.2j, for
       example) starts at 166 degrees, beyond the 99.9 degrees that 20
       micro-rotations reach, so the element is not made real. Half of all
       Gaussian elements hit this.
     - critical
     - A quadrant step in the alignment stage negates both operands when
       x < 0. It travels as a 21st direction bit, in lockstep and in the
       direction store, and angle outputs add pi.
     - ``unit/um_pe/test_pe`` (``test_cvec_quadrants``, ``test_lockstep_chains``,
       ``test_stored_replay``), and ``tests/test_evd.test_orders_and_formats``
       for the EVD replay of stored, quadrant-flipped directions, with the
       output of every job of orders 2 to 8 compared with the model.
   * - R8
     - The geometric mean's leaf logs read the order-8 diagonal in one step,
       but (0, 0) and (4, 4) share a bank. A sorted-QRD swap of columns 0
       and 2 reads 16 words from 8 banks.
     - critical
     - Packing keeps a bank mask per memory and moves a conflicting group to
       the next step. Sorted QRD pivots through a column map without moving
       data, and the store unit applies the map.
     - ``unit/um_seq`` (every operand of every step checked against its element and
       bank) and the bank assertions of ``um_ctx``, ``unit/um_seq_pack``
       (random column maps of every order, no bank used twice in a step),
       and ``tests/test_sqrd`` (sorted QRD of every order 2 to 8 bit-exact).
       The leaf logs of GMD are checked through
       ``tests/test_gmd.test_orders_and_formats`` for every order 2 to 8,
       and through ``tests/test_gmd.test_odd_orders`` and
       ``tests/test_gmd.test_odd_special`` for orders 3, 5, 6 and 7.
   * - R9
     - 4x4 QRD at 12 cycles per matrix. With two or three write transactions
       per job and 16 outstanding, a write round trip above 64 to 96 cycles
       already misses the rate. Staging and job-table lifetimes bound the
       latency as well.
     - major
     - One burst per job output, up to eight records per burst, a 128-entry
       job table, and a stated memory latency of 100 cycles at which the
       targets are measured.
     - ``tests/test_rate.test_qrd4_rate`` (``make test SEED=N``): 11.59,
       11.53, 11.36 and 11.43 cycles per matrix at seeds 1 to 4 between the
       records of jobs 64 and 192 at 100 cycles of memory latency, and
       ``tests/test_rate.test_record_rate``: 7.00 cycles per record (see
       ``doc/verification.rst``, Results)
   * - R10
     - The GMD diagonal moves by (1/N) Re tr(H^-1 dH), about 12.8 times the
       bidiagonalization's backward error at condition 1,000, so an error of
       2^-15 misses 2^-11 on about 22% of such matrices.
     - critical (marginal)
     - Shifted terms are rounded, not truncated. The bit-exact model runs the
       accuracy set and matrices of condition 1,000 before the PE arithmetic
       is frozen. A shortfall is reported, and the word widths change only
       by decision.
     - ``make gmd-study`` (``dv/model/studies/gmd_diag.py``) runs the
       bit-exact model through bidiagonalization, the geometric mean and
       equalization: 300 of 300 matrices within 2^-11, and 50 of 50 at
       condition exactly 1,000 (``dv/model/studies/README.rst``). At the
       top level, ``tests/test_gmd.test_accuracy_set`` with ``UM_LONG=1``: 300 of 300
       matrices with every diagonal element within 2^-11, worst 2^-12.44.
       For orders 3, 5, 6 and 7, ``dv/model/studies/gmd_odd.py`` runs the
       model and ``tests/test_gmd.test_odd_accuracy`` the RTL (8 matrices
       per order, 100 with ``UM_LONG=1``).
   * - R11
     - Select, pack and hazard update in one cycle take about 2.25 ns
       against 1,739 ps. At two cycles per issue, 4x4 QRD needs 20 cycles per
       matrix and 8x8 GMD 290.
     - major
     - Issue is split over registered stages (select, describe, place and
       read, so that the select leads the issue by four cycles), with a
       pre-packed next step and a registered ready bit per context. The
       select masks the context picked in the previous cycle. T stays at 34 cycles, because the pending bits clear
       as many cycles before the write as the select leads the issue.
     - ``tests/test_rate.test_qrd4_rate``, and the synthesis and layout of
       ``um_seq`` alone (``doc/implementation.rst``). Synthesis meets the
       clock by its own estimate but not in the written netlist, and the
       layout meets setup and hold at both corners.
   * - R12
     - A naive equalization round is 11 T deep, and an odd round of four
       pairs needs 21 scalar entries where a context has 16. Four rounds
       then give 227 to 256 cycles per 8x8 GMD.
     - major
     - A pair operation with a composed right angle and one left R2Z, about
       6.5 T per round, and 32 scalar entries per context.
     - The scalar index is five bits wide, so a round cannot use more than
       the 32 entries. ``tests/test_gmd`` compares every GMD job of orders 2
       to 8 bit for bit with the model, which uses the entry layout of
       ``doc/decompositions.rst``, and ``tests/test_gmd.test_odd_orders``
       runs up to 6 rounds at order 7.
       A round is about 8 T deep in the sequence of
       ``doc/decompositions.rst``, and ``tests/test_gmd.test_gmd8_rate``
       measures 248.4 cycles per matrix against 250.
   * - R13
     - Alignment, pre-add, 20 micro-rotations, gain, normalization and
       rounding at one add per stage need 28 to 30 stages, not 26.
     - minor
     - ``L_PE`` is 30 (26 to 30 allowed) and every budget uses T of at most
       35 cycles.
     - ``unit/um_pe/test_pe`` (latency of every operation) and the synthesis of
       ``um_pev`` alone (``doc/implementation.rst``)
   * - R14
     - Memories of 512 words hold 8 order-8 contexts, so 8x8 GMD runs at 352
       to 466 cycles per matrix from its dependency depth alone.
     - critical
     - The memories hold 1,024 words, 16 order-8 contexts, with 32 contexts
       in flight as before.
     - ``tests/test_gmd.test_gmd8_rate`` with 16 order-8 contexts: 248.4
       cycles per matrix against 250.
   * - R15
     - The EVD deflation test compares \|e\| with 2^-d times the signed sum
       of the two diagonal neighbours. For diag(-1, -2), e = 0 never
       deflates, the job runs to its cap and is flagged, and in larger
       matrices a converged negative or null eigenvalue keeps the shift and
       the window.
     - major
     - Deflation compares \|e\| with 2^-d (\|d_k\| + \|d_k+1\|), as
       ``doc/decompositions.rst`` states and ``um_evd`` implements.
     - ``tests/test_evd.test_special_inputs`` (diag(-1, -2) with caps of 1
       and 64, diag(-1, ..., -8), and indefinite, negative-definite and
       rank-deficient inputs) and ``unit/um_evd``.
       ``dv/model/tests/test_evd.py`` runs the same kinds of input through
       the bit-exact model without reaching the cap.
   * - R16
     - A record write fails with 20 jobs of the ring in flight. Software
       handles the error interrupt and re-enables the ring at once. The
       indices restart at 0 while the old jobs are still at the head of the
       order queue, so their records land at indices 0 to 19 and read as
       completions of new jobs.
     - critical
     - A 0-to-1 write of ``CTRL.ENABLE`` is refused while ``STATUS.BUSY`` or
       ``STATUS.ABORTING`` is set. The refusal sets ``STATUS.REFUSED`` and
       counts in ``CNT_REFUSED``.
     - ``tests/test_errors.test_record_error``,
       ``tests/test_regs.test_locked_and_enable`` and ``unit/um_regs``
   * - R17
     - Three order-8 contexts store at once with the write channel stalled.
       Their store steps alternate and fill the output buffer with three
       partial jobs, so no burst can finish, no context is freed and every
       ring stops.
     - critical
     - A context reserves output-buffer space for its whole region (the
       ``resv`` handshake) before its first store step issues, and the space
       is released as the job's beats are sent.
     - ``tests/test_flow.test_store_stall``
   * - R18
     - Measuring the GMD rate from the first to the last record of a 64-job
       batch leaves out the first wave's latency. An engine that holds a
       context for 4,900 cycles measures 237 cycles per matrix but needs
       about 167,000 cycles for the 546-job slot.
     - major
     - The GMD rate is measured from the producer-index write to the last
       record, divided by the batch size, and a 546-job batch must finish
       within 136,500 cycles.
     - ``tests/test_gmd.test_gmd8_rate`` (in CI): 248.4 cycles per matrix
       over 64 jobs against 250. ``tests/test_gmd.test_gmd8_slot``
       (``UM_LONG=1``) measured 124,569 cycles for 546 jobs against
       136,500.
   * - R19
     - Records carried a phase bit that toggles on each wrap. After a failed
       record write and a re-enable, the new pass uses the same phase, so
       software polling slot 0 takes a stale record as new. Records of a
       burst that returned SLVERR may be in memory and look valid while the
       block reports them as unreported.
     - critical
     - The phase bit is removed. A record is valid only below ``CQ_PROD``,
       and software never polls record memory.
     - ``tests/test_errors.test_record_error`` and the record check of every
       top-level test, which takes records as valid only below ``CQ_PROD``
   * - R20
     - A value PE that needs one more stage in both PE arrays makes L_PE 31
       and T 35. The 8x8 GMD dependency depth of 76 to 102 T then costs 4.75
       to 6.4 more cycles per matrix, from 243.6 to between 248.4 and 250.0,
       and any extra cycle in the packer, the select or a decision answer
       pushes it past 250.
     - major
     - The failing PE paths are retimed within the existing stages
       (signed gain rows with one correction row, normalizer checks a stage
       early, constant angle-step bits), so L_PE stays 30 and T stayed 34
       (32 with the later write forwarding).
       The later read stage of the issue expansion and the pack stage per
       generator step keep T at 34 but add cycles to each decision round
       trip and pack refill.
     - ``tests/test_gmd.test_gmd8_rate`` at seeds 1 to 3 (248.4, 247.6 and
       249.2 cycles per matrix against 250, with the deeper sequencer
       stages), ``tests/test_rate.test_qrd4_rate`` at seeds 1 to 4, and the
       synthesis of ``um_pev`` and ``um_peb`` alone
       (``doc/implementation.rst``, Units). The 546-job slot
       (``tests/test_gmd.test_gmd8_slot``) ran at seed 1 only.
   * - R21
     - A ring with quota 0 runs 4x4 QRD at 100 cycles of memory latency. A
       job-table entry lives 750 to 900 cycles, so the ring needs 63 to 75
       entries for 12 cycles per matrix. Capping its entries at the free
       slots of a 32-record completion ring holds it to about 23 cycles per
       matrix.
     - major
     - The cap stands, because a ring never holds more jobs than it has
       record slots. ``doc/interface.rst`` states the completion-ring size
       and consumer backlog at which a ring reaches full rate, and the rate
       tests use 256-record completion rings.
     - ``tests/test_flow.test_small_cq_rate`` (a small completion ring runs
       at the rate that the interface states), ``tests/test_rate``
   * - R22
     - A ring is re-enabled, which clears its indices, and then an old
       ``CQ_CONS`` (0x0100) is written late. ``CQ_PROD - CQ_CONS`` wraps to
       0xFF00, the free-slot count becomes large, the ring takes every shared
       entry, no record can be published, the other rings stall, and its
       abort never ends.
     - minor
     - An occupancy above the completion ring's size counts as no free slot,
       so the ring stalls only itself, and counts once as an index error in
       ``CNT_INDEX_ERROR``. This guard alone still let a ring that held every
       shared entry behind a slow job stop the other rings until a valid
       write. A ``CQ_CONS`` write is therefore refused unless it advances over
       published records. A refused write keeps the old value and counts
       once as an index error, and the guard stays as a second line of
       defence.
     - ``tests/test_flow.test_stale_cq_cons`` with the other rings busy,
       ``tests/test_flow.test_stale_cq_cons_shared_entries`` (a ring holding
       all 128 entries, and the late write of 0x0100 after a re-enable),
       ``tests/test_rings.test_abort_stale_cq_cons`` and ``unit/um_jobq``
   * - R23
     - Weights all 1, quotas 0, and ring 0 with a 2-record completion ring.
       Ring 0 holds at most 2 entries and gets about 20 of 645 descriptors in
       7,500 cycles, so it misses the share bound of 16w + 112 that the
       interface promised whenever every quota is 0.
     - minor
     - The share bound holds only while no ring waits for completion-ring
       room, as for job-table entries. The interface and the bench's share
       check say so.
     - ``tests/test_host.test_wrr_shares`` (checks that no ring waited for
       room in its windows) and ``tests/test_flow.test_full_cq_shared_table``
   * - R24
     - The pending-bit clear was given at three different times (c + 27 in
       the step table, and "``STEP_FWD_DEPTH`` cycles before the write lands"
       in the packing and testbench texts, which reads as c + 31). A model
       built from the packing text gives T = 36.
     - spec gap
     - The clear is given once, as c + ``STEP_WB_OFFSET`` - ``ISSUE_LEAD`` -
       ``STEP_FWD_DEPTH`` (c + 27), and the other texts refer to it and to
       c + ``STEP_DEP_ISSUE``. "Lands" is defined in Write forwarding.
     - ``unit/um_seq`` (shortest dependent issue of ``STEP_DEP_ISSUE``, no read
       before it)
   * - R25
     - Step A writes only the real part of word w. Dependent step B issues
       33 cycles after A and reads both parts. The real part is forwarded,
       but the imaginary part comes from the macro in the cycle that writes
       the real part, which is correct only if the macro keeps the bits
       outside the write mask through the collision. The step format also
       said each bank was a real and an imaginary RAM.
     - latent data corruption
     - The step format is corrected. No operand or store step may use such
       a part unless the write half of the same cycle carries it, which
       ``um_ctx`` asserts (``ctx_part_collision``). No group sequence reads
       one, so no step is changed.
     - ``ctx_part_collision`` in every test; ``unit/um_seq``
       (``um_ctx_direct`` reads the written part alone in these cases)
   * - R26
     - A round decision takes about 51 cycles from the last awaited step's
       issue to the next issue (answer 5 cycles after the writeback, 1 to
       apply, 8 to pack), 19 more than T, and the depth budget left it out.
       A job of 8 rounds then needs about 255 cycles per matrix with 16
       contexts.
     - timing margin
     - The GMD schedule text gives the decision cost. The target is for a
       64-matrix batch, whose jobs need about 3.5 rounds on average on
       Gaussian inputs and up to about 4.8 on correlated channels, and is
       measured on the heaviest Gaussian batches found among 120 draws of
       each of two kinds and on four correlated batches at each of two
       correlations.
     - ``tests/test_gmd.test_gmd8_rate_batch_1`` to ``_8``,
       ``tests/test_gmd.test_gmd8_rate_heaviest``,
       ``tests/test_gmd.test_gmd8_rate_rho7_1`` to ``test_gmd8_rate_rho9_4``
   * - R27
     - In the new step 2 order, EQU1 follows EQA and shares no element or
       entry with it, so EQU1 of the lowest node of K' can join the step of
       EQA of the highest node of K. That step then waits T for the EQU0 of
       the step before. With K = {4} after K' = {1, 3, 5, 7} at N = 8,
       EQA(4) and everything after it in the round issue about 26 cycles
       late.
     - performance
     - None. A rule that starts a new step at every EQU1 group adds steps,
       and made the four rho = 0.9 batches slower (254.3 to 254.9 cycles per
       matrix against 244.7 to 247.7), so the order stays as it is.
     - ``tests/test_gmd.test_gmd8_rate_rho9_1`` to ``_4``
   * - R28
     - ``tests/test_abort.test_abort_gmd_equalization`` times GMD jobs
       against least times built from the model's group order and the old
       left-basis rule. The faster sequencer finishes an 8x8 job in 3,127
       cycles against the 3,233 that bound allows, so the test fails.
     - test fault
     - The model runs the new round order, and the test's element rule
       leaves the left basis of GMD groups out, as the sequencer does.
     - ``tests/test_abort.test_abort_gmd_equalization``
