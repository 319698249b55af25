Mutant runs
===========

The mutant table shows whether the tests notice a fault in the RTL. Each row
of ``dv/mutants/mutants.tsv`` is a deliberate test bug: one line of one unit
file, changed by one operator. The scripts apply a row to a copy of ``rtl/``
under ``build/`` and run the row's test against that copy. The design in
``rtl/`` never holds a mutant, and no switch in the design selects one.

Drawing the table
-----------------

``dv/mutants/draw.py`` drew the 30 rows once, with the settings in
``dv/mutants/draw.conf`` (seed 3719, 30 rows). The candidates are the lines
of every ``rtl/um_*.sv`` except the packages and ``um_mdp.sv``, which only
connects the units, to which at least one operator applies. Comments,
declarations, ports, parameters, assertions and lint sinks are never drawn.
A line counts as control logic when it names a handshake, state, counter,
pointer or flag, or holds a condition or a comparison. Of the 1,403
candidate lines, 935 were control logic.

``shuf`` draws 15 lines of each class, reading its random bytes from a
stream made from the seed. The operator of each line is picked from those
that apply to it by a hash of the seed, the file and the line. Running
``draw.py`` again with the same settings on the same RTL gives the same
rows, and it refuses to overwrite the table. A later draw adds rows with ``--append``, so that
the rows already drawn keep their numbers.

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
fails there is not run. A row ends with one of these outcomes.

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

   python3 dv/mutants/equiv.py M19 --work build/mut/equiv

Units in CI
~~~~~~~~~~~

The rows of ``um_regs``, ``um_jobq``, ``um_alloc``, ``um_pe`` and
``um_seq`` run in CI, because these units' own testbenches pass. ``um_ld``
and ``um_st`` have no testbench of their own, so their 12 rows join CI when
they get one. Until then they are run with ``run.py --all``.

The command of ``make mutants`` (``run.py --enabled dv/mutants/enabled.txt
--jobs 2``) ran the 18 enabled rows in 157 s, baseline runs included, on a
shared 8-core machine at a load of 9 to 13.

Changes since the draw
----------------------

Two things changed the table after the results below were taken. The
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
``--append``. A run of all 24 rows on this release
(``run.py --all --jobs 3``, results in ``dv/mutants/results.tsv``) killed 21,
found 2 equivalent as before (M19, M26) and left M09 alive. M09 now sits on
a reset line of the rebuilt sequencer, where it holds ``commit_valid_q`` at
1 through reset. Its waiver gives the reason: the unreset commit registers
load constant values during reset, so the extra commit changes nothing. It
is equivalent by reading and not proved, and the assertion
``seq_idle_until_start`` was added to ``um_seq`` while looking for a test
that kills it.

Results
-------

``dv/mutants/results.tsv`` holds the outcome of every row from the last run
of all 30 rows (``run.py --all --jobs 1 --results dv/mutants/results.tsv``,
556 s). 27 rows are killed, 2 are proved equivalent and 1 survivor is
waived. Rows M01 to M15 are control logic and M16 to M30 are not, by the
rule above.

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
     - ``um_ld_stage.sv:60``
     - invert-if
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M02
     - um_jobq
     - ``um_jobq_table.sv:138``
     - eq-to-ne
     - ``unit/um_jobq``
     - killed
   * - M03
     - um_st
     - ``um_st_buf.sv:165``
     - and-to-or
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M04
     - um_ld
     - ``um_ld_beat.sv:460``
     - ne-to-eq
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M05
     - um_seq
     - ``um_seq_issue.sv:115``
     - invert-if
     - ``unit/um_seq``
     - killed
   * - M06
     - um_st
     - ``um_st_resv.sv:66``
     - eq-to-ne
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M07
     - um_st
     - ``um_st_axi.sv:178``
     - plus-to-minus
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M08
     - um_ld
     - ``um_ld_herm.sv:227``
     - flip-constant
     - ``tests/test_qrd.test_special_inputs``
     - killed (assertion ``herm_result_checking``)
   * - M09
     - um_seq
     - ``um_seq.sv:427``
     - flip-constant
     - ``unit/um_seq``
     - killed
   * - M10
     - um_alloc
     - ``um_alloc.sv:62``
     - eq-to-ne
     - ``unit/um_alloc``
     - killed
   * - M11
     - um_st
     - ``um_st_axi.sv:201``
     - invert-if
     - ``tests/test_regs.test_coalescing``
     - killed
   * - M12
     - um_regs
     - ``um_regs_ring.sv:193``
     - and-to-or
     - ``unit/um_regs``
     - killed
   * - M13
     - um_seq
     - ``um_seq_pack.sv:92``
     - flip-constant
     - ``unit/um_seq``
     - survived, waived
   * - M14
     - um_regs
     - ``um_regs_ring.sv:215``
     - invert-if
     - ``tests/test_regs.test_coalescing``
     - killed
   * - M15
     - um_jobq
     - ``um_jobq.sv:194``
     - and-to-or
     - ``unit/um_jobq``
     - killed
   * - M16
     - um_jobq
     - ``um_jobq_fetch.sv:131``
     - minus-to-plus
     - ``unit/um_jobq``
     - killed
   * - M17
     - um_seq
     - ``um_seq_pack.sv:87``
     - flip-constant
     - ``unit/um_seq``
     - killed
   * - M18
     - um_regs
     - ``um_regs_ring.sv:136``
     - flip-constant
     - ``unit/um_regs``
     - killed
   * - M19
     - um_pe
     - ``um_pe_norm.sv:86``
     - minus-to-plus
     - ``unit/um_pe/test_pe``
     - equivalent (eqy)
   * - M20
     - um_ld
     - ``um_ld_beat.sv:406``
     - flip-constant
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M21
     - um_seq
     - ``um_seq_write.sv:115``
     - flip-constant
     - ``unit/um_seq``
     - killed
   * - M22
     - um_regs
     - ``um_regs_ring.sv:154``
     - flip-constant
     - ``tests/test_regs.test_read_write``
     - killed
   * - M23
     - um_regs
     - ``um_regs_ring.sv:372``
     - flip-constant
     - ``unit/um_regs``
     - killed
   * - M24
     - um_st
     - ``um_st_gen.sv:173``
     - flip-constant
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M25
     - um_st
     - ``um_st_gen.sv:190``
     - plus-to-minus
     - ``tests/test_qrd.test_special_inputs``
     - killed
   * - M26
     - um_ld
     - ``um_ld_herm_cmp.sv:123``
     - flip-constant
     - ``tests/test_qrd``
     - equivalent (SymbiYosys miter)
   * - M27
     - um_jobq
     - ``um_jobq_check.sv:46``
     - flip-constant
     - ``unit/um_jobq``
     - killed
   * - M28
     - um_seq
     - ``um_seq_issue.sv:83``
     - plus-to-minus
     - ``unit/um_seq``
     - killed
   * - M29
     - um_pe
     - ``um_pe_hexp.sv:145``
     - plus-to-minus
     - ``unit/um_pe/test_pe.test_hyperbolic``
     - killed
   * - M30
     - um_ld
     - ``um_ld_stage.sv:62``
     - minus-to-plus
     - ``tests/test_qrd.test_special_inputs``
     - killed

