Mutant runs
===========

The mutant table shows whether the tests notice a fault in the RTL. Each row
of ``dv/mutants/mutants.tsv`` is a deliberate test bug: one line of one unit
file, changed by one operator. The scripts apply a row to a copy of ``rtl/``
under ``build/`` and run the row's test against that copy. The design in
``rtl/`` never holds a mutant, and no switch in the design selects one.

Drawing the table
-----------------

``dv/mutants/draw.py`` drew the first 30 rows with the settings in
``dv/mutants/draw.conf`` (seed 3719, 30 rows). The candidates are the lines
of every ``rtl/um_*.sv`` except the packages and ``um_mdp.sv``, which only
connects the units, to which at least one operator applies. Comments,
declarations, ports, parameters, assertions and lint sinks are never drawn.
A line counts as control logic when it names a handshake, state, counter,
pointer or flag, or holds a condition or a comparison. Of the 1,403
candidate lines of the first draw, 935 were control logic. The RTL of the
third draw had 1,957 candidate lines, 1,386 of them control logic.

``shuf`` draws 15 lines of each class, reading its random bytes from a
stream made from the seed. The operator of each line is picked from those
that apply to it by a hash of the seed, the file and the line. Running
``draw.py`` again with the same settings on the same RTL gives the same
rows, and it refuses to overwrite the table. A later draw adds rows with
``--append``, so that the rows already drawn keep their numbers, and can be
limited to some units with ``--units``. Every draw is listed with its seed in
``draw.conf``.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq-to-ne``, ``ne-to-eq``
     - ``==`` and ``!=`` swapped
   * - ``and-to-or``, ``or-to-and``
     - ``&&`` and ``||`` swapped
   * - ``lt-to-le``, ``gt-to-ge``, ``ge-to-gt``
     - Comparison bound moved by one
   * - ``plus-to-minus``, ``minus-to-plus``
     - ``+`` and ``-`` swapped
   * - ``invert-if``
     - Condition of an ``if`` negated
   * - ``flip-constant``
     - A ``1'b0`` made ``1'b1`` or the reverse
   * - ``drop-d-term``
     - Last term of a ``_d`` assignment removed

The test column first named the unit's own testbench, or
``tests/test_qrd`` for ``um_ld`` and ``um_st``, which have none. Where that
test let a mutant through, or took too long for CI, the column now names
the fastest test that was seen to kill the mutant. The results below give
both.

Running the rows
----------------

``make mutants`` runs the rows of the units listed in
``dv/mutants/enabled.txt``. You can also run every row, chosen rows, or
chosen rows against another test, and keep the outcome of each row::

   python3 dv/mutants/run.py --all --work build/mut/run --results build/mut/results.tsv
   python3 dv/mutants/run.py M14 M22 --test tests/test_regs.test_read_write

Each named test is first run on the unchanged design, and a row whose test
fails there is not run. The rows of a test start as soon as it has passed
there, longest first by the times in ``dv/mutants/results.tsv``. A unit
testbench is stopped at its first error line, since the test runner fails
it on any such line, so a row that a testbench kills early ends early. A row ends with one of these outcomes.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
   * - killed
     - The test failed, including a failure by its cycle watchdog or by an
       assertion of the design
   * - equivalent
     - The test passed and the row's equivalence proof passed
   * - survived
     - The test passed and there is no proof, or the proof did not pass
   * - does not build, line gone
     - The copy does not compile, or the drawn line is no longer in the file
   * - timed out, could not run
     - The wall-clock limit was reached, or the run gave no result. Neither
       is a kill.

``make mutants`` fails on a row that is neither killed nor equivalent,
unless the row is a survivor waived in ``dv/mutants/waivers.txt``. At most
two survivors may be waived.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row that survives is run through its proof when
``dv/mutants/equiv/ID.eqy`` or ``ID.sby`` exists. ``dv/mutants/equiv.py``
lays out ``gold/`` (``rtl/`` as it is), ``gate/`` (the mutated copy) and
``equiv/`` (the proof files), then runs eqy or SymbiYosys in that folder.
For a SymbiYosys miter the mutated module is renamed with the suffix
``_mutant`` so that both versions can be instantiated side by side. A
SymbiYosys job can hold several tasks, each of which runs in a folder
``sby_TASK`` of its own, and the row counts as equivalent only when every
task ends in PASS. You can run a proof alone::

   python3 dv/mutants/equiv.py M26 --work build/mut/equiv

Units in CI
~~~~~~~~~~~

