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

## Release 1.0

This is release 1.0 of the block with its later corrections. It
decomposes complex matrices of every order from 2 to 8 in four modes: QRD,
sorted QRD, EVD of Hermitian matrices and GMD, each with its full unitary
bases. Inputs are complex binary16, binary32 or 16-bit fixed I/Q with a
block exponent, and outputs binary16 or binary32, chosen per job. The RTL
of the release was that of commit 6c15f20. Since then the RTL has changed
in seven places: the GMD rank test now runs an exponent recurrence over
the diagonal and the superdiagonal of the bidiagonal (`TOL.RANK_SHIFT`
reset value 13), the sequencer picks a context for packing and readies its
next step earlier, a context whose pivot, EVD or GMD answer is applied takes
the packer's pick in that cycle, the context memory forwards the writes of
the last two edges to its reads so that a dependent step issues 32 cycles
after its predecessor instead of 34, the assertions that look back
across a reset are guarded for a reset without a clock edge, `um_gmd` and
`um_evd` form their start handshake and the GMD tag select themselves, so
that `um_mdp` holds only units and wires, and a register in `um_regs` now
resets every other unit, released one clock edge after `um_regs`. Every figure of the tables below
names the make target and the commit that measured it. SVD is the first
item of the later work and is not in this release.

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
| `um_gmd` | GMD decisions: rank test on an exponent recurrence over the bidiagonal, equalization round plans and targets, round cap |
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
  software stops consuming records stalls only itself. A `CQ_CONS` write
  that does not advance over published records is refused and counted as
  an index error, so it can hold no job-table entry.