The first run took every row against the test column as committed with the
draw. It killed 24 rows and left 5 survivors (M13, M14, M19, M22 and M26).
M11 was stopped after 294 s, because its mutant fails the assertion
``axi_outstanding_max`` in every cycle while ``tests/test_qrd`` waits for
its 2,000,000-cycle watchdog. At the speed of that run the watchdog would
have come after the 900 s wall-clock limit, which is no kill. The rows now naming ``test_special_inputs`` were killed by the whole
``tests/test_qrd`` module in that run and again by that one test alone, and
M29 was killed by ``test_hyperbolic`` and ``test_random_mix``.

Survivors
---------

M14 and M22 (``um_regs_ring``)
   M14 loads ``SQ_BASE_HI`` in every unlocked cycle except the cycle of its
   own write, from whatever ring register the write port shows. M22 ignores
   every write to ``CQ_BASE_HI``. Both pass ``unit/um_regs``, and the
   top-level tests named above kill them. To catch them in the unit
   testbench, write a nonzero value to ``SQ_BASE_HI`` and ``CQ_BASE_HI`` of
   one ring, then write every other register of that ring with different
   data, and read both back and compare ``ring_cfg`` against them. The
   existing check of ``SQ_BASE_HI`` compares right after its write, with no
   other write of that ring in between, and ``CQ_BASE_HI`` is not written
   with a nonzero value there.

M19 (``um_pe_norm``)
   The mutant selects ``rounded[FLT_FRAC_W+1:0]`` instead of
   ``rounded[FLT_FRAC_W-1:0]`` for the 18-bit fraction field. The
   assignment keeps the low 18 bits, so the two extra bits (past the top
   of ``rounded``) are dropped. ``equiv/M19.eqy`` proves the normalizer
   equivalent at both widths in use (``FIX_W`` and ``WIDE_W``).

M26 (``um_ld_herm_cmp``)
   The mutant resets ``over_o`` to 1. ``valid_o`` resets to 0, ``over_o``
   is written in every cycle out of reset, and ``um_ld_herm`` reads
   ``over_o`` only together with ``valid_o``. ``equiv/M26.sby`` proves by
   k-induction (depth 8) that both versions give the same ``valid_o``, and
   the same ``over_o`` whenever ``valid_o`` is set. This is a SymbiYosys
   miter rather than eqy, because eqy pairs the registers of both versions
   and cannot relate two registers that differ only in their reset value.
   The same miter that compares ``over_o`` in every cycle fails, as it
   should.

M13 (``um_seq_pack``), waived
   The mutant sets ``last`` on every compute step. ``um_seq`` reads
   ``last`` only on load and store steps (the commit of a load step, the
   load request and the store tag), so the bit is never sampled. This was
   found by reading ``um_seq``, ``um_ctx`` and ``um_ld_ctl``. No proof was
   run, because eqy cannot match the registers that carry the bit and a
   miter of the whole sequencer would need invariants that are not written.
   The waiver in ``dv/mutants/waivers.txt`` gives this reason.
