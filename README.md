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
| 4x4 QRD, binary32 Q and R, 256 jobs, records of jobs 64 to 192 | 11.31 cycles per matrix | at most 12 | `make test` (`tests/test_rate.test_qrd4_rate`) |
| The same, first doorbell to last record over 256 | 14.33 cycles per matrix | none (includes filling 32 contexts) | `make test` (`tests/test_rate.test_qrd4_rate`) |
| Completion records from one ring, records 64 to 448 | 10.02 cycles per record | at most 12 | `make test` (`tests/test_rate.test_record_rate`) |
| 8x8 GMD with Q, R and P in binary32, 64 jobs, first doorbell to last record | 258.1 cycles per matrix | at most 250 | `make test` (`tests/test_gmd.test_gmd8_rate`) |
| 546 jobs of 8x8 GMD from the first doorbell | 130,301 cycles | at most 136,500 | `make test` with `UM_LONG=1` (`tests/test_gmd.test_gmd8_slot`) |
| 4x4 and 8x8 sorted QRD, first doorbell to last record | 26.57 and 138.23 cycles per matrix | none | `make test` (`tests/test_sqrd.test_cycles`) |
| QRD and sorted QRD of orders 2 to 8, GMD of orders 2, 4, 8, three input and two output formats | every output region and record bit-exact to the model | bit-exact | `make test` (`tests/test_qrd`, `tests/test_sqrd`, `tests/test_gmd`) |
| Accuracy, 300 seeded 8x8 complex Gaussian matrices of condition at most 1,000 | GMD 300 of 300 within 2^-12 (reconstruction and unitarity of Q and P) with every diagonal element within 2^-11 of the geometric mean; QRD 300 of 300 within 2^-12 on the previous release; sorted QRD 16 of 16 at the top level and 300 of 300 in the model | 99% | `make test` with `UM_LONG=1` (CI runs 16 of each) |
| Weighted shares, weights 1:2:3:4, all rings backlogged | largest drift 19.6 descriptors against the bound of 176 | the interface specification's bound | `make test` (`tests/test_host.test_wrr_shares`) |
| GMD of the bit-exact model, 300-matrix set | 300 of 300 within every bound; 9 of 20 stress matrices with seven equal singular values miss the diagonal bound | 99% | `make gmd-study` |
| EVD of the bit-exact model, covariances of the 300-matrix set | 300 of 300 within 2^-12 with either shift | 99% | `make evd-study` |
| Top-level and unit tests | 72 of 74 passed (the job-queue testbench again after a fix of its validation model), `test_gmd8_rate` failed as listed, `test_gmd8_slot` skipped without `UM_LONG=1` | all pass | `make test` |
| Mutant table, 24 rows | 21 killed, 2 proved equivalent, 1 waived (M09, equivalent by reading) | at most 2 waived | `dv/mutants/run.py --all` (`make mutants` runs the rows of units with their own testbench) |
| Context allocator properties | proved unbounded | proved | `make formal` |
| Completion-reordering properties | no failure in a 20-cycle bounded check, with four record bursts in flight | proved | `make formal` |
| Whole-design synthesis, ASAP7 slow corner | 2.52 million cells, 541,139 registers, 366,248 um²; worst setup slack -9,151 ps by synthesis's estimate (clock relaxed) and -10,228 ps in the written netlist, both on the issue expansion of `um_seq` | 575 MHz, no negative slack in either figure | `make synth` |
| Layout of `um_regs`, `um_jobq`, `um_seq` (earlier RTL) | every net routed, no router DRC, setup and hold met at both corners, routed netlist equivalent to the RTL | the same | `make pnr TOP_MODULE=...` |

`doc/implementation.rst` has the per-unit synthesis figures and the layout
results, and `doc/verification.rst` the test plan with its cover points.

## Known issues

