# Urmia-MDP

Urmia-MDP is a matrix-decomposition engine for the layer-1 accelerator of a
massive-MIMO base station. It reads complex channel matrices of order 2 to 8
from shared memory, decomposes them on 16 value and 16 basis CORDIC
processing elements with up to 32 matrices in flight, and writes the factors
and a completion record back. Software drives it through four job rings and
an AXI4-Lite register port. Everything runs on one clock, with a target of
575 MHz on ASAP7.

The algorithms follow "A Generalized Matrix-Decomposition Processor for Joint
MIMO Transceiver Design" (Sections 2 and 3): Givens rotations by CORDIC,
complex elements made real and then nulled, basis PEs that replay the value
PEs' directions, and floating point outside the PEs with fixed point inside.

## Block diagram

```
        AXI4-Lite                                        AXI4 manager, 256 bits
            |                                            AR/R ^         ^ AW/W/B
       +---------+  ring config   +---------+  descriptors  +------+    |
irq <--| um_regs |<-------------->| um_jobq |<------------->|      |    |
       +---------+  ring status   +---------+  jobs ------->| um_ld|    |
                                    ^     | record bursts   +------+    |
                        job outcome |     v                  | start, load data
                                    |   +------+   reserve   v        |
                                    +---| um_st|<-------+ +--------+  |   +--------+
                                        |      |--------|-| um_seq |<-|-->| um_gmd |
                                        +------+        | +--------+  |   | um_evd |
                                          ^  |  AW/W/B  |     | steps |   +--------+
                                          |  |          |     |       |    decisions
                                          |  +----------|-----|-------+
                                store data|             |     v
                                          |           +---------------------+
                                          +-----------| um_ctx              |
                                                      | V, L, P memories    |
                                                      | 16 banks each       |
                                                      +---------------------+
                                                         |  operands  ^ results
                                                         v            |
                                                  um_pev (16 value PEs)
                                                  um_peb (16 basis PEs)
```

| Unit | Role |
|---|---|
| `um_regs` | AXI4-Lite registers, ring configuration, interrupts and coalescing, error counters |
| `um_jobq` | Weighted round-robin descriptor fetch, validation, 128-entry job table, in-order completion per ring, abort, ring error state |
| `um_ld` | AXI reads, input conversion and screening, block-exponent normalization, staging buffer, context allocator |
| `um_seq` | Context table, sequence generation for every mode from per-context state, run-time packing, hazard tracking, decide phase, issue and write expansion over registered stages; `um_seq_pivot` chooses sorted-QRD pivots |
| `um_gmd` | GMD decisions: rank test, equalization round plans and targets, round cap |
| `um_evd` | EVD decisions: copy of the tridiagonal, deflation test on magnitudes, window, Wilkinson side, iteration cap |
| `um_ctx` | Value and basis memories, operand and result crossbars, scalar file, direction store |
| `um_pev`, `um_peb` | 16 value and 16 basis PEs, 30-cycle pipelines with 20 micro-rotations |
| `um_st` | Store reservation, output conversion, AXI writes, up to four completion-record bursts in flight |

## Features

- QRD (A = Q R, R with a real non-negative diagonal) of complex matrices of
  every order from 2 to 8, bit-exact to the reference model.
- Sorted QRD (A P = Q R, the remaining column of least norm first) of every
  order from 2 to 8, with the permutation in the completion record.
- GMD (H = Q R P^H, every diagonal element of R equal to the geometric mean
  of the singular values) of every order from 2 to 8, odd orders with their
  lone diagonal element included, with the zero-line and rank-deficiency
  fallback to sorted QRD on a re-read of the input.
- EVD of Hermitian matrices (C = U Lambda U^H) of every order from 2 to 8:
  tridiagonal reduction, then shifted QR with the Rayleigh or Wilkinson
  shift, deflation on magnitudes and a per-job iteration cap of 1 to 64. The
  input's Hermitian part is used after an asymmetry screen.