``make mutants`` runs the rows of every unit whose own testbench passes:
``um_regs``, ``um_jobq``, ``um_alloc``, ``um_pe``, ``um_seq``, ``um_gmd``,
``um_evd``, ``um_ld`` and ``um_st``, and of ``um_ctx``, whose rows run in
``unit/um_seq``. Every unit of the table is therefore in
``dv/mutants/enabled.txt``.

Each named test first needs a baseline on the unchanged design.
``run.py`` takes it from ``build/test/report.json`` when ``make test``
passed that test there on the same sources, with the same seed and the same
simulator choice, and otherwise runs the test itself. CI runs ``make
mutants`` after ``make test`` for that reason. A test has a wall-clock limit
of 900 s (``--timeout``) and a proof one of 1,800 s (``--proof-timeout``),
and reaching either is never a kill or a proof.

``make mutants JOBS=3`` took 310 s wall on the 44 rows of commit
``95f12c4``, with the baselines taken from ``make test`` where it had run
the same test (see the results below). The longest rows are the proofs of
M48 and M43 (about 200 s for the two tasks of M43, which run side by
side), and the proof of M37 with the whole of ``unit/um_pe/test_pe``.

Changes since the draw
----------------------

Two things changed the table after the first results were taken. The
Verible formatting split the line of M19 over several lines, so ``run.py``
now matches a row's statement without white space and across the lines of
one statement, and M19 still applies. The packing of ``um_seq`` then moved
into a constant table, and the line of M17 (``open = 1'b0;`` in
``um_seq_pack.sv``) left that file, so M17 left the table. A second draw
(seed 3720, two rows, one of each class, noted in ``draw.conf``) added M31
in ``um_ld_ctl.sv``, killed by ``tests/test_qrd.test_special_inputs``, and
M32 in ``um_seq_issue.sv``, which survives. M32 only weakens the input of
the assertion ``seq_no_bank_twice``, and the pack table never builds a step
that uses a bank twice, so no test can reach it. It is the second waiver.
With these changes the table has 31 rows: 27 killed, 1 proved equivalent by
eqy (M19), 1 proved equivalent by a SymbiYosys miter (M26) and 2 waived (M13
and M32), the figures of the last run of each row.

The sequencer was then rebuilt around a per-context generator and a
run-time packer, and the store unit's AXI outputs and record buffer were
registered. The lines of M05, M13, M21, M28 and M32 (``um_seq``) and of M06
and M07 (``um_st``) are gone, so those rows left the table, and with M13 and
M32 their two waivers. The table now has 24 rows, fewer than the 30 that the
requirements ask for, and the new lines of ``um_seq``, ``um_gmd`` and
``um_seq_pivot`` have no rows. They are left to a later draw with
``--append``. A run of all 24 rows on that release
(``run.py --all --jobs 3``) killed 21,
found 2 equivalent as before (M19, M26) and left M09 alive. M09 now sits on
a reset line of the rebuilt sequencer, where it holds ``commit_valid_q`` at
1 through reset. Its waiver gives the reason: the unreset commit registers
load constant values during reset, so the extra commit changes nothing. It
is equivalent by reading and not proved, and the assertion
``seq_idle_until_start`` was added to ``um_seq`` while looking for a test
that kills it.