- EVD is specified and modelled, and the load unit writes its Hermitian
  part, but the sequencer runs no EVD sequence and `um_evd` is not built, so
  EVD jobs complete with `ST_UNSUPPORTED`. The EVD specification adds one PE
  operation (`CROTZ`) that the value PE does not have yet.
- GMD of orders 3, 5, 6 and 7 needs the `SCALE` operation of the value PE,
  which is not built, so those jobs complete with `ST_UNSUPPORTED`.
- The 8x8 GMD rate over 64 jobs misses its target: 258.1 cycles per matrix
  against 250 (`tests/test_gmd.test_gmd8_rate`, in `dv/known_issues.txt`).
  The sequence needs about 180 compute steps per job for three rounds, and
  all contexts share one issue slot per cycle. The 546-job slot meets its
  target (130,301 cycles against 136,500, `UM_LONG=1`).
- In the GMD model, 9 of 20 stress matrices of condition 1,000 with seven
  equal singular values miss the 2^-11 diagonal bound, because the rounding
  of each pair operation collects in the last diagonal element. The
  300-matrix set of the requirements is not affected.
- Timing at 575 MHz is not met in the written netlist, after two attempts
  at the lockstep direction path of the PEs (path P2). Best figures, each
  from `make synth` of the unit (`doc/implementation.rst`): both PE arrays
  built together -256.2 ps in the written netlist (from -412.0 ps), `um_pev`
  alone -204.6 ps, `um_peb` alone -134.8 ps, `um_jobq` -167.0 ps (from
  -267.1 ps), `um_st` +54.3 ps (from -225.3 ps); synthesis's own estimate is
  +3 to +35 ps for each. The remaining PE paths are the alignment inputs,
  the gain add and the normalization rounding, not the lockstep path.
  The whole design misses far more: -10,228 ps in the written netlist and
  -9,151 ps by synthesis's estimate (`make synth`), on the issue expansion
  of `um_seq` (`expand_q` to `step_q`). The expansion now builds every
  operand and result select from the group descriptions of all modes,
  GMD's included, in one cycle. It must be moved into the pack pipeline or
  split over stages. The previous release measured -10 ps on that path,
  before sorted QRD and GMD.
- Layout was run for `um_regs`, `um_jobq` and `um_seq` only, on earlier
  RTL. The other units and the whole design were not laid out, and the
  synthesized netlist has not been simulated.
- Every storage array is kept in flops, because the RAM wrapper has no macro
  mapping yet. `um_ctx` alone is about one million cells.
- Line and branch coverage (`make coverage`) was last measured before this
  release's sequencer, sorted-QRD and GMD work (92.9% of lines, 89.6% of
  branches) and was not rerun. `make coverage` and `make formal` are not
  part of CI.
- The completion-reordering check is bounded at 20 cycles and does not prove
  progress. Its cover run reaches the error, abort and four-burst cases only
  at depth 24, beyond the proof's depth. The re-read rule of the load unit
  (no context freed or claimed while its re-read is pending) is checked by
  assertions in simulation and not proved.
- Seven rows of the mutant table left it because their lines are gone
  (M05, M13, M21, M28 and M32 of `um_seq`, M06 and M07 of `um_st`), so the
  table holds 24 rows. The new lines of `um_seq` and `um_gmd` have no rows
  until a later draw.
- A nonzero job-table quota both reserves and caps a ring's entries. A ring
  with quota 0 shares the free entries, so rings that all have quota 0 can
  still fill the table behind one full completion ring.
- The re-read inputs of a GMD job are kept with its context. A re-read
  always takes a free staging slot at once or after a job that already has
  its context, but one slot is not set aside for it, so that jobs waiting
  for a context never hold more than 15 of the 16 slots.
- A lockstep follower, value or basis, must take its directions from a
  direction source of the same step, and an assertion flags any other
  source.
- `tests/test_rings.test_weights` checks the weighted-share bound over only
  about 900 descriptors, where a round robin that ignored the weights would
  also stay within the bound.
