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
  coalesced level interrupt each.
- Validation before any memory access, NaN and Inf screening, zero-line
  flag, and AXI errors that fail only their own job.
- 32 contexts interleaved in the CORDIC pipelines, one step per cycle.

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
make formal    # SymbiYosys proofs
make synth     # ASAP7 synthesis at the slow corner
make pnr       # layout and equivalence, unit by unit
```

CI runs `bash .ci/run`, which installs what it needs and runs
`make lint model-test test elab mutants`. `dv/README.rst` describes the test layout,
the known-issues list and the top-level harness.

## Measured results

Every figure below names the make target that measured it. The rate and
accuracy figures come from the top-level tests with the memory model at 100
cycles of read and write latency, answering out of order across AXI IDs.

| Result | Measured | Target | Make target |
|---|---|---|---|
| 4x4 QRD, binary32 Q and R, 256 jobs, records of jobs 64 to 192 | 11.36 cycles per matrix | at most 12 | `make test` (`tests/test_rate.test_qrd4_rate`) |
| The same, first doorbell to last record over 256 | 14.38 cycles per matrix | none (includes filling 32 contexts) | `make test` (`tests/test_rate.test_qrd4_rate`) |
| Completion records from one ring, records 64 to 448 | 10.02 cycles per record | at most 12 | `make test` (`tests/test_rate.test_record_rate`) |
| 8x8 GMD with Q, R and P in binary32, 64 jobs, first doorbell to last record | 243.6 cycles per matrix | at most 250 | `make test` (`tests/test_gmd.test_gmd8_rate`) |
| 546 jobs of 8x8 GMD from the first doorbell | 122,696 cycles | at most 136,500 | `make test` with `UM_LONG=1` (`tests/test_gmd.test_gmd8_slot`) |
| 8x8 EVD, Rayleigh shift, binary32 V and U, 32 jobs, first doorbell to last record | 566.7 cycles per matrix | none | `make test` (`tests/test_evd.test_evd8_cycles`) |
| 4x4 and 8x8 sorted QRD, first doorbell to last record | 27.00 and 138.00 cycles per matrix | none | `make test` (`tests/test_sqrd.test_cycles`) |
| QRD, sorted QRD, EVD (both shifts) and GMD of every order from 2 to 8, three input and two output formats | every output region and record bit-exact to the model | bit-exact | `make test` (`tests/test_qrd`, `tests/test_sqrd`, `tests/test_evd`, `tests/test_gmd`) |
| Accuracy, 300 seeded 8x8 complex Gaussian matrices of condition at most 1,000 | CI runs 16 of each mode at the top level, all within bounds. EVD of the 300 covariances at the top level on this release: 300 of 300 (worst reconstruction 2^-16.01, unitarity 2^-16.16). The full 300 were last run at the top level for GMD on the previous release and for QRD on an earlier one, 300 of 300 each. In the model: sorted QRD 300 of 300, GMD 300 of 300, EVD of the covariances 300 of 300 with either shift, GMD of orders 3, 5, 6 and 7 100 of 100 each | 99% | `make test` with `UM_LONG=1` for 300; `make model-test`, `make gmd-study`, `make evd-study` |
| Weighted shares, weights 1:2:3:4, all rings backlogged | largest drift 20.0 descriptors against the bound of 176 | the interface specification's bound | `make test` (`tests/test_host.test_wrr_shares`) |
| Top-level and unit tests | 89 passed, 0 failed, `test_gmd8_slot` skipped without `UM_LONG=1` (CI run of this release) | all pass | `make test` |
| Mutant table | 33 rows: 28 killed, 3 proved equivalent (M19, M26, M38), 2 waived (M09, M37, equivalent by reading) | at most 2 waived | `dv/mutants/run.py --all` (`make mutants` runs the rows of the units listed in `dv/mutants/enabled.txt`) |
| Line and branch coverage of the top-level tests | 98.6% of lines, 98.0% of branches; 6 of 8 RTL cover properties hit; 24 plan points recorded after the bench's report, so `make coverage` fails (known issue) | 90% each, every cover point | `make coverage` |
| Context allocator properties | proved unbounded | proved | `make formal` |
| Completion-reordering properties | no failure in cycles 0 to 21 with an 8-entry job table, tag check included; induction with 88 invariants undecided after 39 minutes; progress (64 counted cycles) not proved, induction fails at depth 24 | proved | `make formal` (default task of `formal/um_jobq_order.sby`) |
| Whole-design synthesis, ASAP7 slow corner | 2.75 million cells, 598,026 registers, 399,558 um²; worst setup slack +30 ps by synthesis's estimate and -293.9 ps in the written netlist, in the packer's use stage of `um_seq` (from -9,151 and -10,228 ps on the previous release) | 575 MHz, no negative slack in either figure | `make synth` |
| Layout of `um_regs`, `um_jobq`, `um_seq` (earlier RTL) | every net routed, no router DRC, setup and hold met at both corners, routed netlist equivalent to the RTL | the same | `make pnr TOP_MODULE=...` |

`doc/implementation.rst` has the per-unit synthesis figures and the layout
results, and `doc/verification.rst` the test plan with its cover points.

## Known issues

- Timing at 575 MHz is not met in the written netlist. The whole design
  meets the clock by synthesis's estimate (+30 ps) and misses by -293.9 ps
  in the written netlist (`make synth`), after the sequencer's issue and
  write expansion was split into registered stages (from -10,228 ps). The
  worst paths are the packer's use stage and the select of `um_seq`, then
  `um_gmd_track` (-227.9 ps), a value PE (-134.6 ps) and `um_ld_beat`
  (-124.3 ps). Synthesized alone, the value PE array misses by -240.4 ps
  in the written netlist (+16 ps estimate) in its first gain stage and
  angle-step select, after two attempts this release whose best
  written-netlist figure stays the previous release's -204.6 ps (`make
  synth TOP_MODULE=um_pev`). `doc/implementation.rst` has the paths.
- Layout was run for `um_regs`, `um_jobq` and `um_seq` only, on earlier
  RTL. The other units and the whole design were not laid out, and the
  synthesized netlist has not been simulated.
- Every storage array is kept in flops, because the RAM wrapper has no macro
  mapping yet. `um_ctx` alone is about one million cells.
- An 8x8 EVD job alone needs more compute steps than
  `doc/decompositions.rst` estimates: the reduction packs into 86 steps
  against 74, because a left-basis element takes the pending bit of the
  value element with the same row and column, which orders consecutive
  reduction groups. Results are not affected.
- In the GMD model, 9 of 20 stress matrices of condition 1,000 with seven
  equal singular values miss the 2^-11 diagonal bound, because the rounding
  of each pair operation collects in the last diagonal element. The
  300-matrix set of the requirements is not affected.
- `tests/test_rate.test_qrd4_rate` measures 11.36 cycles per matrix at seed
  1, and the same test measured 12.40 at seed 2 on the previous release, so
  the 4x4 rate target holds with little margin and depends on the seed.
- The completion-reordering properties are checked only in cycles 0 to 21,
  with the job table reduced to 8 entries. Their induction with 88
  invariants (task `prove`) passes its base case, but the solver did not
  decide the induction step within 39 minutes. The progress property is
  not proved, because its induction fails at depth 24 where nothing bounds
  its counter, and it is checked in `unit/um_jobq` only. The cover run does
  not reach a full job table or a four-record burst within 28 cycles.
- The EVD sequence testbench (`dv/unit/um_seq_evd`) repeats about 36 lines
  of job setup and checking from the sequencer testbench instead of sharing
  them.
- `make coverage` measures 98.6% of lines and 98.0% of branches but fails:
  two cover properties of the RTL (`ClearMeetsIncrement`,
  `ClearMeetsCause`) are never hit, and 24 plan points (the read-error
  context count, sorted-QRD permutation and special-input kinds, and some
  EVD points) are recorded by their tests after the bench has printed its
  report. The simulator's coverage counts nothing inside package
  functions, so the sequence generators (about 1,800 lines) are not
  measured. `make coverage` and `make formal` are not part of CI.
- The re-read rule of the load unit (no context freed or claimed while its
  re-read is pending) is checked by assertions in simulation and not
  proved.
- A nonzero job-table quota both reserves and caps a ring's entries. A ring
  with quota 0 shares the free entries, so rings that all have quota 0 can
  still fill the table behind one full completion ring.
- The re-read inputs of a GMD job are kept with its context. A re-read
  always takes a free staging slot at once or after a job that already has
  its context, but one slot is not set aside for it, so that jobs waiting
  for a context never hold more than 15 of the 16 slots.
- `tests/test_rings.test_weights` fails a round robin that ignores the
  weights, but an arbiter that gave a ring of weight 0 no credit at all
  would still stay within the bound in both of its windows.
- The packer testbench never sees a step stopped by a direction bank or
  entry alone, so a fault in that rule would go unseen there, and
  direction-entry hazards across steps are exercised only by the EVD
  sequence testbench and the top-level EVD tests.
- The EVD model's `chain` counts one value PE more than the
  specification's table for `CHAIN(i)`. This changes only the step counts
  that the accuracy study prints, not any result.
- Of the full accuracy sets of 300 matrices, only EVD's was run at the top
  level on this release, and the whole suite was not run with `UM_LONG=1`.
