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
``_mutant`` so that both versions can be instantiated side by side. You can
run a proof alone::

   python3 dv/mutants/equiv.py M26 --work build/mut/equiv

Units in CI
~~~~~~~~~~~

``make mutants`` runs the rows of every unit whose own testbench passes:
``um_regs``, ``um_jobq``, ``um_alloc``, ``um_pe``, ``um_seq``, ``um_gmd``,
``um_evd``, ``um_ld`` and ``um_st``, and of ``um_ctx``, whose rows run in
``unit/um_seq``. Every unit of the table is therefore in
``dv/mutants/enabled.txt``.

The CI run time was not measured with the command of ``make mutants``. It
is estimated from the runs below, which shared the machine at a load of 20
to 30. The baselines and rows of the enabled units add up to about 2,300 s
of single runs, the proofs of M19, M26 and M38 included, which is about 6
to 7 minutes with the six jobs of ``make mutants`` at that load. Most of it
is taken by the rows of ``um_seq`` (about 580 s) and of ``um_pe`` (about
500 s, because each of M19, M36 and M37 runs the whole of
``unit/um_pe/test_pe``).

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
now point to lines 69, 71 and 154, and all three were run again and killed.
``um_ctx`` had no row and the issue, write and pack stages of ``um_seq`` had
few, so two more draws with seed 3722 were written to the table before any
of their rows ran: M42 to M45 with ``--units um_ctx`` on the rebuilt
context memory, and M46 to M51 with ``--files um_seq_issue.sv
um_seq_write.sv um_seq_pack.sv``. The second draw found no line of
``um_seq_pack.sv``. The rows of ``um_ctx`` name ``unit/um_seq``, whose
testbench holds the context memory. M44 sits on the last line of a
function header, which the draw took for code because the line holds no
keyword of a declaration. It stays in the table as drawn.

Results
-------

``dv/mutants/results.tsv`` holds the outcome of every row against the test
named in the table. It was put together from these runs on this RTL, all
with seed 1:

* ``run.py --all --jobs 3`` with the tests the table named then (2,086 s at a load
  of 20 to 30). It killed 28 rows, proved M19 and M26 equivalent and left
  M09, M37 and M38 alive. The proof of M38 then covered the whole of
  ``um_gmd`` and was stopped by the 900 s limit.
* ``run.py ROWS --test unit/um_ld/test_ld`` for the rows of ``um_ld``, and
  ``--test unit/um_st`` for M11, M24 and M25.
* ``run.py M09 M32 M33 M34 M35 --test unit/um_seq_evd`` (423 s with two
  jobs).
* ``run.py M37 M38`` with the proof of M38 as it now stands.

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

M19 left the table, because the PE retiming rewrote its line of
``um_pe_norm.sv``. M32, M33, M48, M49 and M51 left it later, because the
read stage of ``um_seq_issue.sv`` renamed the registers on their lines
(``head_q`` became ``place_q``, and the placed lanes ``vpe`` and ``bpe``
became the registers ``vpe_q`` and ``bpe_q``), so their lines are gone. The
proof of M48 and its miter went with it. No row was drawn in their place.