The sequencer's issue and write halves were then restructured, the step
package was split, and GMD of every order, EVD and the SCALE and CROTZ
operations were added. Every row was checked against this RTL. M09 moved
from ``um_seq.sv:690`` to line 754, where its text is the only match in the
file, so the row now points to line 754. The line of M29
(``rest_rows[QUOT_W+1] = REST_W'(1);`` in ``um_pe_hexp.sv``) is gone, because
the offset row of the remainder now comes from ``offset_q3``, so M29 left
the table. The other rows still sit on their drawn lines (M19 as a
statement over five lines).

That left 23 rows. A third draw (seed 3721) added M32 to M41 with one call
of ``draw.py --append --units`` for each unit whose lines were rebuilt or
are new: four rows in ``um_seq`` and two each in ``um_pe``, ``um_gmd`` and
``um_evd``. Each call takes half its rows from control logic by the rule
above, so M32, M33, M36, M38 and M40 are control logic and the other five
are not. The table was written before any of these rows was run. It now
has 33 rows. Note that ``draw.py`` numbers new rows after the highest row
left in the table, so the M32 of this draw (in ``um_seq_issue.sv``) is not
the M32 of the second draw, which left the table before.

The test of each new row was first the unit's own testbench. After the
runs, rows moved to faster tests that were seen to kill them: the rows of
``um_ld`` to ``unit/um_ld/test_ld``, M11, M24 and M25 to ``unit/um_st``, and
M32 to M35 to ``unit/um_seq_evd``. M03 stays on
``tests/test_qrd.test_special_inputs``. Its mutant fails assertions of
``um_st_resv`` and ``um_st_axi`` in every cycle of ``unit/um_st``, and that
run was stopped after about 4 minutes without a result. M09 moved to
``unit/um_seq_evd``, which it survives as it survives ``unit/um_seq``.

The memories were then moved into register-file macros. The lines of M01
and M30 (``um_ld_stage.sv``) and M03 (``um_st_buf.sv``) moved, so their rows
were pointed to lines 69, 71 and 154, and all three were run again and killed.
``um_ctx`` had no row and the issue, write and pack stages of ``um_seq`` had
few, so two more draws with seed 3722 were written to the table before any
of their rows ran: M42 to M45 with ``--units um_ctx`` on the rebuilt
context memory, and M46 to M51 with ``--files um_seq_issue.sv
um_seq_write.sv um_seq_pack.sv``. The second draw found no line of
``um_seq_pack.sv``. The rows of ``um_ctx`` name ``unit/um_seq``, whose
testbench holds the context memory. M44 sits on the last line of a
function header, which the draw took for code because the line holds no
keyword of a declaration. It stays in the table as drawn. The line of M43
later moved from 130 to 147 of ``um_ctx.sv``, where its text was the only
match in the file, so the row was pointed to line 147.

Results
-------

``dv/mutants/results.tsv`` holds the outcome of every row against the test
named in the table, as the last run below gave it. The earlier runs on this
RTL, all with seed 1, were these:

* ``run.py --all --jobs 3`` with the tests the table named then (2,086 s at a load
  of 20 to 30). It killed 28 rows, proved M19 and M26 equivalent and left
  M09, M37 and M38 alive. The proof of M38 then covered the whole of
  ``um_gmd`` and was stopped by the 900 s limit. M38 has since left the
  table (see below).
* ``run.py ROWS --test unit/um_ld/test_ld`` for the rows of ``um_ld``, and
  ``--test unit/um_st`` for M11, M24 and M25.
* ``run.py M09 M32 M33 M34 M35 --test unit/um_seq_evd`` (423 s with two
  jobs).
* ``run.py M37 M38`` with the cut proof of M38, which proved it equivalent.

Later runs, after the macro change and the redraw:

* ``run.py M37`` with its new proof (350 s with the baseline, one job).
* ``run.py M42 M43 M44 M45 M01 M03 M30 --jobs 2`` (1,214 s), then
  ``equiv.py M45`` and ``run.py M43 --test unit/um_seq_evd``.
* ``run.py`` on M46 to M51 against ``unit/um_seq``, partly in two runs side
  by side, at a load of about 40. Most of them ran on the sequencer before
  its one-hot select change. Their lines did not move with it, and they
  were not run again on it.
* ``run.py M09 M12 M14 M15 M16 M18 M22 M23 --jobs 2`` after the sequencer,
  job-queue and register changes moved their lines, with M09 on
  ``tests/test_reset.test_one_cycle_reset``.
* ``make mutants JOBS=4`` on commit ``2f6413e`` (848 s wall, 61 minutes
  of processor time, on 8 cores shared with other runs). M19's line is
  gone, M09 survived ``tests/test_reset.test_one_cycle_reset``, and every
  other row was killed, proved equivalent or waived as before. M09 was then
  run against ``unit/um_seq`` with ``run.py M09 --test unit/um_seq`` and
  killed.
* ``run.py M01 M04 M08 M20 M30 M31 --test
  unit/um_ld/test_ld.test_evd_hermitian_part`` (134 s with one job at a load
  of about 30). The single test killed all six rows, in 11 to 51 s each,
  where the whole of ``unit/um_ld/test_ld`` had taken 20 to 171 s. These
  rows now name that test. M26 stays on the whole module, because a row moves
  only to a test that was seen to kill it, and M26 is equivalent.
* ``run.py M36 --test unit/um_pe/test_pe.test_cvec_quadrants`` (80 s with
  its baseline). The single test killed M36 in 39 s, where the whole of
  ``unit/um_pe/test_pe`` had taken 161 s, and M36 now names it. M37 stays on
  the whole module, because it is equivalent.
* ``equiv.py M44 --work build/mut/equiv`` with the proof of M44 as it now
  stands (273 s wall and 122 s of processor time at a load of about 25),
  and the same script with the gate copy that takes the next bank, which
  failed as it should.
* ``equiv.py M43 --work build/mut/equiv --timeout 1500``. The ctx task
  passed (253 s wall for the job). The issue task of that run used a cut of
  the issue stage that did not keep the issue register, failed, and was
  dropped. The issue task as it now stands had passed in an earlier run of
  the same command (896 s wall and 331 s of processor time at a load of
  about 25, most of it reading the issue stage). The ctx task with the
  assumption on the steps removed (``sby ... M43.sby ctx`` on a copy) failed
  at step 3 on a scalar operand of a basis PE (98 s). With the solvers
  yices or boolector in place of bitwuzla, or with ``abc pdr``, the ctx task
  had not finished when it was stopped after 5 to 7 minutes.
* ``make mutants JOBS=2`` on commit ``c5e7c9e`` (561 s wall, 29 minutes of
  processor time, at a load of about 10 on 8 cores). Every baseline ran
  here, because the worktree had no test report. It killed 31 rows and
  proved 6 equivalent, M43 in 266 s and M44 in 124 s, each with its test.
  In the job of M43 the issue task took 221 s wall and the ctx task 230 s,
  side by side. ``dv/mutants/results.tsv`` holds the outcome of this run
  for every row but those of the runs below.
* ``run.py M32 M33 M48 M49 M51 --jobs 2`` after these five rows were put
  back (145 s wall, both baselines run here, at a load of 5 to 9 on 8
  cores). It killed M32, M33, M49 and M51 in 2 to 5 s each and proved M48
  equivalent (126 s with its test, 113 s of it the proof).
  ``dv/mutants/results.tsv`` holds these five outcomes. The whole of ``make
  mutants`` was not run again with them.
* ``run.py M52 M53 M54 M55 --jobs 2`` on commit ``ab2859a``, the commit
  that wrote these rows into the table (2 s wall with the baseline of
  ``unit/um_gmd`` run here, at a load of about 4 on 8 cores). The testbench
  killed each row within 1 s: M52 by the assertion ``dec_answer_asked``,
  M53 by ``gmd_test_once``, M54 by a wrong target in a plan payload and M55
  by a wrong conversion, which the testbench checks in its first cycle.
* ``run.py M02 M03 M04 M15 M20 M37 --jobs 2`` on the same commit, after
  these rows were pointed to their moved lines (107 s wall, every baseline
  run here). It killed the five rows in 1 to 3 s each and proved M37
  equivalent again (56 s with its test). The whole of ``make mutants`` was
  not run on this commit.
* ``make mutants JOBS=3`` on commit ``95f12c4``, with write forwarding in
  ``um_ctx`` and the answer pick of the packer (310 s wall, 23 minutes of
  processor time, at a load of about 10 on 8 cores). Every baseline but
  those of ``unit/um_ld/test_ld.test_evd_hermitian_part`` and
  ``unit/um_pe/test_pe.test_cvec_quadrants`` was taken from the report of
  ``make test`` on the same sources. It killed 38 rows and proved 6
  equivalent. In the job of M43 the ctx task took 153 s and the issue task
  194 s, side by side, M44 took 59 s and M45 23 s. ``run.py`` found the
  texts of M09, M42, M43, M44 and M45 at their moved lines (see below).
  ``dv/mutants/results.tsv`` holds the outcome of this run for every row
  but M40 and M52 to M54.
* ``run.py M40 M52 M53 M54 --jobs 2`` after the start handshake and the tag
  select moved into ``um_gmd`` and ``um_evd`` (3 s wall with both
  baselines run here). It killed each row within 1 s, M40 and M52 by
  ``dec_answer_asked``, M53 by ``gmd_test_once`` and M54 by a wrong target
  in a plan payload. ``dv/mutants/results.tsv`` holds these four outcomes.
  ``run.py M41 M55`` on the same sources killed both rows, whose
  testbenches had changed, and their rows keep the outcomes above. The
  whole of ``make mutants`` was not run again.

M19 left the table, because the PE retiming rewrote its line of
``um_pe_norm.sv``. M32, M33, M48, M49 and M51 were taken out later, when
the read stage of ``um_seq_issue.sv`` renamed the registers on their lines
(``head_q`` became ``place_q``, and the placed lanes ``vpe`` and ``bpe``
became the registers ``vpe_q`` and ``bpe_q``). Their statements are still
in the file under the new names, so these rows had moved, not left, and
they are back in the table with their own numbers, operators and tests.
The old text of each now reads as the file does, and the new text makes
the same change on the renamed operands. M32 points to line 278, M33 to
229, M48 to 270 (the second line of its statement, as before), M49 to 169
and M51 to 166. The proof of M48 and its miter are back too, and the proof
now also reads ``um_seq_place.sv``, which places the lanes of both halves.

The sequencer was then split into modules (see doc/core.rst, Sequencer
modules). The line of M09 moved with the select stage from
``um_seq.sv:800`` to ``um_seq_select.sv:195``, where its text is the only
match in the file, so the row now points there. ``python3 dv/mutants/run.py
M09 --jobs 1`` on the split RTL passed the baseline of ``unit/um_seq`` and
killed M09 in 29 s with the same assertion, ``seq_idle_until_start``, which
now sits in ``um_seq_ctx``. The other rows of the table are in files that the
split did not change.

The rank test of the GMD unit was then rebuilt around the exponent
recurrence of the bidiagonal. The statements of M38 (the ``joined.low``
compare of the span merge in ``um_gmd.sv``) and M39 (the ``quad_q1`` merge)
were removed with the old rank test, so both rows left the table, as the
rule allows for a row whose line is gone. The proof of M38
(``equiv/M38.eqy`` and its cut script ``equiv/span_cut.ys``) left with it.
``um_gmd`` then had no row, so a new draw (seed 3723, four rows, listed in
``draw.conf``) added M52 to M55 with ``draw.py --append --units um_gmd``.
It found 141 candidate lines in the unit, 106 of them control logic, and
took M52 and M53 from control logic and M54 and M55 from the rest. The
table was committed before any of these rows was run, and each names
``unit/um_gmd``.

Every row was checked against this RTL with the ``locate`` step of
``run.py``. Six statements had moved with earlier changes to their files
(M15 with the changed assertions of ``um_jobq.sv``), and ``run.py`` had
applied those rows at the nearest match. Their rows now point to the new
lines: M02 to ``um_jobq_table.sv:189``, M03 to ``um_st_buf.sv:188``, M04 to
``um_ld_beat.sv:584``, M15 to ``um_jobq.sv:257``, M20 to
``um_ld_beat.sv:530`` and M37 to ``um_pe_hexp.sv:36``. Each text is the only
match in its file. The other rows sit on the lines the table names.

Write forwarding was then added to the context memory, in
``um_ctx_fwd.sv``, and the pending bits of the sequencer clear two cycles
earlier. The statements of M42, M43, M44 and M45 moved down ``um_ctx.sv``
and that of M09 down ``um_seq_select.sv``, so their rows now point to
``um_ctx.sv`` lines 483, 259, 188 and 533 and ``um_seq_select.sv:199``. Each
text is the only match in its file. The read enable of M43 now also sets
the forwarding selects of its scalar bank, and the operands of M44 now
come through the forwarding multiplexers, so the proofs of M43, M44 and
M45 read ``um_ctx_fwd.sv`` from ``rtl/`` for both copies, and all three
passed again. No row left the table.

The AND of the start valid and ready, and the select of the source tags of
the scalar writes, then moved from ``um_mdp`` into ``um_gmd`` and
``um_evd``, which took new ports. The statements of M40, M52, M53 and M54
moved down their files, so their rows now point to ``um_evd.sv:103`` and
``um_gmd.sv`` lines 463, 532 and 297. Each text is the only match in its
file, and no mutated statement changed.

Of the 44 rows, 38 are killed and 6 are proved equivalent (M26, M37, M43,
M44, M45 and M48), by the last run of each row. No survivor is waived. 23
rows are control logic by the rule above (M01 to M15 of the first draw as
far as they remain, M31, M32, M33, M36, M40, M42, M43, M46, M47, M48, M52
and M53) and 21 are not.

.. list-table::
   :header-rows: 1
   :widths: 6 9 22 13 30 20

   * - Row
     - Unit
     - Line
     - Operator
     - Test
     - Result
   * - M01
     - um_ld
     - ``um_ld_stage.sv:69``
     - invert-if
     - ``unit/um_ld/test_ld.test_evd_hermitian_part``
     - killed
   * - M02
     - um_jobq
     - ``um_jobq_table.sv:189``
     - eq-to-ne
     - ``unit/um_jobq``
     - killed
   * - M03
     - um_st
     - ``um_st_buf.sv:188``
     - and-to-or
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M04
     - um_ld
     - ``um_ld_beat.sv:584``
     - ne-to-eq
     - ``unit/um_ld/test_ld.test_evd_hermitian_part``
     - killed
   * - M08
     - um_ld
     - ``um_ld_herm.sv:233``
     - flip-constant
     - ``unit/um_ld/test_ld.test_evd_hermitian_part``
     - killed (assertion ``herm_result_checking``)
   * - M09
     - um_seq
     - ``um_seq_select.sv:199``
     - flip-constant
     - ``unit/um_seq``
     - killed (assertion ``seq_idle_until_start``)
   * - M10
     - um_alloc
     - ``um_alloc.sv:62``
     - eq-to-ne
     - ``unit/um_alloc``
     - killed
   * - M11
     - um_st
     - ``um_st_axi.sv:267``
     - invert-if
     - ``unit/um_st``
     - killed
   * - M12
     - um_regs
     - ``um_regs_ring.sv:210``
     - and-to-or
     - ``unit/um_regs``
     - killed
   * - M14
     - um_regs
     - ``um_regs_ring.sv:232``
     - invert-if
     - ``tests/test_regs.test_coalescing``
     - killed
   * - M15
     - um_jobq
     - ``um_jobq.sv:257``
     - and-to-or
     - ``unit/um_jobq``
     - killed
   * - M16
     - um_jobq
     - ``um_jobq_fetch.sv:194``
     - minus-to-plus
     - ``unit/um_jobq``
     - killed
   * - M18
     - um_regs
     - ``um_regs_ring.sv:153``
     - flip-constant
     - ``unit/um_regs``
     - killed
   * - M20
     - um_ld
     - ``um_ld_beat.sv:530``
     - flip-constant
     - ``unit/um_ld/test_ld.test_evd_hermitian_part``
     - killed
   * - M22
     - um_regs
     - ``um_regs_ring.sv:171``
     - flip-constant
     - ``tests/test_regs.test_read_write``
     - killed
   * - M23
     - um_regs
     - ``um_regs_ring.sv:431``
     - flip-constant
     - ``unit/um_regs``
     - killed
   * - M24
     - um_st
     - ``um_st_gen.sv:184``
     - flip-constant
     - ``unit/um_st``
     - killed
   * - M25
     - um_st
     - ``um_st_gen.sv:201``
     - plus-to-minus
     - ``unit/um_st``
     - killed
   * - M26
     - um_ld
     - ``um_ld_herm_cmp.sv:123``
     - flip-constant
     - ``unit/um_ld/test_ld``
     - equivalent (SymbiYosys miter)
   * - M27
     - um_jobq
     - ``um_jobq_check.sv:48``
     - flip-constant
     - ``unit/um_jobq``
     - killed
   * - M30
     - um_ld
     - ``um_ld_stage.sv:71``
     - minus-to-plus
     - ``unit/um_ld/test_ld.test_evd_hermitian_part``
     - killed
   * - M31
     - um_ld
     - ``um_ld_ctl.sv:571``
     - minus-to-plus
     - ``unit/um_ld/test_ld.test_evd_hermitian_part``
     - killed
   * - M32
     - um_seq
     - ``um_seq_issue.sv:278``
     - drop-d-term
     - ``unit/um_seq_evd``
     - killed
   * - M33
     - um_seq
     - ``um_seq_issue.sv:229``
     - eq-to-ne
     - ``unit/um_seq_evd``
     - killed
   * - M34
     - um_seq
     - ``um_seq_write.sv:158``
     - flip-constant
     - ``unit/um_seq_evd``
     - killed
   * - M35
     - um_seq
     - ``um_seq_write.sv:277``
     - drop-d-term
     - ``unit/um_seq_evd``
     - killed
   * - M36
     - um_pe
     - ``um_pe_align.sv:57``
     - and-to-or
     - ``unit/um_pe/test_pe.test_cvec_quadrants``
     - killed
   * - M37
     - um_pe
     - ``um_pe_hexp.sv:36``
     - ge-to-gt
     - ``unit/um_pe/test_pe``
     - equivalent (SymbiYosys miter)
   * - M40
     - um_evd
     - ``um_evd.sv:103``
     - flip-constant
     - ``unit/um_evd``
     - killed
   * - M41
     - um_evd
     - ``um_dec_port.sv:79``
     - flip-constant
     - ``unit/um_evd``
     - killed
   * - M42
     - um_ctx
     - ``um_ctx.sv:483``
     - and-to-or
     - ``unit/um_seq``
     - killed
   * - M43
     - um_ctx
     - ``um_ctx.sv:259``
     - and-to-or
     - ``unit/um_seq``
     - equivalent (SymbiYosys miter and issue-stage proof)
   * - M44
     - um_ctx
     - ``um_ctx.sv:188``
     - minus-to-plus
     - ``unit/um_seq``
     - equivalent (SymbiYosys, combinational miter)
   * - M45
     - um_ctx
     - ``um_ctx.sv:533``
     - flip-constant
     - ``unit/um_seq``
     - equivalent (SymbiYosys miter)
   * - M46
     - um_seq
     - ``um_seq_write.sv:213``
     - invert-if
     - ``unit/um_seq``
     - killed
   * - M47
     - um_seq
     - ``um_seq_write.sv:266``
     - invert-if
     - ``unit/um_seq``
     - killed
   * - M48
     - um_seq
     - ``um_seq_issue.sv:270``
     - minus-to-plus
     - ``unit/um_seq``
     - equivalent (SymbiYosys miter)
   * - M49
     - um_seq
     - ``um_seq_issue.sv:169``
     - plus-to-minus
     - ``unit/um_seq``
     - killed
   * - M50
     - um_seq
     - ``um_seq_issue.sv:243``
     - flip-constant
     - ``unit/um_seq``
     - killed
   * - M51
     - um_seq
     - ``um_seq_issue.sv:166``
     - plus-to-minus
     - ``unit/um_seq``
     - killed
   * - M52
     - um_gmd
     - ``um_gmd.sv:463``
     - and-to-or
     - ``unit/um_gmd``
     - killed
   * - M53
     - um_gmd
     - ``um_gmd.sv:532``
     - eq-to-ne
     - ``unit/um_gmd``
     - killed
   * - M54
     - um_gmd
     - ``um_gmd.sv:297``
     - plus-to-minus
     - ``unit/um_gmd``
     - killed
   * - M55
     - um_gmd
     - ``um_gmd_fix.sv:31``
     - flip-constant
     - ``unit/um_gmd``
     - killed

Survivors
---------

M26 (``um_ld_herm_cmp``)
   The mutant resets ``over_o`` to 1. ``valid_o`` resets to 0, ``over_o``
   is written in every cycle out of reset, and ``um_ld_herm`` reads
   ``over_o`` only together with ``valid_o``. ``equiv/M26.sby`` proves by
   k-induction (depth 8) that both versions give the same ``valid_o``, and
   the same ``over_o`` whenever ``valid_o`` is set. This is a SymbiYosys
   miter rather than eqy, because eqy pairs the registers of both versions
   and cannot relate two registers that differ only in their reset value.

M09 (``um_seq``)
   The mutant holds ``commit_valid_q`` at 1 through reset. It was waived as
   equivalent for resets of three cycles or more, which every test then
   gave. A reset of one cycle in traffic lets the extra commit change an
   idle context, and the assertion ``seq_idle_until_start`` fires.
   ``tests/test_reset.test_one_cycle_reset`` killed it in 88 s on an
   earlier RTL of this release, but on the release RTL the mutant survives
   that test, whose reset no longer falls in the cycle that matters. The
   one-cycle reset of ``unit/um_seq`` is placed right after a final compute
   step is selected and kills it (257 s), so the row now names
   ``unit/um_seq``, and its waiver is gone.

M43 (``um_ctx``)
   The mutant reads a scalar bank when the step is valid or names the bank,
   where the design needs both. It reads banks that a valid step leaves
   off, and banks that a step without ``step_valid_i`` names, so a bank's
   read register can hold another word than in the design. That word
   reaches a PE only if a valid lane takes a scalar from a bank that its
   step does not read. The issue stage rules this out: ``um_seq_issue``
   sets the read of each scalar bank from the OR over every operand of
   every placed lane that names it (the decode loop of its bank, scalar and
   direction reads), so each scalar operand of a step names a bank that the
   step reads, and both versions read that bank in that cycle.

   ``equiv/M43.sby`` has two tasks, and both must pass. The issue task
   (``issue_scalar_check.sv``) proves by k-induction (depth 3) that every
   scalar operand on the output of ``um_seq_issue`` names a bank whose read
   is set, for every lane and in every cycle. The ctx task (miter
   ``ctx_pe_miter.sv``) starts both versions of ``um_ctx`` in reset, assumes
   that the valid lanes of each valid compute step take scalars only from
   banks the step reads, and proves with the solver bitwuzla by k-induction
   (depth 4) that the PE inputs agree in their valid bits and, while valid
   is set, in their controls and operands. In the ctx task the memories are read models
   (``ctx_read_model.sv``): each read port gives a free word, and the proof
   script ties the word of the mutant's port to the same port of the
   design. Both copies see the same writes and read the same address, so
   every run of the real pair is also a run of the models. The direction
   word of a lane is not compared, because the mutated line does not reach
   it and the models start the two copies' direction registers at
   different values. With the assumption on the steps removed, the ctx
   task fails at step 3 on a scalar operand of a basis PE, which was checked
   by hand.

   The operands of lanes whose valid is clear can still differ. After a
   reset shorter than the issue pipeline, the placed lanes of
   ``um_seq_issue`` have no reset and can name a scalar bank while
   ``step_valid_i`` is low, and the mutant then reads where the design
   holds. The PEs are meant to take operands only together with valid,
   which was not proved here.

M44 (``um_ctx``)
   The mutant widens the ``scalars`` argument of ``pick_operand`` by two
   entries. The caller's eight entries fill the low ones, and the function
   indexes the array with three bits, which cannot reach the added entries.
   ``pick_operand`` is called only where ``vpe_in_d`` and ``bpe_in_d`` are
   formed, so ``equiv/operand_cut.ys`` cuts each version of ``um_ctx`` down
   to the logic that forms these two signals. The registers and macro
   outputs that feed it become free inputs. The register-file macros are
   read as black boxes from their port stubs in ``rtl/lint`` for that. ``equiv/M44.sby`` joins the two cuts in a
   combinational miter, whose outputs are the two signals. Optimization
   merges the logic that both sides share, which leaves the mismatch output
   constant, and the solver then proves it at once. The same job with a gate copy
   that takes the scalar from the next bank (index plus one) keeps the
   mismatch logic and fails, which was checked with Yosys's ``sat`` on the
   same script. An eqy proof of the PE input registers had not finished
   before: as one partition it was stopped after 15 minutes, and split into
   3,520 partitions it took about 9 s a partition.

M45 (``um_ctx``)
   The mutant resets ``wb_decide_q`` to 1. It drives only
   ``wb_data_o.decide``, which the deciding units sample only together with
   ``wb_data_o.valid``, and ``valid`` resets to 0. ``equiv/M45.sby`` (miter
   ``ctx_wb_miter.sv``) starts both versions of ``um_ctx`` in reset and
   proves by k-induction (depth 4) that ``wb_o`` and ``wb_data_o.valid``
   agree, and ``wb_data_o.decide`` whenever ``valid`` is set. The other
   write-back fields come from registers without a reset, from which the
   proof would start the two copies at different values, so they are not
   compared. The miter was checked to fail when ``decide`` is compared
   without ``valid``.

M48 (``um_seq_issue``)
   The mutant selects ``place_q.layout.quarter[QUARTER_W+1:LANE_HI_W]``,
   two bits past the top of the 6-bit field. The word it builds is
   assigned to the 6-bit ``word`` field (``WORD_W`` and ``QUARTER_W`` are
   both 6), so the two extra bits are cut off and the word is the same.
   ``equiv/M48.sby`` proves it with a miter of the two issue stages
   (``equiv/issue_miter.sv``), both started from reset, whose outputs must
   be equal in every cycle after it. After flattening, both copies reduce
   to the same logic. The proof takes about 2 minutes and 2.5 GB, nearly
   all of it in Yosys reading and optimizing both copies, and the solver
   answers within a second. An eqy job of the same unit did not finish
   partitioning within 800 s on the RTL before the read stage. The miter
   was checked to fail, in its base case at step 2, with the operand-order
   mutant M49 in place of M48.

M37 (``um_pe_hexp``)
   The mutant moves an exponent of exactly 123 from the exact path to the
   small path. The two versions differ only in the comparison that sets
   ``exact``, and that comparison gives the same value for every other
   exponent. ``um_pe_hexp`` is a pipeline without feedback, in which each
   output is formed from one input five cycles earlier (and ``active_i``),
   so only outputs formed from an exponent of 123 can differ.
   ``equiv/M37.sby`` feeds both versions with inputs of exponent 123 and
   proves by k-induction (depth 7) that ``rest_o`` and ``ref_o`` agree once
   the pipeline is filled. It takes about 15 s. A miter of the whole PE did
   not finish within 600 s, and one of ``um_pe_hexp`` over every exponent
   was stopped after about five minutes without an answer, because the
   solver then has to show two copies of the product tree equal.
   The miter was checked to fail on a gate copy with a changed rounding bit
   of the small path.