- Validation before any memory access, NaN and Inf screening and a
  zero-line flag. An AXI error on an input read or an output write fails
  only its own job, one on a descriptor read fails the descriptors of its
  burst, and one on a record write puts only its ring in its error state.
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
make gmd-study   # the GMD diagonal accuracy study of the model
make gmd-rank-study  # the GMD rank test on singular and full-rank inputs (exits 1 unless the reset value separates them)
make evd-study   # the EVD accuracy study of the model
make svd-study   # the accuracy study of the SVD model (exits 1 while the study finds misses)
make elab      # synthesis reads the whole design: no latch, loop, undriven or multiply driven net
make mutants   # the enabled rows of the mutant table
make coverage  # line and branch coverage of the top-level tests
make formal    # SymbiYosys proofs that CI runs (make formal-open runs the open ones)
make formal-mutants  # the proofs against deliberate test bugs, outside CI
make synth     # ASAP7 synthesis at the slow corner
make pnr       # synthesis, layout and equivalence of every unit, whole, one build folder each
make pnr-whole # layout of the whole design's netlist from make synth, without equivalence
make rtl-equiv TOP_MODULE=<unit> TOP_FILELIST=rtl/<unit>.f EQUIV_BASE=<commit>  # a unit's RTL against an earlier commit
make gate-test # a short job list on a synthesized netlist (GATE_UNIT=um_gmd for one unit)
```

CI runs `bash .ci/run`, which installs what it needs and runs `make test
coverage formal lint mutants model-test elab`, longest first, in two lanes
that share the cores, with `make mutants` after `make test` so that it can
take its baselines from the test report. The top-level tests run on one compiled build of
`um_mdp` per `make test`. `dv/README.rst` describes the test layout, the
known-issues list, the top-level harness, the simulation speed and the time
each CI step took.

## Measured results

Every figure below names the make target that measured it. The rate and
accuracy figures come from the top-level tests with the memory model at 100
cycles of read and write latency, answering out of order across AXI IDs.

| Result | Measured | Target | Make target |
|---|---|---|---|
| 4x4 QRD, binary32 Q and R, 256 jobs, records of jobs 64 to 192 | 11.32, 11.77, 11.19 and 11.63 cycles per matrix at run seeds 1 to 4 (worst 11.77), commit 95f12c4. Release 1.0 stated 11.59, 11.53, 11.36 and 11.43, so seeds 2 and 4 are above it, see Known issues | at most 12 at every seed | `make test SEED=N` (`tests/test_rate.test_qrd4_rate`) |
| Completion records from one ring, records 64 to 448 | 7.00 cycles per record, commit 0107eec | at most 12 | `make test` (`tests/test_rate.test_record_rate`) |
| 8x8 GMD with Q, R and P in binary32, 64 jobs on rings of 1,024, from the B handshake of the `SQ_PROD` write to that of the last record burst | Gaussian inputs: 216.7 cycles per matrix on the draw of `test_gmd8_rate`; 220.5, 225.2, 226.3, 221.8, 221.6, 225.9, 222.8 and 224.1 on the eight batches that need the most rounds among the draws of seeds 1 to 120; 226.5 on the batch of standard deviation 0.25 per part that needs the most rounds (236) among 120 draws of seeds 7001 to 7120. Correlated channels (H = F G F^H, F the Cholesky factor of rho^\|i - j\|, condition at most 1,000): 236.8, 236.4, 234.5 and 237.6 on four batches at rho = 0.7 (seeds 7201 to 7204, 4.2 rounds a job), and 247.7, 246.2, 244.7 and 246.5 on four batches at rho = 0.9 (seeds 7301 to 7304, 4.8 rounds a job). All at run seed 1 on commit f7a5b48. At run seed 2 the correlated batches give 233.8 to 237.1 at rho = 0.7 and 244.8 to 246.5 at rho = 0.9, and the heaviest Gaussian batch 226.4 | at most 250 for every batch | `make test` (`tests/test_gmd.test_gmd8_rate`, `tests/test_gmd.test_gmd8_rate_batch_1` to `_8`, `tests/test_gmd.test_gmd8_rate_heaviest`, `tests/test_gmd.test_gmd8_rate_rho7_1` to `tests/test_gmd.test_gmd8_rate_rho9_4`), `make test SEED=N` |
| 546 jobs of 8x8 GMD from the first doorbell | 108,262 cycles on Gaussian inputs on one ring, and 124,647 cycles on correlated channels at rho = 0.9 (seed 7401, 4.7 rounds a job), 273 jobs on each of two rings, at seed 1 on commit f7a5b48 | at most 136,500 | `make test` with `UM_LONG=1` (`tests/test_gmd.test_gmd8_slot`, `tests/test_gmd.test_gmd8_slot_correlated`) |
| 8x8 EVD, Rayleigh shift, binary32 V and U, 32 jobs, first doorbell to last record | 539.6 cycles per matrix at run seed 1, commit 95f12c4 | none, and not above release 1.0's 571.0 at seed 1 | `make test` (`tests/test_evd.test_evd8_cycles`) |
| 4x4 sorted QRD, binary32, 256 jobs on a ring of 1,024, from the B handshake of the `SQ_PROD` write to that of the last record burst | 25.29, 25.71 and 25.31 cycles per matrix at run seeds 1, 2 and 3, commit 95f12c4 (26.39, 26.34 and 26.47 on commit 5337c4f, before the answer pick and the forwarding) | not above release 1.0's 26.46 | `make test` (`tests/test_sqrd.test_sqrd4_rate`), `make test SEED=N` |
| 4x4 and 8x8 sorted QRD, first doorbell to last record | 25.75 and 136.06 cycles per matrix at run seed 1, commit 95f12c4 | none, and not above release 1.0's 26.46 and 141.34 at seed 1 | `make test` (`tests/test_sqrd.test_cycles`) |
| QRD, sorted QRD, EVD (both shifts) and GMD of every order from 2 to 8, three input and two output formats | every output region and record bit-exact to the model | bit-exact | `make test` (`tests/test_qrd`, `tests/test_sqrd`, `tests/test_evd`, `tests/test_gmd`) |
| GMD rank test on exactly singular inputs (row or column copies and integer products) of every order from 2 to 8, and inputs of condition at most 1,000 | every singular input of `test_singular_fallback` (28) and `test_singular_hardest` (18) returns sorted QR with `FLAG_RANK_FALLBACK`, no input of condition at most 1,000 falls back, all bit-exact to the model, commit f0ab4e7. The model's rank study separates its 10,550 singular inputs from its 2,430 inputs of condition at most 1,000 with 3 and 2 exponent steps at the reset value | every singular input falls back, none of condition at most 1,000 | `make test` (`tests/test_gmd.test_singular_*`), `make gmd-rank-study` |
| Random regression: four random rings, every mode, order and format, special inputs, AXI errors, aborts, held completion rings, random `TOL` and coalescing, `QUOTA` and `WEIGHT` writes in traffic, failed GMD re-reads and a reset in traffic | seeds 1101 to 1103 (CI) and 2101 to 2104 (`UM_LONG=1`, commit a1f797a) pass, every output and record bit-exact | all pass | `make test` (`tests/test_random`) |
| Accuracy, 300 seeded 8x8 complex Gaussian matrices of condition at most 1,000 | 300 of 300 for each of QRD (worst reconstruction 2^-17.48, unitarity 2^-16.80), sorted QRD (2^-17.55, 2^-17.00), GMD (2^-16.96, 2^-16.74, diagonal 2^-12.44, rerun with the same figures on commit f30c3db, with the new rank test and sequencer) and EVD of the covariances (2^-16.01, 2^-16.16), all bit-exact to the model, on the release RTL (commit e8ac9c7), with the same figures as on a028aad and 2caf5f2, and 100 of 100 odd-order GMD matrices at each odd order on 2caf5f2 (not rerun on the release RTL). CI runs 16 matrices of each set and 8 of each odd order | 99% | `make test` with `UM_LONG=1` (`tests/test_*.test_accuracy_set`) |
| Weighted shares, weights 1:2:3:4, all rings backlogged | largest drift 22.2 descriptors against the bound of 176 | the interface specification's bound | `make test` (`tests/test_host.test_wrr_shares`) |
| Top-level and unit tests | 129 passed, 0 failed, 6 skipped by the tests themselves without `UM_LONG=1` (the two 546-job slots and the four long random seeds), none listed in `dv/known_issues.txt`, in `.ci/run` on commits 9c7c6dc and 107cd7f | all pass | `make test` |
| CI time from a clean clone with no `HOME` | 45.0 minutes under `taskset -c 0,1` and 18.3 minutes under `taskset -c 2-7` (6 cores), both on commit 9c7c6dc and started 90 s apart, every step passed. On commit 107cd7f, 31.2 minutes under `taskset -c 2-7` with `make synth` and `make gate-test` of the whole design on the other two cores, every step passed. A top-level test took the same time on the RTL before and after that commit's changes, run side by side, so the longer run is the load of the other two cores; the 2-core run was not repeated on 107cd7f. `make coverage` leaves out the 17 rate batches that repeat `test_gmd8_rate` with other data. The step times are in `dv/README.rst` | about half an hour on 8 cores, and within CI's two-hour limit on 2 | `bash .ci/run`, `taskset -c 0,1 bash .ci/run` |
| Mutant table | 44 rows: 38 killed, 6 proved equivalent (M26, M37, M43, M44, M45, M48), none waived, in `make mutants` on commits 9c7c6dc and 107cd7f (`.ci/run`, with M40 and M52 to M54 at their moved lines on 107cd7f), and on 95f12c4 with M09 and M42 to M45 at their moved lines and the proofs of M43 to M45 reading the forwarding module. M38 and M39 left the table with the statements of the old rank test, and M52 to M55 were drawn over the new one | at most 2 waived | `make mutants` |
| Line and branch coverage of the top-level tests | 99.4% of lines (5,037 of 5,068) and 99.3% of branches (1,298 of 1,307) of `rtl/` in `make coverage` on commit 107cd7f, and 99.4% (5,033 of 5,064) and 99.3% (1,296 of 1,305) on commit 9c7c6dc (`.ci/run`, which leaves out the 17 repeated rate batches) as on 95f12c4 (exclusions with their reasons in `dv/coverage.py`, misses in `doc/verification.rst`); every plan point hit, the 32 GMD points included, and every RTL cover property but one that no top-level test can reach and that has since left the RTL. The sequence generators inside package functions are not counted by the coverage simulator | 90% each, every cover point | `make coverage` |
| Formal proofs | 30 of 30 CI tasks pass (`make formal` on commits 95f12c4, 9c7c6dc and 107cd7f): the allocator proved unbounded at full size, the 21 invariant groups of completion reordering and the record progress bound (36 counted cycles, at every 16-bit index value) proved by a one-step induction of `um_jobq` at 4 table entries and record bursts of 4, the descriptor requests of `um_jobq` (1 to 8 descriptors, 32-byte aligned, inside one 4 KB page, held until taken) proved unbounded with every input free at the reduced and at full size, the pending re-read rule of `um_seq` proved unbounded at 4 contexts with its packer, issue and write stages cut free (and at 32 contexts in `make formal-open`), and the covers (full table, aborts, a completion-ring wrap, a request ending at a 4 KB boundary) reached | proved | `make formal` |
| Formal proofs against deliberate test bugs | 27 of 27 planted bugs fail their proof in the induction step (one for each invariant group and the progress group, a second for `assembly`, two for the descriptor requests, two for the pending re-read rule, F26 and F27 on commit 026ca60 and again at their moved lines on commit 95f12c4). A bounded check from reset reached 22 of the job queue's 25 within 30 cycles, not F17, F19 or F24, and F26 in 46 cycles | every bug caught | `make formal-mutants` |
| Whole-design synthesis, ASAP7 slow corner | 1,851,859 cells, 346,977 registers, 128 register-file macros, 282,010.0 µm² (plain `make synth` from a clean clone of commit 107cd7f, 18 minutes on 2 cores). Worst setup slack +7.0 ps by synthesis's estimate and -436.1 ps in the written netlist, timed with ideal clocks and unbuffered wide nets, in the packer's use stage of `um_seq`, see Known issues | 575 MHz, no negative slack in either figure | `make synth` |
| Units synthesized alone, written-netlist and estimated worst setup slack | `um_regs` +44.4 and +4 ps, `um_jobq` -26.2 and -41 ps, `um_ld` -221.5 and -102 ps, `um_seq` -95.5 and -52 ps, `um_seq_pivot` +243.7 and +328 ps, `um_gmd` -132.6 and +55 ps, `um_evd` +43.9 and +52 ps, `um_pev` +3.8 and +215 ps, `um_peb` +55.0 and +187 ps, `um_st` -135.9 and 0 ps, `um_ctx` -351.4 and +35 ps, each in the plain `make pnr` of commit 107cd7f | no negative slack | `make pnr`, or `make synth TOP_MODULE=<unit> TOP_FILELIST=rtl/<unit>.f` |
| Layout | Every unit, both PE arrays whole, routes every net with no DRC violation, meets setup and hold at WC and BC and is equivalent to its RTL, in one plain `make pnr` from a clean clone of commit 107cd7f. The whole design, laid out flat through global routing on commit 0c18d7a, meets setup with +85.8 ps and hold with +9.4 ps at the slow corner, and was not routed in detail, see Known issues | every net routed, no DRC, setup and hold met at both corners, equivalent | `make pnr`; `make pnr-whole` |
| Netlist simulation | The whole design's netlist (plain `make synth` on commit 107cd7f, 1,851,859 cells, with the reset stage) leaves a reset from unknown values with the 13 AXI, AXI4-Lite and interrupt control outputs known for 20 cycles, event-driven (880 s on 2 cores beside CI), and runs a 4x4 QRD, an 8x8 GMD and an 8x8 EVD (7,697 cycles) on the compiled build with every output and record equal to the model (49 s), as the netlist of commit f7a5b48 did. The job list did not run event-driven on the whole netlist. The netlist of each unit synthesized alone, placed in the RTL of `um_mdp`, passed the same job list compiled and event-driven and the reset from unknown values on earlier RTL (commit 3c51095, `um_ctx` on 7251fff), and was not rerun on the release RTL or later | whole netlist | `make gate-test`; `make gate-test GATE_UNIT=<unit>`, with `GATE_JOBS=four-state` |

## Layout

The whole design has some 1.85 million cells, far past the 40,000 above
which a block may be laid out in parts, and far past what one equivalence
proof takes, so `make pnr` lays it out unit by unit. It synthesizes every
unit from its own file list and lays it out whole, from the one
`syn/config.mk` and `syn/um_mdp.sdc`, at 575 MHz: `um_regs`, `um_jobq`,
`um_ld`, `um_seq`, `um_seq_pivot`, `um_gmd`, `um_evd`, `um_ctx`, both PE
arrays with all 16 PEs and the lockstep selects between them (`um_pev`,
`um_peb`), and `um_st`. `um_mdp` itself holds only these units, the
wires between them and a module of assertions that synthesis drops, and the connections between units are timed by the
port budgets of `syn/um_mdp.sdc` (`doc/implementation.rst`, Port budgets).
Each unit is checked for every net routed, no router DRC or antenna
violation and no negative setup or hold slack at the slow (WC) and fast
(BC) corners, and its routed netlist is proved equal to its RTL. `make pnr`
fails unless every unit passes, and prints one line a unit into
`build/units/summary.txt`. It runs two units at a time on 4 cores each on a
machine of 8 cores and 24 GB (`PNR_JOBS` and `PNR_CORES` set this), and
`make pnr-unit-<unit>` runs one unit. The table below is the run of plain
`make pnr` from a clean clone of commit 107cd7f, which took 61 minutes,
at most 11.2 GB of memory in use on the machine and 57 GB of disk in
`build/units/`, so leave that much free. Slacks are in ps; cells are standard cells after layout, and the
area is theirs. No layout used an ECO or a metal patch, so the tree holds
none.

`make pnr-whole` lays out the whole design's netlist of `make synth` flat,
from the same settings, with the macros of `um_ctx`, `um_ld` and `um_st`
drawn to the edges of the die (`syn/macro_regions.tcl`), and checks the
same figures, without an equivalence proof. It was run on this tree only up
to global routing (see Known issues).

| Unit | Cells | Macros | Area (µm²) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Minutes |
|---|---|---|---|---|---|---|---|---|---|---|
| `um_regs` | 12,643 | 0 | 1,641.1 | +376.9 | +36.9 | +653.3 | +8.4 | 0 | equivalent | 2 |
| `um_jobq` | 193,952 | 0 | 24,928.0 | +80.3 | +29.1 | +167.5 | +8.1 | 0 | equivalent | 8 |
| `um_ld` | 100,475 | 16 | 17,146.7 | +76.5 | +16.8 | +134.3 | +4.0 | 0 | equivalent | 5 |
| `um_seq` | 397,116 | 0 | 48,561.6 | +53.1 | +29.7 | +161.7 | +7.3 | 0 | equivalent | 30 |
| `um_seq_pivot` | 1,947 | 0 | 194.4 | +426.4 | +24.1 | +805.7 | +9.6 | 0 | equivalent | 1 |
| `um_gmd` | 121,555 | 0 | 15,564.2 | +108.2 | +28.9 | +522.5 | +8.6 | 0 | equivalent | 4 |
| `um_evd` | 82,240 | 0 | 10,764.7 | +300.9 | +23.6 | +584.1 | +7.7 | 0 | equivalent | 3 |
| `um_pev` (16 value PEs) | 672,982 | 0 | 87,771.5 | +343.7 | +21.2 | +775.5 | +5.5 | 0 | equivalent | 25 |
| `um_peb` (16 basis PEs) | 344,374 | 0 | 43,465.9 | +361.8 | +30.7 | +769.7 | +5.7 | 0 | equivalent | 13 |
| `um_st` | 124,611 | 64 | 21,540.8 | +250.5 | +5.5 | +376.5 | +6.0 | 0 | equivalent | 9 |
| `um_ctx` | 469,573 | 48 | 69,682.8 | +214.0 | +35.9 | +636.4 | +3.7 | 0 | equivalent | 27 |

`doc/implementation.rst` has the per-unit synthesis figures and the layout
results, and `doc/verification.rst` the test plan with its cover points.

## Known issues

- The written netlist of the whole design misses the clock by -436.1 ps
  (`make synth` on commit 107cd7f), while
  synthesis's estimate meets it by +7.0 ps. The written netlist is timed
  with ideal clocks, wire loads by fan-out and wide nets unbuffered, and its
  figure for one path moved by 181 ps between two builds of the same RTL
  (-318.7 ps on commit f7a5b48), so it ranks paths and is no sign-off. Its
  worst misses are the packer's use stage of `um_seq` (-436.1 ps,
  `u_pack.gen_group_q` to `u_pack.use_usage_q`), then the retire mask of
  the job table (-300.0 ps), `done_zero_line_o` of `um_ld` (-119.4 ps), a
  window register of `um_regs` (-75.1 ps), the record pointer of `um_st`
  (-36.7 ps) and a deflation register of `um_evd` (-31.2 ps), with a total
  negative slack of -271,160 ps. `um_gmd`, `um_ctx`, both PE arrays and the
  pivot unit meet. Every unit meets setup and hold at both corners when
  laid out alone, and the whole design meets setup and hold after global
  routing (see Layout). The packer's use stage, which forms the PE counts,
  bank masks and touched elements of four groups in one cycle, cannot take
  another pack cycle without costing GMD rate, whose batches meet their
  target by 2.3 cycles per matrix at the worst.
- `make pnr-whole` was run on this tree's RTL and settings (commit
  0c18d7a) only up to global routing, which met setup with +85.8 ps and
  hold with +9.4 ps at the slow corner, with no negative slack, and left a
  congestion total of 9,205 at 36.6% use of the routing resources
  (`doc/implementation.rst`, Layout, Whole design). Its detailed routing,
  final report, fast-corner figures and antenna check were not run, so the
  target has not passed whole. On commit f379886, before the reset stage
  and the macro regions, a full run with 2 cores routed every net with no
  DRC or antenna violation in 1.8 hours and missed setup at the slow corner
  by 6.72 ps, and a run with 4 threads ran out of the machine's 24 GB in
  detailed routing. After global routing that second run showed -37.4 ps
  on the reset tree from `rst_ni` and -5.91 ps from a context macro placed
  in the far corner of the die, which the reset stage of `um_regs` and the
  macro regions now mend. The whole routed netlist is never proved equal to
  the RTL, because of its size. The units' netlists are.
- The unit layouts time each connection between units with the port
  budgets of `syn/um_mdp.sdc` (`doc/implementation.rst`, Port budgets).
  Where both ends have logic, they share 1,589 ps, 100 ps less than the
  whole design gives such a path, because the output and input delays add
  up to the period plus the uncertainty and the timing of each unit
  subtracts the uncertainty as well. `um_gmd` and `um_evd` form their
  start handshake themselves, and `um_gmd` selects the source tags of the
  scalar writes from the writeback data, so `um_mdp` holds no logic that
  the unit layouts leave out. Both start ports of the two units take the
  input delay of the start ready group. The
  inputs that three ready outputs are formed from take 250 ps of input
  delay, which stands for a neighbouring register and the wire between
  the units, and the layouts of the units that drive them hold their
  outputs to the same 250 ps. The synthesis estimates of the units alone
  miss at ports with tight budgets, while their layouts meet setup:
  `um_ld` by 102 ps at `reread_ready_o`, whose group leaves it 439 ps,
  and `um_jobq` and `um_seq` by 41 and 52 ps at `desc_req_o` and
  `resv_valid_o`, which their fed-through connections leave 250 ps, with
  the same figures in the `make pnr` of commit 107cd7f as in the earlier
  unit layouts. That of `um_st` meets with 0 ps to spare at
  `rec_req_ready_o`.
- Hold is the tightest layout figure of every unit, 3.7 to 9.6 ps at the
  fast corner (3.7 ps in `um_ctx`) and 5.5 ps at the slow corner in `um_st`, so a small change of
  the RTL or of the settings can bring hold misses back. `um_st` met hold
  only at its third layout setting (core utilization 30%, placement
  density 0.35), after -7.3 ps at 40% and 0.45 with a 3 ps margin, and
  -3.2 to -12.3 ps at the settings tried between.
- The equivalence checker's verdict on the routed `um_seq` depends on the
  netlist. On commit e8ac9c7, with the same RTL as the release, it ended
  undecided after its 1,800 s budget and passed in a rerun with the reset
  named (`rst_ni` low for one cycle), while the release layout passed
  without it. The split of `um_seq.sv` is proved equal to the sequencer
  before the split (commit 09cb57e) in one direction only: the earlier
  netlist against the split RTL's reference passed with the reset named,
  and the split netlist against the earlier reference ended undecided
  after 1,800 s, with registers of the context table that no reset sets
  and no partner found (`make rtl-equiv` with `EQUIV_DROP_LEVELS` and
  `EQUIV_RESET=1`, `doc/implementation.rst`). The split also rests on the
  unit and top-level tests that pass on it.
- The written netlist of `um_ctx` synthesized alone misses the clock by
  351.4 ps on the read registers of the scalar file, from the context bits
  of the issue half, because synthesis shares one decode of the issued
  context number over the scalar and direction banks, whose nets the two
  context comparisons of the write forwarding now load as well (commit
  9db711f). Its layout meets setup with +214.0 ps at WC. Comparing the
  context numbers in the data cycle, from registered addresses, would take
  that load off the issue half, and was not built.
- The short job list ran on the whole design's netlist only on the
  compiled two-state build. Event-driven from unknown values it would take
  some three hours at the rate of the largest unit netlist, and was not
  run. On the flat whole netlist the reset check reads the top outputs
  only. The unit netlists ran inside the RTL of `um_mdp` on RTL before the
  release (before the file splits, the shared modules and the `CQ_CONS`
  range check), and were not rerun on the release RTL.
- The record progress bound of the job queue (`rec_progress`) is proved
  only at the reduced size (4 table entries, dispatch depth 4, record
  bursts of 4), with a bound of 36 counted cycles. The bound of 64 that the
  simulation checks at full size is not proved. The ordering proof is
  unbounded only at the same reduced size, and its ring-wrap cover runs
  with ring 0 only, every request answered at once and no aborts or
  errors.
- Two of the planted bugs of the job queue proof (F17 of `assembly` and F19
  of `collect`) fail the induction step only from states that the design
  cannot reach, so they do not show that their group catches the bug in a
  real run. `assembly` has a second bug (F25) that a bounded check reaches
  from reset. F24 and F27 were not run from reset long enough to reach
  them, so they too are caught only in the induction step. Each group has one or two planted bugs, which shows that it
  can fail, not that it catches every fault it describes.
- The coverage simulator counts nothing inside package functions, so the
  sequence generators of `rtl/um_seq_*_pkg.sv`, `rtl/um_step_pkg.sv` and
  `rtl/um_step_desc_pkg.sv` (about 1,800 lines) are outside the coverage
  figures. They are checked by `unit/um_seq`, `unit/um_seq_evd`,
  `unit/um_seq_pack` and the bit-exact top-level tests of every mode. The
  coverage build with the PEs as hierarchical blocks crashes at time 0
  after a test that skips itself (the 546-job slot and the long random
  seeds without `UM_LONG=1`), and `make coverage` counts such a run as
  skipped.
- The top-level tests run on a compiled two-state build, which does not
  check the sequence operators `or`, `within` and `[->N]` (the RTL uses
  none) and in which `$isunknown` checks cannot fire inside the design.
  `RANDOM_START=0` runs them event-driven from X instead.
- The read engine of `um_ld` relies on
  `um_jobq` to end every descriptor burst at a 4 KB boundary. That is
  proved at the output of `um_jobq`, and the read engine's own bursts are
  checked in simulation only.
- The enables and write masks of the register-file macros are taken as
  active high, because the platform's Liberty files give no polarity and
  its Verilog views disagree with their LEF. The project's macro models
  make the same assumption, so no simulation can show a wrong polarity,
  which would corrupt every memory write. The polarity of the macros used
  for a tape-out must be confirmed from their own documentation. The one
  Liberty file of each macro serves both corners. The store buffer's 32x46 macros use 16 of
  their 32 words.
- M43 (scalar-file reads of `um_ctx` without the step's valid bit) is
  proved equivalent only on the steps that the issue stage builds and only
  for lanes whose valid bit is set. That the PEs ignore the operands of
  invalid lanes was not proved, and neither was the case of a reset shorter
  than the issue pipeline.
- The 8x8 GMD rate meets its target on every batch measured, with 2.3 cycles
  per matrix to spare on the worst (247.7 on the correlated batch of seed
  7301 at rho = 0.9, run seed 1, commit f7a5b48). Its jobs need 4.8 rounds
  on average, and the rate grows by about 18 cycles per matrix for each
  further round a job, so batches of more strongly correlated channels, or
  of ill-conditioned inputs whose jobs need 5 rounds or more on average,
  would miss. A batch whose jobs all need 8 rounds would need at least 255
  cycles per matrix by the depth budget of `doc/decompositions.rst`
  (Accuracy and schedule), and no such batch was run. A probe in a copy of the testbench,
  which no make target runs, found a step issued in about 85% of the
  cycles of a rho = 0.9 batch, so a shorter round gains a batch less than
  it saves a job run alone.
- In the second half of a GMD round, `EQU1` of the lowest node of K' can
  join the step of `EQA` of the highest node of K, and that step then waits
  for the `EQU0` step before it, which delays the rest of the round by up
  to about 26 cycles in the cases found (`doc/design_review.rst`, R27).
  Starting a new step at every `EQU1` group made the rho = 0.9 batches
  slower (254.3 to 254.9 cycles per matrix), so it was not built.
- `tests/test_rate.test_qrd4_rate` gives 11.77 and 11.63 cycles per matrix
  at run seeds 2 and 4 (commit 95f12c4), above the 11.53 and 11.43 that
  release 1.0 stated for those seeds, while seeds 1 and 3 went from 11.59
  and 11.36 to 11.32 and 11.19, and every seed meets the target of 12. The
  engine is faster at every seed: probes in a copy of the RTL, which no
  make target runs, showed the contexts of the same jobs released sooner
  at all four seeds. The figure is taken from the B handshakes of records 64 and 192, and the
  record path, with at most four record bursts in flight, runs at about
  three records a burst here, so the burst in which record 192 falls moves
  the figure by up to about 0.7. At seeds 2 and 4 that record waited 76 and
  80 cycles for a free burst. More record bursts in flight in `um_jobq` and
  `um_st` would take that wait away, and were not built. The test fails
  only above 12 or above the release figure of its seed, and CI runs seed
  1.
- The write forwarding of `um_ctx` takes a part of a word that a write
  leaves alone from the macro, and when the other part lands at the end of
  the read cycle that macro read meets the write. The project's macro model
  returns the old bits outside the write mask there, but the real macro
  need not, so `um_ctx` asserts that no operand and no store step uses such
  a part (`ctx_part_collision`), which no test has fired. A sequence that
  needed such a read would need a stall or a full-word write. Forwarding
  into store steps is exercised only by `unit/um_seq` (`um_ctx_direct`),
  because store steps wait for the last write of their context.
- `tests/test_abort.test_abort_gmd_equalization` places GMD jobs in their
  equalization rounds from the ports alone, with bounds from the model's
  group sequence and the step rules of `doc/core.rst`. It allows 16 cycles
  from the B handshake of a `CTRL` write until the abort reaches the
  sequencer, which the interface does not state, needs the block to repeat
  a pass cycle for cycle after a reset, runs with the memory answering in
  order, and does not show that every order-8 context is free after the
  aborts. The random regression's aborts are not counted by GMD phase.
- The random regression writes `TOL` and the coalescing registers only
  before the traffic of each phase. It checks the completion interrupt's
  timing with a 48-cycle allowance of its own, because the interface gives
  no latest time for publishing a record, and it does not measure the
  arbitration shares after its `WEIGHT` writes. Its re-read faults fall in
  the first 4 KB burst of the input only.
- A `CQ_CONS` write is checked against `CQ_PROD` in its commit cycle. A
  write in the cycle in which `CQ_PROD` advances is checked in
  `unit/um_regs` only, because the top-level bench cannot place it.
  `tests/test_rings.test_abort_stale_cq_cons` allows 64 cycles from the
  last record's B handshake to `ABORT_DONE`, an allowance of the bench,
  because the interface gives no latest time for the end of an abort.
- `tests/test_counters` moves a counter clear across its event by one-cycle
  steps at the ports. `unit/um_regs` places events around the clear's
  commit cycle at the unit's ports and fails a design that counts one
  cycle later. It cannot tell such a design from one that also drops the
  increment of the clear's own cycle, because the interface leaves free
  the cycle in which a count becomes readable.
- The packer's rule that stops a step on a direction bank or entry alone is
  checked on crafted candidates in `unit/um_seq_pack`, because no sequence
  of any mode reaches it.
- An 8x8 EVD job alone needs more compute steps than
  `doc/decompositions.rst` estimates: the reduction packs into 85 steps
  against 74 (`unit/um_seq_evd`, run by `make test`, prints the count),
  because a left-basis element takes the pending bit of the
  value element with the same row and column, which orders consecutive
  reduction groups. Results are not affected.
- In the GMD model, 11 of 20 stress matrices of condition 1,000 with seven
  equal singular values miss the 2^-11 diagonal bound, because the rounding
  of each pair operation collects in the last diagonal element. The
  300-matrix set of the requirements is not affected.
- The re-read rule (no context freed or started while its re-read is
  pending) is proved on the sequencer alone, with its packer, issue and
  write stages and its generator state cut free (`make formal`, task
  `um_seq_reread`, at 4 contexts; at 32 contexts in `make formal-open`).
  It assumes that the load unit answers only the re-read it accepted,
  which is checked in simulation only, and that the allocator cannot claim
  a context that the sequencer has not freed, which follows from the
  allocator proof but is not proved together with it.
- A GMD re-read has no staging slot of its own. Jobs that wait for a
  context never hold more than 15 of the 16 slots, and a re-read goes
  ahead of new jobs, so it takes a slot at once or after a job that
  already has its context has loaded. This is checked in simulation, not
  proved.
- The EVD model's `chain` counts one value PE more than the
  specification's table for `CHAIN(i)`. This changes only the step counts
  that the accuracy study prints, not any result.
- `sw/include/um_mdp_regs.h` was checked against the RTL field by field by
  reading, and it compiles as C99 and C++, but no test includes it. The
  top-level bench keeps its own register map.
- The GMD rank test's margins, 3 exponent steps below the threshold for
  exactly singular inputs and 2 above it for inputs of condition at most
  1,000 at the reset value of `TOL.RANK_SHIFT`, are measured on the sets of
  the rank study (`make gmd-rank-study`, commit 4659b62), not proved. The
  exponent recurrence can lie up to 1.34 steps below log2 of the input's
  smallest over its largest singular value, and inputs of condition 2^14
  and above can fall back at the reset value (7 of 40 order-8 matrices at
  2^14, 38 of 40 at 2^15). A shift of 16 or more lets some singular inputs
  through. The random regression draws shifts from 12 to 16.
- `um_gmd` finds each superdiagonal element of B by its bank and word bits
  alone, which holds because every value write of a GMD context lands in
  its own quarters. That is checked for EVD contexts by `um_evd` and not
  checked for GMD. The writeback data port of `um_gmd` (`wb_data_i`)
  carries the whole value writeback (all 16 banks), of which about 100
  bits are used, so the unit's layout carries about 900 input pins on it
  that synthesis leaves unconnected. The term of the rank test that flags a zero diagonal
  element never decides on normalized inputs, because such an element
  already brings the recurrence below the threshold.
- The assertions that look back n clock edges are guarded by a record of
  the edges since the last reset (`UM_ASSERT_EDGES` of
  `rtl/um_assert.svh`), so each of them is off for its first n edges after
  every reset, up to 30 for the PE latency checks. The compiled top-level
  build tests `disable iff` only at clock edges, and the guard is what
  stops attempts that began before a reset without an edge there. No check
  enforces the guard on a new assertion.
- The layouts time minimum delays at every unit port with the defaults of
  `syn/um_mdp.sdc`. A driver's minimum output delay of 20 ps lets its port
  change 30 ps after the clock, while the receiver's minimum input delay of
  50 ps assumes 50 ps, so the receiver's hold check at a port can be up to
  20 ps optimistic. Matching them would mean laying out every unit again,
  which was not done.
- SVD is not part of this release. The bit-exact model has an SVD mode of
  its own (`dv/model/um_model/svd.py`), which the top-level model does not
  use, and `make svd-study` runs its accuracy study. The study shows that
  the planned node rule leaves fill-in when a block's two singular values
  round to the same word, that pairs of very small singular values never
  pass the relative convergence test, and that ordering rounds are not
  bounded by N + 2 with equal values, so the target stays exit 1 until the
  specification changes (see `dv/model/studies/README.rst`).
