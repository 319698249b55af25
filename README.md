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
                                    +---| um_st|<-------+ +--------+  |
                                        |      |--------|-| um_seq |  |
                                        +------+        | +--------+  |
                                          ^  |  AW/W/B  |     | steps |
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
| `um_seq` | Context table, Givens group generation, hazard tracking, step packing and two-stage issue |
| `um_ctx` | Value and basis memories, operand and result crossbars, scalar file, direction store |
| `um_pev`, `um_peb` | 16 value and 16 basis PEs, 30-cycle pipelines with 20 micro-rotations |
| `um_st` | Store reservation, output conversion, AXI writes, completion-record bursts |

## Features

- QRD (A = Q R, R with a real non-negative diagonal) of complex matrices of
  every order from 2 to 8, bit-exact to the reference model.
- Input as complex binary16, binary32 or 16-bit fixed I/Q with a block
  exponent, output as binary16 or binary32 chosen per job, with saturation
  and underflow flags.
- Four submission rings with their own completion rings, weights, job-table
  quotas, address windows, abort, error state and a coalesced level interrupt
  each.
- Validation before any memory access, NaN and Inf screening, zero-line
  flag, and AXI errors that fail only their own job.
- 32 contexts interleaved in the CORDIC pipelines, one step per cycle.

Sorted QRD, EVD and GMD are specified in `doc/decompositions.rst` but not yet
built. A job of those modes completes with `ST_UNSUPPORTED`.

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
cycles of read and write latency.

| Result | Measured | Target | Make target |
|---|---|---|---|
| 4x4 QRD, binary32 Q and R, 256 jobs, first to last record | 11.21 cycles per matrix | at most 12 | `make test` (`tests/test_rate`) |
| The same, first doorbell to last record | 14.37 cycles per matrix | none (includes filling 32 contexts) | `make test` (`tests/test_rate`) |
| QRD of orders 2 to 8, three input and two output formats | 42 of 42 output regions bit-exact to the model | bit-exact | `make test` (`tests/test_qrd`) |
| QRD accuracy, 300 seeded 8x8 complex Gaussian matrices, binary32 output | 300 of 300 within 2^-12 (reconstruction and unitarity) | 99% within 2^-12 | `make test` with `UM_LONG=1` (CI runs 16 of them) |
| GMD diagonal of the bit-exact PE arithmetic, model only | 300 of 300 within 2^-11, 99th percentile 2^-16.58; 50 of 50 at condition 1,000 | 99% within 2^-11 | `make gmd-study` |
| Top-level and unit tests | 42 passed, 0 failed | all pass | `make test` |
| Line and branch coverage of the top-level tests | 92.9% of lines, 89.6% of branches | 90% each | `make coverage` |
| Mutant table, 31 rows | 27 killed, 2 proved equivalent, 2 waived | at most 2 waived | `dv/mutants/run.py` (`make mutants` runs the rows of units with their own testbench) |
| Context allocator properties | proved unbounded | proved | `make formal` |
| Completion-reordering properties | no failure in a 20-cycle bounded check | proved | `make formal` |
| Whole-design synthesis, ASAP7 slow corner | 1.65 million cells, 240,514 um², worst setup slack -10 ps (synthesis estimate) | 575 MHz, no negative slack | `make synth` |
| Layout of `um_regs`, `um_jobq`, `um_seq` | every net routed, no router DRC, setup and hold met at both corners, routed netlist equivalent to the RTL | the same | `make pnr TOP_MODULE=...` |

`doc/implementation.rst` has the per-unit synthesis figures and the layout
results, and `doc/verification.rst` the test plan with its cover points.

## Known issues

- Sorted QRD, EVD and GMD are specified but not built, so a job of those
  modes completes with `ST_UNSUPPORTED`. With them, the load unit does not yet
  write the Hermitian part for EVD, the staging slot kept for GMD re-reads,
  the PE scaling by 1/N for GMD of odd order, and pending bits for scalar and
  direction-store entries are missing too. The GMD rate, the 546-job slot
  and the EVD and GMD accuracy tests are therefore not run.
- The whole design misses 575 MHz by 10 ps in synthesis (best figure after
  two rounds of timing work on the sequencer, from -126 ps). The path is the
  issue expansion of `um_seq_issue`, where later groups overwrite the bank
  fields of earlier ones in a priority chain. The written netlist, timed
  without layout, shows -524 ps on the lockstep direction path of the PEs.
- Layout was run for `um_regs`, `um_jobq` and `um_seq` only. `um_ld`,
  `um_ctx`, `um_pev`, `um_peb`, `um_st` and the whole design were not laid
  out, and the synthesized netlist has not been simulated.
- Every storage array is kept in flops, because the RAM wrapper has no macro
  mapping yet. `um_ctx` alone is about one million cells.
- Paths at risk in synthesis (`doc/implementation.rst`): the lockstep
  direction path from `um_pev` into `um_peb`, the ring configuration inputs
  and the table searches of `um_jobq`, and the write-data path of `um_st`.
  The minimum input delay of 50 ps leaves `um_jobq` with many hold buffers
  after layout.
- Branch coverage is 89.6%, below the 90% goal, so `make coverage` fails.
  Most missed arms are in logic that only EVD and GMD reach. `make coverage`
  and `make formal` are not part of CI yet.
- The completion-reordering check is bounded at 20 cycles and does not prove
  progress.
- The 4x4 QRD needs 9 compute steps, not the 8 that the budget assumed, and
  its rate is limited by the 32 contexts, so the margin to 12 cycles is thin.
- Weighted round robin follows the weights only roughly (weights 1:2:3 gave
  bursts in the ratio 26:52:69 in `unit/um_jobq`), and not at all when the
  job table is full or every ring waits on its own descriptor read, because
  a round ends whenever no ring is eligible. A quota register
  change can over-commit shared job-table entries for a few cycles, because
  burst sizing uses quota values up to four cycles old.
- The store unit buffers one record burst at a time. Record throughput has
  not been measured on its own.
- A value PE cannot take its lockstep directions from another value PE that
  is itself a lockstep rotation. The QRD sequence never needs it, and an
  assertion flags it.
- The memory model answers reads and writes in request order, so responses
  that arrive out of order by ID are never exercised.
- The synthesized whole design keeps 372,532 registers, where the units
  synthesized alone hold 515,942. Which registers were removed has not been
  examined.