Of the 37 rows, 31 are killed, 4 are proved equivalent (M26, M37, M38 and
M45) and 2 are survivors with a waiver (M43 and M44). 19 rows are control
logic by the rule above (M01 to M15 of the first draw as far as they
remain, M31, M36, M38, M40, M42, M43, M46 and M47) and 18 are not.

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
     - ``um_jobq_table.sv:184``
     - eq-to-ne
     - ``unit/um_jobq``
     - killed
   * - M03
     - um_st
     - ``um_st_buf.sv:154``
     - and-to-or
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M04
     - um_ld
     - ``um_ld_beat.sv:465``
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
     - ``um_seq.sv:800``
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
     - ``um_regs_ring.sv:203``
     - and-to-or
     - ``unit/um_regs``
     - killed
   * - M14
     - um_regs
     - ``um_regs_ring.sv:225``
     - invert-if
     - ``tests/test_regs.test_coalescing``
     - killed
   * - M15
     - um_jobq
     - ``um_jobq.sv:251``
     - and-to-or
     - ``unit/um_jobq``
     - killed
   * - M16
     - um_jobq
     - ``um_jobq_fetch.sv:195``
     - minus-to-plus
     - ``unit/um_jobq``
     - killed
   * - M18
     - um_regs
     - ``um_regs_ring.sv:146``
     - flip-constant
     - ``unit/um_regs``
     - killed
   * - M20
     - um_ld
     - ``um_ld_beat.sv:411``
     - flip-constant
     - ``unit/um_ld/test_ld.test_evd_hermitian_part``
     - killed
   * - M22
     - um_regs
     - ``um_regs_ring.sv:164``
     - flip-constant
     - ``tests/test_regs.test_read_write``
     - killed
   * - M23
     - um_regs
     - ``um_regs_ring.sv:413``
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
   * - M34
     - um_seq
     - ``um_seq_write.sv:142``
     - flip-constant
     - ``unit/um_seq_evd``
     - killed
   * - M35
     - um_seq
     - ``um_seq_write.sv:282``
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
     - ``um_pe_hexp.sv:38``
     - ge-to-gt
     - ``unit/um_pe/test_pe``
     - equivalent (SymbiYosys miter)
   * - M38
     - um_gmd
     - ``um_gmd.sv:50``
     - lt-to-le
     - ``unit/um_gmd``
     - equivalent (eqy)
   * - M39
     - um_gmd
     - ``um_gmd.sv:307``
     - plus-to-minus
     - ``unit/um_gmd``
     - killed
   * - M40
     - um_evd
     - ``um_evd.sv:97``
     - flip-constant
     - ``unit/um_evd``
     - killed
   * - M41
     - um_evd
     - ``um_evd.sv:257``
     - flip-constant
     - ``unit/um_evd``
     - killed
   * - M42
     - um_ctx
     - ``um_ctx.sv:278``
     - and-to-or
     - ``unit/um_seq``
     - killed
   * - M43
     - um_ctx
     - ``um_ctx.sv:130``
     - and-to-or
     - ``unit/um_seq``
     - survived, waived
   * - M44
     - um_ctx
     - ``um_ctx.sv:94``
     - minus-to-plus
     - ``unit/um_seq``
     - survived, waived
   * - M45
     - um_ctx
     - ``um_ctx.sv:325``
     - flip-constant
     - ``unit/um_seq``
     - equivalent (SymbiYosys miter)
   * - M46
     - um_seq
     - ``um_seq_write.sv:218``
     - invert-if
     - ``unit/um_seq``
     - killed
   * - M47
     - um_seq
     - ``um_seq_write.sv:271``
     - invert-if
     - ``unit/um_seq``
     - killed
   * - M50
     - um_seq
     - ``um_seq_issue.sv:227``
     - flip-constant
     - ``unit/um_seq``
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

M38 (``um_gmd``)
   The mutant takes the lower bound of two spans with ``<=`` instead of
   ``<``, which picks the other operand only when both are equal.
   ``equiv/M38.eqy`` proves it equivalent. The merge function feeds only
   ``plan_q``, ``quad_q1`` and ``span_q2``, so ``equiv/span_cut.ys`` cuts
   both versions down to these registers and the logic between them and
   the registers they read, which become free inputs. A proof of the
   whole unit, split into about 2,100 partitions, did not finish within
   900 s.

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

M43 (``um_ctx``), waived
   The mutant enables the scalar-file reads without ``step_valid_i``. The
   issue stage keeps its last step in ``issue_o`` while no step is valid, so
   the mutant reads the scalar file again at the last step's addresses. The
   PE inputs take scalar data only in the cycle after a valid step's read,
   so the extra reads look harmless. A step that relies on read data held
   from an earlier step could see a word written in between, and that was
   not ruled out, so the waiver says believed equivalent. No proof was
   tried. M43 survives ``unit/um_seq`` and ``unit/um_seq_evd``.

M44 (``um_ctx``), waived
   The mutant widens the ``scalars`` argument of ``pick_operand`` by two
   entries. The caller's eight entries fill the low ones, and the function
   indexes the array with three bits, which cannot reach the added entries.
   An eqy proof of the PE input registers, cut out of ``um_ctx`` as for
   M38, did not finish: as one partition it was stopped after 15 minutes,
   and split into 3,520 partitions it took about 9 s a partition. The
   waiver in ``dv/mutants/waivers.txt`` gives the reason.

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