- Input as complex binary16, binary32 or 16-bit fixed I/Q with a block
  exponent, output as binary16 or binary32 chosen per job, with saturation
  and underflow flags.
- Four submission rings with their own completion rings, weighted
  round-robin fetch with credit kept across rounds, job-table quotas that
  never over-commit the table, address windows, abort, error state and a
  coalesced level interrupt each. A ring takes a job-table entry only while
  its completion ring has a free slot for that job's record, so a ring whose
  software stops consuming records stalls only itself, and a stale
  `CQ_CONS` counts as an index error.
- Validation before any memory access, NaN and Inf screening, zero-line
  flag, and AXI errors that fail only their own job.
- 32 contexts interleaved in the CORDIC pipelines, one step per cycle.
- The context memories (48 banks), the staging buffer and the store buffer
  in 128 ASAP7 register-file macros behind the RAM wrapper, with the
  project's own simulation models of the macros in `dv/macros/`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers, descriptors, records, rings, errors, reset |
| `doc/arithmetic.rst` | Number formats and the exact result of every PE operation |
| `doc/core.rst` | Context memory, steps, issue pipeline and the QRD sequence |
| `doc/decompositions.rst` | Sorted QRD, EVD and GMD rules |
| `doc/verification.rst` | Test plan and top-level bench |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/implementation.rst` | Synthesis and layout results |
| `doc/formal.rst`, `doc/mutants.rst` | Proofs and mutant runs |
| `sw/include/um_mdp_regs.h` | Register header for software |

## Building and testing

The tools that run each step and their versions are listed in
`tools/README.rst`.

```
make venv      # Python environment with the pinned packages of dv/requirements.txt
make lint      # Verilator -Wall and slang on every file list in rtl/
make test      # unit and top-level tests, ends with "test: N passed, N failed"
make model-test  # the reference model against NumPy
make elab      # synthesis reads the whole design: no latch, loop, undriven or multiply driven net
make mutants   # the enabled rows of the mutant table
make coverage  # line and branch coverage of the top-level tests
make formal    # SymbiYosys proofs that CI runs (make formal-open runs the open ones)
make synth     # ASAP7 synthesis at the slow corner
make pnr-units # synthesis, layout and equivalence of every unit, one build folder each
make gate-test # a short job list on a synthesized netlist (GATE_UNIT=um_gmd for one unit)
```

CI runs `bash .ci/run`, which installs what it needs and runs `make test
coverage mutants lint formal model-test elab`, longest first, in two lanes
that share the cores. The top-level tests run on one compiled build of
`um_mdp` per `make test`. `dv/README.rst` describes the test layout, the
known-issues list, the top-level harness, the simulation speed and the time
each CI step took.

## Measured results

Every figure below names the make target that measured it. The rate and
accuracy figures come from the top-level tests with the memory model at 100
cycles of read and write latency, answering out of order across AXI IDs.

| Result | Measured | Target | Make target |
|---|---|---|---|
| 4x4 QRD, binary32 Q and R, 256 jobs, records of jobs 64 to 192 | 11.63, 11.44, 11.75 and 11.46 cycles per matrix at seeds 1 to 4 (worst 11.75) | at most 12 at every seed | `make test SEED=N` (`tests/test_rate.test_qrd4_rate`) |
| Completion records from one ring, records 64 to 448 | 7.00 cycles per record | at most 12 | `make test` (`tests/test_rate.test_record_rate`) |
| 8x8 GMD with Q, R and P in binary32, 64 jobs, first doorbell to last record | 244.5 cycles per matrix at seed 1; 243.6, 243.6 and 244.1 at seeds 1 to 3 before the dispatch queues were deepened | at most 250 | `make test SEED=N` (`tests/test_gmd.test_gmd8_rate`) |
| 546 jobs of 8x8 GMD from the first doorbell | 122,659 cycles | at most 136,500 | `make test` with `UM_LONG=1` (`tests/test_gmd.test_gmd8_slot`) |
| 8x8 EVD, Rayleigh shift, binary32 V and U, 32 jobs, first doorbell to last record | 567.0 cycles per matrix | none | `make test` (`tests/test_evd.test_evd8_cycles`) |
| 4x4 and 8x8 sorted QRD, first doorbell to last record | 26.31 and 138.19 cycles per matrix | none | `make test` (`tests/test_sqrd.test_cycles`) |
| QRD, sorted QRD, EVD (both shifts) and GMD of every order from 2 to 8, three input and two output formats | every output region and record bit-exact to the model | bit-exact | `make test` (`tests/test_qrd`, `tests/test_sqrd`, `tests/test_evd`, `tests/test_gmd`) |
| Random regression: four random rings, every mode, order and format, special inputs, AXI errors, aborts, held completion rings and a reset in traffic | seeds 1101 to 1103 pass, every output and record bit-exact; seeds 2101 to 2104 (`UM_LONG=1`) not run | all pass | `make test` (`tests/test_random`) |
| Accuracy, 300 seeded 8x8 complex Gaussian matrices of condition at most 1,000 | 300 of 300 for each of QRD (worst reconstruction 2^-17.48, unitarity 2^-16.80), sorted QRD (2^-17.55, 2^-17.00), GMD (2^-16.96, 2^-16.74, diagonal 2^-12.44) and EVD of the covariances (2^-16.01, 2^-16.16). QRD and sorted QRD ran on the RTL with the register-file macros, GMD and EVD on the RTL before them. CI runs 16 of each | 99% | `make test` with `UM_LONG=1` (`tests/test_*.test_accuracy_set`) |
| Weighted shares, weights 1:2:3:4, all rings backlogged | largest drift 23.8 descriptors against the bound of 176 | the interface specification's bound | `make test` (`tests/test_host.test_wrr_shares`) |
| Top-level and unit tests | 99 passed, 0 failed, 5 skipped by the tests themselves without `UM_LONG=1` (the 546-job slot and the four long random seeds), in `.ci/run` on commit ae7062b | all pass | `make test` |
| Mutant table | 42 rows: 35 killed, 5 proved equivalent (M26, M37, M38, M45, M48), 2 waived (M43, M44) | at most 2 waived | `make mutants` |
| Line and branch coverage of the top-level tests | 98.5% of lines and 97.9% of branches of `rtl/` (exclusions with their reasons in `dv/coverage.py`); every RTL cover property and every plan point hit. The sequence generators inside package functions are not counted by the coverage simulator | 90% each, every cover point | `make coverage` |
| Formal proofs | 18 of 18 CI tasks pass (9 min 45 s on 8 cores): the allocator proved unbounded at full size, 15 invariant groups of completion reordering by a one-step induction at 4 table entries, each assuming every group of the previous cycle, and the covers (full table, aborts). Three groups and the progress bound are open (Known issues) | proved | `make formal` |
| Whole-design synthesis, ASAP7 slow corner | 1,874,854 cells, 334,563 registers, 128 register-file macros, 285,955.2 µm² (from 2.75 million cells, 598,026 registers and 399,558 µm²). Worst setup slack +47 ps by synthesis's estimate and -103,228 ps in the written netlist, on the unbuffered write-mask net of the store buffer; the worst paths elsewhere are -402.7 ps (`um_evd`) and -368.0 ps (`um_seq` issue) | 575 MHz, no negative slack in either figure | `make synth` |
| Units synthesized alone, written-netlist and estimated worst setup slack | `um_pev` -26.2 and +137 ps, `um_peb` +55.0 and +187 ps, `um_seq` -249.3 and +84 ps, `um_jobq` -93.1 and +1 ps, `um_regs` +5.2 and +22 ps, `um_ctx` -18.4 and +2 ps, `um_ld` -169.9 and +18 ps, `um_st` -101,806 and +30 ps (unbuffered write-mask net) | no negative slack | `make synth TOP_MODULE=<unit> TOP_FILELIST=rtl/<unit>.f` |
| Layout | `um_regs`, `um_gmd` and `um_ld` meet every check. `um_jobq` fails hold and `um_st` setup and hold. `um_seq`, `um_evd`, `um_ctx` and the PE pair were not laid out (Known issues) | every net routed, no DRC, setup and hold met at both corners, equivalent | `make pnr-units` |
| Netlist simulation | `make gate-test GATE_UNIT=um_gmd`: the synthesized `um_gmd` inside the RTL of `um_mdp` runs a 4x4 QRD, an 8x8 GMD and an 8x8 EVD bit-exact to the model, and every control output is known in each of the 20 cycles after a reset from unknown values. The whole design's netlist was not simulated | whole netlist | `make gate-test` |

`doc/implementation.rst` has the per-unit synthesis figures and the layout
results, and `doc/verification.rst` the test plan with its cover points.

## Known issues

- Timing at 575 MHz is not closed. The whole design meets the clock by
  synthesis's estimate (+47 ps) and misses in the written netlist (`make
  synth`, RTL of commit 9765b33, which differs from the release only in how
  the RAM wrapper's generate blocks are written). The worst net there is the
  store buffer's write enable and masks, one net of 1,795 macro pins driven
  from `u_st.u_buf.valid_q` (-103,228 ps), which the `um_st` layout did not
  buffer well enough either. The worst paths elsewhere are in `um_evd`'s
  tridiagonal copy (-402.7 ps), the issue stage of `um_seq` (-368.0 ps),
  `um_gmd_track` (-136.1 ps), the context-memory read address from the issue
  stage (-128.3 ps), the read engine of `um_ld` from `m_axi_arready_i`
  (-124.3 ps) and a value PE (-107.4 ps). Synthesized alone, after two
  attempts each, `um_seq` misses by -249.3 ps in the written netlist (+84 ps
  estimate), in the packer's second generate stage, which chains two
  generator steps. `um_pev` misses by -26.2 ps (+137 ps estimate) in the
  exponential's range reduction and the CROTA angle offset. `um_jobq` misses
  by -93.1 ps (+1 ps estimate) from the input `desc_beat_valid_i` through
  its fan-out, which grew with the 32-entry dispatch queues. `um_ld` (-169.9
  ps) and `um_ctx` (-18.4 ps) miss on input-port paths, and `um_gmd` alone
  shows -155.0 ps from `start_i`. In `um_st` the store buffer's write enable
  and masks are one unbuffered net of about 1,800 macro pins (-101.8 ns in
  the written netlist, +30 ps estimate). Each figure comes from `make synth
  TOP_MODULE=<unit>`.
- Layout (`make pnr-unit-<unit>`) passes for `um_regs`, `um_gmd` and `um_ld`
  (16 macros). `um_jobq` fails hold at both corners (-199.8 ps at WC, -133.9
  ps at BC) on 276 paths from input ports, whose 50 ps minimum input delay
  is shorter than the unit's clock-tree insertion of 242 ps. `um_st` fails
  setup by -12,552 ps and hold by -236.9 ps at WC, because the store
  buffer's write enable drives every macro tile through one buffer; a
  registered enable per bank is the fix, and its equivalence check was not
  run. `um_seq`, `um_evd`, `um_ctx` and the PE pair were not laid out in
  this release, and the `um_regs` and `um_jobq` layouts predate their last
  RTL changes.
- The synthesized netlist of the whole design has not been simulated. Only
  the netlist of `um_gmd`, inside the RTL of `um_mdp`, passed the netlist
  test and the reset from unknown values (`make gate-test GATE_UNIT=um_gmd`).
- Completion reordering is not proved unbounded. `make formal` proves 15
  invariant groups of the job queue by a one-step induction at 4 table
  entries, but each group assumes that every group held in the previous
  cycle, and three groups (flight, burst and assembly) stayed undecided
  after 30 minutes, so the proof is conditional on them. They and the
  record progress bound (`rec_progress`, not proved by k-induction at depth
  24) are listed in `formal/open.txt`, which `make formal-open` runs outside
  CI, and were not run on this release. No cover reaches a ring wrap.
- The coverage simulator counts nothing inside package functions, so the
  sequence generators of `rtl/um_seq_*_pkg.sv` and `rtl/um_step_pkg.sv`
  (about 1,800 lines) are outside the coverage figures. They are checked by
  `unit/um_seq`, `unit/um_seq_evd`, `unit/um_seq_pack` and the bit-exact
  top-level tests of every mode.
- CI takes about 4 hours 40 minutes of processor time (`make test` 2 h 9
  min, `make coverage` 68 min, `make mutants` 61 min, `make formal` 14 min,
  `make lint` 10 min, measured in this release's runs on 8 cores), so on
  a 2-core machine `.ci/run` would need about 2 hours 20 minutes at best
  and exceed its 2-hour limit. On 8 cores its longer lane took about 80
  minutes on a loaded machine.
- The enables and write masks of the register-file macros are taken as
  active high, because the platform's Liberty files give no polarity and
  its Verilog views disagree with their LEF. The one Liberty file of each
  macro serves both corners. The store buffer's 32x46 macros use 16 of
  their 32 words.
- Two mutant survivors are waived. M44 is equivalent by reading, and its
  eqy proof did not finish. M43 (scalar-file reads without the step's valid
  bit) is believed equivalent but not proved, because a step that reused
  read data held from an earlier step across a write was not ruled out.
- The 4x4 QRD rate meets 12 cycles per matrix at seeds 1 to 4 with a
  margin of 0.25 cycles at seed 3 (11.75).
- The four accuracy sets of 300 matrices were run at the top level on
  earlier RTL of this release (GMD and EVD before the register-file macros,
  QRD and sorted QRD before the sequencer, PE and job-queue changes), and
  the four long seeds of the random regression were not run.
- The random regression keeps `TOL` and the coalescing registers at their
  reset values, writes no `QUOTA` or `WEIGHT` under traffic and never fails
  a GMD re-read.
- A stale `CQ_CONS` stalls only its own ring for new entries, but the
  entries that ring held before the stale write stay held until software
  writes a valid value, and with every quota 0 they are lost to the other
  rings until then. An abort of a ring in that state was not tested.
- `tests/test_counters` moves a counter clear across its event by one-cycle
  steps at the ports, so it cannot tell a clear that keeps the increment of
  its own cycle from a design that counts one cycle later.
- The packer's rule that stops a step on a direction bank or entry alone is
  checked on crafted candidates in `unit/um_seq_pack`, because no sequence
  of any mode reaches it.
- An 8x8 EVD job alone needs more compute steps than
  `doc/decompositions.rst` estimates: the reduction packs into 86 steps
  against 74, because a left-basis element takes the pending bit of the
  value element with the same row and column, which orders consecutive
  reduction groups. Results are not affected.
- In the GMD model, 9 of 20 stress matrices of condition 1,000 with seven
  equal singular values miss the 2^-11 diagonal bound, because the rounding
  of each pair operation collects in the last diagonal element. The
  300-matrix set of the requirements is not affected.
- The re-read rule of the load unit (no context freed or claimed while its
  re-read is pending) is checked by assertions in simulation and not
  proved, because the rule sits in the sequencer's phase machine, which the
  proof tools could not elaborate within their loop limit.
- The re-read inputs of a GMD job are kept with its context. A re-read
  always takes a free staging slot at once or after a job that already has
  its context, but one slot is not set aside for it, so that jobs waiting
  for a context never hold more than 15 of the 16 slots.
- The EVD model's `chain` counts one value PE more than the
  specification's table for `CHAIN(i)`. This changes only the step counts
  that the accuracy study prints, not any result.
