Implementation
==============

``um_mdp`` is synthesized for the ASAP7 RVT cells at the slow corner with one
clock, ``clk_i``, at 1,739 ps (575 MHz), and laid out by the stock
OpenROAD-flow-scripts with the slow (WC) and fast (BC) corners. One pipeline
stage is budgeted for about one 26-bit add. The whole design has some 1.6
million cells, far above the 40,000 past which the layout is taken unit by
unit, so it is synthesized and timed whole and laid out unit by unit, every
unit from the same ``syn/config.mk`` and ``syn/um_mdp.sdc``. The tools behind
each step are listed in ``tools/README.rst``.

Constraints
-----------

``syn/um_mdp.sdc`` holds the constraints of the whole design and of every
unit. Every port except the clock has a separate minimum and maximum delay.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock period
     - 1,739 ps
   * - Clock uncertainty
     - 50 ps, setup and hold
   * - Input delay, maximum and minimum
     - 521.7 ps (30% of the period) and 50 ps
   * - Output delay, maximum and minimum
     - 521.7 ps (30% of the period) and 20 ps
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2.0 fF

``rst_ni`` is released in step with ``clk_i``, so its release is timed as
recovery and removal against the input budget. Synthesis leaves the reset
net unbuffered for layout, so the reset is cut from timing until layout has
built its buffer tree. ``syn/config.mk`` sets ``UM_RESET_TIMED`` for the
layout steps, and the constraints read it. This is the only timing exception.

The layout settings in ``syn/config.mk`` add three things to the platform's
defaults:

- Repair keeps 50 ps of setup slack and fixes hold with 10 ps to spare
  (``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``). The first ``um_jobq``
  layout, made without them, ended at -36.4 ps setup and -2.4 ps hold (see
  below).
- ``syn/floorplan.tcl`` bars the platform's don't-use cells before the
  floorplan's timing repair. The stock flow bars them only from placement on,
  and the first ``um_jobq`` layout came out with 23,426 ``INVxp33`` cells.
- ``syn/report_corners.tcl`` records the setup and hold slack of each corner,
  which ``syn/check_layout.py`` checks beside the router's figures.

Running the flow
----------------

The whole design is elaborated, synthesized and timed by::

   make elab
   make synth

``make synth`` writes the netlist and then times it as written. It ends by
printing the worst setup slack at the slow corner twice, once by synthesis's
own estimate of the layout (wires, clock tree and port buffers) and once for
the written netlist::

   synth: estimate_slack_ps -10
   synth: netlist_slack_ps -523.8

The same figures, with cells, registers, area, the clock and whether
synthesis relaxed it, are written one ``name value`` pair a line to
``slack.txt`` beside the netlist. If either figure is missing or can't be
read, the target fails and no ``slack.txt`` is left. The netlist is timed
with ideal clocks, wire loads by fan-out and wide nets left unbuffered, and
the ten worst endpoints, the ten worst between registers and the three worst
in each instance below the top go to ``paths.txt``. ``make synth-paths``
repeats only this timing on the netlist of an earlier ``make synth``. Its
slack is lower than the estimate. On ``um_regs`` it gave -124.7 ps where the
estimate gave +13 ps and the routed layout +69.3 ps, so treat it as a
ranking of paths, not as a sign-off figure. ``removed.txt``, also beside the
netlist, gives the fate of every register bit of the RTL (see Removed
registers below).

A unit is built alone from its own file list, ``rtl/<unit>.f``, which names
the packages first. ``TOP_FILELIST`` follows ``TOP_MODULE`` and
``SDC_FILE`` is ``syn/um_mdp.sdc`` unless given, so both may be left out for
synthesis. ``SDC_FILE`` must not be given for layout, where a relative path
would reach the flow's own make::

   make synth       TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f SDC_FILE=syn/um_mdp.sdc BUILD=build/impl/um_jobq
   make synth-paths TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f SDC_FILE=syn/um_mdp.sdc BUILD=build/impl/um_jobq
   make pnr         TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f BUILD=build/impl/um_jobq PNR_CORES=2

The figures below were measured with exactly these commands, with the unit
name in place of ``um_jobq``. ``BUILD`` only places the outputs, and
``SYNTH_THREADS`` (1 to 4 here) does not change the netlist. ``make pnr``
ends with the equivalence check of the routed netlist against the RTL. Where
the layout check stops it first, ``make pnr-equivalence`` with the same
variables runs that step alone.

Every unit is laid out in turn by::

   make pnr-units SYNTH_THREADS=2 PNR_CORES=2

It synthesizes and lays out each unit of ``PNR_UNITS`` in a folder of its
own, ``build/units/<unit>/``, with the log in ``build/units/<unit>.log``.
``make pnr-unit-<unit>`` runs one of them. After each unit it prints one
line, which also goes to ``build/units/summary.txt``::

   pnr-units: um_regs pass cells 13905 macros 0 area_um2 1738.3 setup_wc_ps +69.3 hold_wc_ps +75.8 setup_bc_ps +647.0 hold_bc_ps +9.0 drc 0 equivalence EQUIVALENT minutes 4 commit d6f60f5-dirty

A figure that the run did not leave reads ``missing``, and ``commit`` names
the checked-out commit, marked ``-dirty`` when the tree held changes. The
verdict is that of ``make synth`` and ``make pnr`` together, so a failed
check of ``syn/check_layout.py`` or a proof that is not ``EQUIVALENT``
fails the unit. The check fails on a missing report, figure or net count,
and it also compares the nets that the router finished with the nets of the
final design.

``make synth`` of ``um_mdp`` with ``SYNTH_THREADS=3`` took 20 minutes to
write the netlist, at a peak of 9.2 GB of memory, and 6 minutes more to time
it. Earlier runs with ``SYNTH_THREADS=4`` wrote the netlist in 9.5 to 14
minutes.

Elaboration
-----------

``make elab`` passes on ``um_mdp`` and, with ``TOP_MODULE`` and
``TOP_FILELIST`` set as above, on each unit. The first runs warned of two
reads that can pass the end of an array (``um_seq_pack.sv``, the QRD table by
order, and ``um_ctx.sv``, the operand-bank check). Both were fixed in the
RTL, and the last ``make elab`` and ``make synth`` runs give no warning. The
unit file lists also pass the lint commands of ``make lint``.

Whole design
------------

The whole design of this release was synthesized with ``make synth
BUILD=build/synth_full SYNTH_THREADS=4`` on a copy of commit ``9765b33``,
which holds the register-file macros and every timing change of this
release. The later commits change only how the masked RAM wrapper writes
its generate blocks, the documents and the tests. The run took about 35
minutes in all, netlist and timing, on a machine shared with a CI run and
the proofs. An earlier run of commit ``2c56cec`` was
stopped before it wrote a netlist, because two runs of the whole design
did not fit in the machine's memory.

.. list-table:: ``make synth`` on ``um_mdp``, commit ``9765b33``
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,874,854, of them 128 register-file macros (64 ``fakeregfile_64x64``
       and 64 ``fakeregfile_32x46``)
   * - Registers
     - 334,563
   * - Area
     - 285,955.2 um²
   * - Worst setup slack, slow corner, synthesis estimate
     - +47 ps, from ``u_seq.u_issue.vbase_q[10]`` to ``u_seq.u_issue.issue_q[1186]``
   * - Worst setup slack, slow corner, written netlist
     - -103,228.0 ps, from ``u_st.u_buf.valid_q`` to the write masks of the
       store-buffer macros
   * - Total negative slack, written netlist
     - -212,642,134.9 ps
   * - Clock relaxed by synthesis
     - No

In the written netlist ``u_st.u_buf.valid_q`` drives the write enables and
masks of all 64 store-buffer macros, 1,795 pins, through one inverter and
two AND gates, because the store buffer writes the same pool of every bank
in the same cycle. Synthesis's estimate buffers this net and meets the
clock, but the layout of ``um_st`` (see Layout) did not buffer it enough
either, so the net needs a registered enable per bank or per tile in the
RTL. The worst endpoint of each other instance in the same listing:

.. list-table:: Worst written-netlist endpoint of each instance, ``make synth`` on ``um_mdp``, commit ``9765b33``
   :header-rows: 1

   * - Instance
     - Slack (ps)
     - Endpoint
     - Start
   * - ``u_evd``
     - -402.7
     - ``u_copy.snoop_q[29]``
     - ``u_ctx.wr_word_q[2]``, one inverter driving 49 pins (1,689 ps)
   * - ``u_seq``
     - -368.0
     - ``u_issue.issue_q[1285]``
     - ``u_issue.bbase_q[12]``
   * - ``u_gmd``
     - -136.1
     - ``u_track.diff_q3[5][21]``
     - ``u_track.g_fix[5].u_fix.sign_o``
   * - ``u_ctx``
     - -128.3
     - read address of a V bank macro
     - ``u_seq.u_issue.issue_q[1065]``
   * - ``u_ld``
     - -124.3
     - ``u_rd.cur_len_q[4]``
     - ``m_axi_arready_i``
   * - ``u_pev``
     - -107.4
     - ``g_pe[1].u_pe.u_hexp.low_carry_q2``
     - ``g_pe[1].u_pe.u_hexp.magnitude_q1[5]``
   * - ``u_jobq``
     - -3.0
     - ``u_table.retire_mask_q[127]``
     - ``u_table.retire_q[123]``
   * - ``u_regs``
     - +47.5
     - ``count_q[34]``
     - ``count_q[32]``

The ``u_evd`` path is a single unbuffered net, which layout buffers. The
others hold logic and are listed in the README's known issues with the
unit figures. The worst endpoint of ``u_peb`` has +121.7 ps.

The figures of earlier releases follow for comparison.

The whole design was synthesized with ``make synth BUILD=build/synth_full
SYNTH_THREADS=3`` on a copy of the tree that was committed as ``f3bb6bf``,
with every mode of every order. Two later commits change only the form of
the RTL that was synthesized: ``um_gmd_track`` passes the start signals to
its kill check as arguments (synthesis already followed them at once), and
``um_seq_gmd_pkg`` builds the basis lanes of two GMD groups in one
function. On a loaded machine the run took about an hour to write the
netlist and ten more minutes to time it.

.. list-table:: ``make synth`` on ``um_mdp``
   :header-rows: 1

   * - Figure
     - Commit ``4a62587`` (previous release)
     - Commit ``f3bb6bf``
   * - Cells
     - 2,522,744
     - 2,754,593
   * - Registers
     - 541,139
     - 598,026
   * - Area
     - 366,247.5 um²
     - 399,557.5 um²
   * - Worst setup slack, slow corner, synthesis estimate
     - -9,151 ps, from ``u_seq.expand_q[33]`` to ``u_seq.step_q[1736]``
     - +30 ps
   * - Worst setup slack, slow corner, written netlist
     - -10,228.3 ps, from ``u_seq.expand_q[34]`` to ``u_seq.step_q[1305]``
     - -293.9 ps, from ``u_seq.u_pack.gen2_group_q[38]`` to
       ``u_seq.u_pack.use_usage_q[545]``
   * - Total negative slack, written netlist
     - -38,300,953.8 ps
     - -518,022.6 ps
   * - Clock relaxed by synthesis
     - Yes
     - No

The worst written-netlist slack of each unit in the listing of the second
build is -293.9 ps in the packer's use stage of ``um_seq`` (path P8), -272.9
ps in the select of ``um_seq`` (``rr_q`` to ``pending_q``), -227.9 ps in
``um_gmd_track``, -134.6 ps in a value PE, -124.3 ps in ``um_ld_beat``, -84.5
ps in ``um_regs``, -75.2 ps in the job table of ``um_jobq`` and -60.2 ps in a
basis PE. ``um_st``, ``um_seq_pivot``, ``um_evd`` and ``um_ctx`` have no
negative path. None of the listed paths runs through the issue or write
expansion.

In the build of the previous release the issue expansion of ``um_seq``
(``um_seq_issue`` and ``um_seq_write``) built every operand and result select
of a step from the group descriptions of all modes in the one cycle between
``expand_q`` and ``step_q``, about ten clock periods of logic. The
expansion is now split into registered stages (see Step pipeline in
``doc/core.rst``). The issue half describes every group and registers its
lanes group by group, then shifts them to their PE bases and decodes the
reads. The write half registers the destinations group by group, then the
placed destinations, and then the writes. The select leads the issue by
three cycles instead of two, and T stays 34 cycles.
``um_seq`` alone was synthesized before and after the change with::

   make synth TOP_MODULE=um_seq BUILD=build/seqtime VENV=build/venv SYNTH_THREADS=2

.. list-table:: ``make synth`` on ``um_seq``
   :header-rows: 1

   * - Figure
     - Commit ``8584fc4``
     - Staged expansion
   * - Cells
     - 421,074
     - 330,311
   * - Registers
     - 36,244
     - 44,195
   * - Area
     - 51,096.7 um²
     - 42,911.6 um²
   * - Worst setup slack, slow corner, synthesis estimate
     - -10,002 ps, from ``expand_q[34]`` to ``step_q[1707]``
     - +45 ps, from ``u_pack.gen2_q[5]`` to ``u_pack.use_usage_q[84]``
   * - Worst setup slack, slow corner, written netlist
     - -10,954.5 ps, from ``expand_q[88]`` to ``step_q[1707]``
     - -368.0 ps and 30 cells, from ``ring_aborting_i[3]`` to ``resv_q[66]``
   * - Worst written-netlist slack into the expansion stages
     - The path above
     - +28.0 ps into ``u_write.vdest_q``, +55.5 ps into ``u_issue.vlane_q``
   * - Clock relaxed by synthesis
     - Yes
     - No

The EVD group descriptions were empty in the first build and present in
the second, so the second holds more description logic than the first. The
worst written-netlist paths of the second build start at the inputs
(``ring_aborting_i`` to the context table and the reservation), in the pack
stage that finds the use of the described groups (-231.6 ps into
``u_pack.use_usage_q``, path P8 below), and in the select (-18.4 ps from
``rr_q`` to ``inflight_q``). None of them runs through the expansion, whose
other stages show +91.4 ps (``u_issue.issue_q``), +403.7 ps
(``u_write.bpe_q``) and +305.3 ps (``u_write.write_q``) in the same listing.
The layout of ``um_seq`` was not run again. The figures of the previous
release follow for comparison.

The figures below come from ``make synth BUILD=build/impl/mdp
SYNTH_THREADS=3`` on commit ``3a8c298``, before this release's sequencer,
PE, job-queue and store-unit changes. The run used a copy of that commit's
``rtl/`` and ``syn/`` (``git archive HEAD rtl syn``).

.. list-table:: ``make synth`` on ``um_mdp``, commit ``3a8c298``
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,637,714
   * - Registers
     - 373,368
   * - Area
     - 239,002.0 um²
   * - Worst setup slack, slow corner, synthesis estimate
     - -10 ps, from ``u_seq.expand_q[54]`` to ``u_seq.step_q[2327]``
   * - Worst setup slack, slow corner, written netlist
     - -523.8 ps and 45 cells, from ``u_pev.g_pe[9].u_pe.valid[13]`` to
       ``u_peb.g_pe[0].u_pe.g_rot[8].u_stage.y_o[25]``
   * - Total negative slack, written netlist
     - -1,249,531.8 ps
   * - Clock relaxed by synthesis
     - No. The miss is 0.6%, and the netlist was built at 1,739 ps.
   * - Register bits found constant
     - 8,579 (for example ``angle_q4[0]`` of the value PEs)

The estimate was -126 ps before the fix of path P1 and the written netlist
-555.0 ps. The ten worst endpoints of the written netlist all start in
``u_pev`` and end in ``u_peb``, in the lockstep direction of the PEs (path
P2 below). Each starts at the valid pipeline of a value PE, which gates the
direction bit it hands on, and runs through two nets of high fan-out into
the add of a basis PE's rotation stage. Those two nets, left unbuffered in
the written netlist, take about 540 ps of the worst path.

.. list-table:: Ten worst endpoints, ``make synth`` on ``um_mdp``, all from ``u_pev`` to ``u_peb``
   :header-rows: 1

   * - Slack (ps)
     - Cells
     - Start
     - End
   * - -523.8
     - 45
     - ``u_pev.g_pe[9].u_pe.valid[13]``
     - ``u_peb.g_pe[0].u_pe.g_rot[8].u_stage.y_o[25]``
   * - -523.8
     - 45
     - ``u_pev.g_pe[9].u_pe.valid[13]``
     - ``u_peb.g_pe[0].u_pe.g_rot[8].u_stage.y_o[24]``
   * - -489.8
     - 44
     - ``u_pev.g_pe[9].u_pe.valid[13]``
     - ``u_peb.g_pe[0].u_pe.g_rot[8].u_stage.y_o[23]``
   * - -484.1
     - 44
     - ``u_pev.g_pe[14].u_pe.valid[12]``
     - ``u_peb.g_pe[7].u_pe.g_rot[7].u_stage.y_o[21]``
   * - -481.2
     - 44
     - ``u_pev.g_pe[9].u_pe.valid[13]``
     - ``u_peb.g_pe[5].u_pe.g_rot[8].u_stage.y_o[25]``
   * - -478.8
     - 45
     - ``u_pev.g_pe[9].u_pe.valid[13]``
     - ``u_peb.g_pe[0].u_pe.g_rot[8].u_stage.x_o[25]``
   * - -477.8
     - 45
     - ``u_pev.g_pe[14].u_pe.valid[12]``
     - ``u_peb.g_pe[7].u_pe.g_rot[7].u_stage.y_o[25]``
   * - -472.3
     - 45
     - ``u_pev.g_pe[14].u_pe.valid[12]``
     - ``u_peb.g_pe[7].u_pe.g_rot[7].u_stage.x_o[22]``
   * - -471.9
     - 43
     - ``u_pev.g_pe[9].u_pe.valid[13]``
     - ``u_peb.g_pe[5].u_pe.g_rot[8].u_stage.x_o[25]``
   * - -469.9
     - 45
     - ``u_pev.g_pe[14].u_pe.valid[12]``
     - ``u_peb.g_pe[0].u_pe.g_rot[7].u_stage.x_o[24]``

The worst endpoint in each instance gives a wider view:

.. list-table:: Worst endpoint in each unit, ``make synth`` on ``um_mdp``, commit ``3a8c298``
   :header-rows: 1

   * - Instance
     - Registers
     - Slack (ps)
     - Cells
     - Start
     - End
   * - ``u_peb``
     - 33,328
     - -523.8
     - 45
     - ``u_pev.g_pe[9].u_pe.valid[13]``
     - ``u_peb.g_pe[0].u_pe.g_rot[8].u_stage.y_o[25]``
   * - ``u_pev``
     - 48,720
     - -390.6
     - 41
     - ``u_pev.g_pe[10].u_pe.rot_ctrl[3][16]``
     - ``u_pev.g_pe[6].u_pe.g_rot[3].u_stage.x_o[25]``
   * - ``u_seq``
     - 14,906
     - -272.5
     - 31
     - ``u_seq.rr_q[4]``
     - ``u_seq.pending_q[237]``
   * - ``u_jobq``
     - 20,534
     - -173.4
     - 20
     - ``u_jobq.u_table.used_q[113]``
     - ``u_jobq.u_table.flags_q[45][1]``
   * - ``u_regs``
     - 1,773
     - -66.9
     - 26
     - ``u_regs.u_axil.aw_addr_q[6]``
     - ``u_regs.count_q[154]``
   * - ``u_st``
     - 43,111
     - -15.2
     - 21
     - ``u_st.u_gen.u_txn_fifo.rd_ptr_q[2]``
     - ``u_st.u_gen.multiple_q[41]``
   * - ``u_ld``
     - 76,190
     - +0.4
     - 24
     - ``u_ld.u_beat.beat_slot_q[0]``
     - ``u_ld.u_beat.side_q[0][53]``
   * - ``u_ctx``
     - 134,806
     - +479.0
     - 12
     - ``u_seq.step_q[754]``
     - ``u_ctx.wr_data_q[1424]``

Units
-----

Each unit was synthesized alone with ``make synth`` and timed with ``make
synth-paths`` as shown above. The slack is synthesis's estimate at the slow
corner. Synthesis did not relax the clock for any unit. The written-netlist
column gives the worst endpoint of ``make synth-paths`` and its cell count,
and most of these start at an input port, whose 30% budget counts from the
clock source.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (um²)
     - Slack (ps)
     - Latest path by the estimate
     - Written netlist (ps, cells)
   * - ``um_regs``
     - 9,096
     - 1,774
     - 1,391.6
     - +13
     - ``cpl_event_i[4]`` to ``count_q[270]``
     - -124.7, 23
   * - ``um_jobq``
     - 109,604
     - 25,547
     - 15,804.2
     - +34
     - ``ring_cfg_i[731]`` to ``u_rec.limit_q[12]``
     - -267.1, 30
   * - ``um_ld``
     - 282,652
     - 76,394
     - 42,451.6
     - +14
     - ``u_beat.beat_slot_q[1]`` to ``u_beat.side_q[0][53]``
     - -128.3, 19
   * - ``um_seq``
     - 330,311
     - 44,195
     - 42,911.6
     - +45
     - ``u_pack.gen2_q[5]`` to ``u_pack.use_usage_q[84]``
     - -368.0, 30
   * - ``um_ctx``
     - 1,014,698
     - 217,260
     - 148,175.1
     - +5
     - ``step_valid_i`` to ``g_mem[1].u_mem.g_bank[10].u_re.rd_data_o[1]``
     - -257.3, 13
   * - ``um_pev``
     - 538,775
     - 99,568
     - 76,321.1
     - +137
     - ``g_pe[0].u_pe.u_hexp.magnitude_q1[11]`` to
       ``g_pe[0].u_pe.u_hexp.low_carry_q2``
     - -26.2, 26
   * - ``um_peb``
     - 287,550
     - 46,240
     - 38,784.5
     - +187
     - ``g_pe[14].u_pe.terms_q[18][11]`` to
       ``g_pe[14].u_pe.g_rot[18].u_stage.y_o[24]``
     - +55.0, 21
   * - ``um_st``
     - 221,924
     - 60,102
     - 33,454.8
     - +2
     - ``u_gen.g1_large_q`` to ``u_buf.g_bank[10].u_l_ram.rd_data_o[19]``
     - +54.3, 31

The units add up to 2.3 million cells and some 516,000 registers, against
1.6 million cells and 373,368 registers for the whole design. The next
section accounts for the difference.

Processing elements
-------------------

Both PE arrays were synthesized alone before and after the retiming below,
with::

   make synth TOP_MODULE=um_pev TOP_FILELIST=rtl/um_pev.f BUILD=build/impl/um_pev SYNTH_THREADS=2
   make synth TOP_MODULE=um_peb TOP_FILELIST=rtl/um_peb.f BUILD=build/impl/um_peb SYNTH_THREADS=2

The "before" builds are of commit ``d6f60f5``. No stage was added, so
``L_PE`` stays 30 cycles and T stays 34 cycles, and every result is
unchanged bit for bit.

.. list-table:: ``make synth`` on ``um_pev``
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells
     - 524,129
     - 538,775
   * - Registers
     - 98,204
     - 99,568
   * - Area
     - 74,732.6 um²
     - 76,321.1 um²
   * - Worst setup slack, synthesis estimate
     - +16 ps, from ``g_pe[2].u_pe.coef_x_q[5]`` to
       ``g_pe[2].u_pe.u_post_x.u_gain.g_gain.prod_sum_q[24]``
     - +137 ps, from ``g_pe[0].u_pe.u_hexp.magnitude_q1[11]`` to
       ``g_pe[0].u_pe.u_hexp.low_carry_q2``
   * - Worst setup slack, written netlist
     - -240.4 ps and 33 cells, on the same path
     - -26.2 ps and 26 cells, from ``g_pe[0].u_pe.u_hexp.magnitude_q1[10]`` to
       ``g_pe[0].u_pe.u_hexp.low_carry_q2``
   * - Total negative slack, written netlist
     - -55,746.8 ps
     - -70.4 ps

.. list-table:: ``make synth`` on ``um_peb``
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells
     - 231,383
     - 287,550
   * - Registers
     - 45,264
     - 46,240
   * - Area
     - 32,648.7 um²
     - 38,784.5 um²
   * - Worst setup slack, synthesis estimate
     - +9 ps, from ``vdir_i[157]`` to ``g_pe[0].u_pe.g_rot[10].u_stage.y_o[25]``
     - +187 ps, from ``g_pe[14].u_pe.terms_q[18][11]`` to
       ``g_pe[14].u_pe.g_rot[18].u_stage.y_o[24]``
   * - Worst setup slack, written netlist
     - -327.0 ps and 25 cells, from ``vdir_i[113]`` to
       ``g_pe[9].u_pe.g_rot[8].u_stage.x_o[25]``
     - +55.0 ps and 21 cells, from ``g_pe[4].u_pe.terms_q[16][11]`` to
       ``g_pe[4].u_pe.g_rot[16].u_stage.y_o[14]``
   * - Total negative slack, written netlist
     - -1,739,780.3 ps
     - 0 ps

``um_peb`` meets the clock in both figures. ``um_pev`` meets it by the
estimate and misses it by 26.2 ps in the written netlist, on seven
endpoints. One is the range reduction of the exponential, which forms the
partial products of |Z| x INVLN2 and the carry out of their low 28 bits in
one stage. The other six are the pi-offset selects of the ``CROTA`` angle
(``u_angle.add_pi_q2`` and ``sub_pi_q2``, down to -19.2 ps and 21 cells from
``u_angle.down_q1``), which follow the shifter and its two comparisons in
one stage. Both are a few gates over. The fixes that are proposed, and not
yet built, are to register the low halves of the exponential's product and
form its high half for both carries in the next stage, and to compare the
angle against pi and pi/2 from the exponent and significand ahead of the
shifter. Neither needs another stage.

A first round of these changes (commit ``420b560``, without the angle fold,
the normalizer count copy and the eight-bit parts of the dropped half) gave
+16 ps by the estimate and -184.7 ps (22 cells, the ``CROTA`` angle fold,
``g_pe[2].u_pe.u_angle.sign_q2`` to ``u_angle.angle_o[25]``) in the written
netlist of ``um_pev``, and +181 ps and +3.6 ps (31 cells, the second gain
stage) for ``um_peb``.

Neither array was laid out, and ``um_mdp`` was not synthesized again. The
``vdir_i`` paths of ``um_peb`` alone start at an input port with 30% of the
period as input delay, where in ``um_mdp`` they start at registers of
``um_pev``.

The changes, stage by stage:

- The first gain stage multiplies the signed fixed-point value by the
  coefficient. Each partial-product row carries its sign bit inverted, and
  one constant row holds the sign corrections of all rows, the rounding term
  and, for a negative value, -2^24. No fold and no add sit ahead of the
  carry-save tree. The second stage adds the two halves and complements the
  result of a negative value, which gives the same magnitude as before. The
  coefficient register has one copy for each half row, and the carry out of
  the dropped low half is formed in kept parts of eight bits.
- The normalizer forms the exponent, its increment and both range checks in
  the shift stage, from a reference that takes its constant offset a stage
  earlier and from a copy of the leading-zero count of its own, so the
  rounding stage only picks them by the carry out of the fraction. The
  fraction increment is split at the half word.
- The angle operand of ``CROTA`` is negated and its pi offset chosen before
  the register of its alignment stage, so its fold add starts from
  registers.
- The exponential registers its small-path shift amount in stage 0, so no
  subtract sits ahead of that shifter.
- A micro-rotation stage takes the bits on which its three angle steps agree
  as constants, and adds the angle step in quarter-word parts.
- The basis PE forms the sum and the difference of each lane, like the value
  PE, so the lockstep bit that comes through the source select of the whole
  array only picks one. This accounts for most of the growth of ``um_peb``.

Removed registers
-----------------

Once the units are connected, synthesis knows what each unit's inputs can
carry, and it drops the registers that this makes constant, unread or equal
to another register. To find them, every unit was synthesized alone from the
same copy of commit ``3a8c298`` as the whole design::

   make synth TOP_MODULE=<unit> BUILD=build/impl/<unit> SYNTH_THREADS=2

``TOP_FILELIST`` follows ``TOP_MODULE``, and the constraints are those of
``um_mdp``. Synthesis writes the fate of every register bit of the RTL to
``removed.txt``, and ``tools/README.rst`` shows how the lists of a unit and
of ``um_mdp`` are compared. A bit counts as removed when it has a flip-flop
in the unit alone and none in ``um_mdp``. Its fate is one of these:

.. list-table::
   :header-rows: 1

   * - Fate
     - Meaning
   * - Constant
     - The wiring and constants, or the states that are reached, hold it at
       one value.
   * - No load
     - Nothing reads it, or what reads it reaches no output.
   * - Duplicate
     - It always equals another register bit, which is kept.

.. list-table:: Registers alone and in ``um_mdp``, ``make synth``, commit ``3a8c298``
   :header-rows: 1

   * - Unit
     - Alone
     - In ``um_mdp``
     - Difference
   * - ``um_regs``
     - 1,774
     - 1,773
     - 1
   * - ``um_jobq``
     - 25,547
     - 20,534
     - 5,013
   * - ``um_ld``
     - 76,394
     - 76,190
     - 204
   * - ``um_seq``
     - 16,991
     - 14,906
     - 2,085
   * - ``um_ctx``
     - 217,260
     - 134,806
     - 82,454
   * - ``um_pev``
     - 83,712
     - 48,720
     - 34,992
   * - ``um_peb``
     - 38,864
     - 33,328
     - 5,536
   * - ``um_st``
     - 55,638
     - 43,111
     - 12,527
   * - Total
     - 516,180
     - 373,368
     - 142,812

The difference is net. In ``um_jobq`` (45 bits), ``um_ld`` (71) and
``um_seq`` (10) some bits that were duplicates alone hold the flip-flop in
``um_mdp``, because the bit they followed was removed there. The tables
below list the removed bits by group, with an example of each.

Most of the difference is logic that only a mode not yet built reaches. The
committed RTL runs QRD alone. ``um_jobq`` refuses the other modes, and
``um_seq`` issues only ``PE_CVEC`` and ``PE_CROT`` with the direction taken
in lockstep (``DSRC_LOCK``, no mirror, no half step). EVD, GMD and sorted QRD
are not built.

No register was found removed by mistake. Every group below traces to a
mode not yet built, to a descriptor field that the interface ignores, to an
aligned address, to a duplicate, or in ``um_seq`` to bits that are constant
or unread by the unit's own RTL. The groups were formed by register name and
by field position within the packed structures, and not every bit was traced
on its own.

.. list-table:: ``um_regs``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - ``u_axil.ready_q``
     - 1
     - Duplicate
     - Rises one cycle after reset, as ``u_st.u_axi.alive_q`` does.
       ``u_seq.active_q`` is merged into the same bit.

.. list-table:: ``um_jobq``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - ``u_table.perm_q``, ``u_table.iter_q``, ``u_rec.records_q``,
       ``u_rec.p2_perm_q``, ``u_rec.p2_iter_q`` (``u_table.perm_q[0][0]``)
     - 4,384
     - Constant
     - Mode not yet built. The permutation (sorted QRD, GMD) and the
       iteration count (EVD) of a completion are always zero.
   * - Job words in ``g_dispq[*].u_dispq.u_ram``, ``job_q`` and
       ``u_check.job_data_q`` (``g_dispq[0].u_dispq.u_ram.g_flops.mem_q[0][88]``)
     - 560
     - No load
     - Mode not yet built (EVD). ``iter_cap`` and ``shift_sel`` travel with
       the job, but nothing reads them downstream.
   * - ``u_fetch.addr1_q`` to ``u_fetch.addr4_q``, ``u_fetch.req_q``
       (``u_fetch.addr1_q[0][0]``)
     - 85
     - Constant
     - Bits 4:0 of descriptor addresses. ``um_regs`` keeps the ring bases
       32-byte aligned.
   * - ``u_rec.addr_q``, ``u_rec.burst_addr_q`` (``u_rec.addr_q[0]``)
     - 20
     - No load
     - Bits 3:0 of record addresses, which are zero and which ``um_st``
       does not read.
   * - ``u_table.cpl_event_o[9:8]``
     - 2
     - No load
     - The ring of a completion event. ``um_regs`` counts completions by
       status only.
   * - ``u_check.job_data_q[115:109]``
     - 7
     - Duplicate
     - The job number, equal to ``u_check.job_q``.

.. list-table:: ``um_ld``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - ``u_ctl.job_q``, ``u_ctl.start_o`` (``u_ctl.job_q[0][40]``)
     - 136
     - No load
     - Mode not yet built (EVD). ``iter_cap`` and ``shift_sel`` are not
       read by ``um_seq``.
   * - ``u_rd.desc_beat_o`` (``u_rd.desc_beat_o[106]``)
     - 118
     - No load
     - Descriptor bits that ``um_jobq`` does not read: the reserved bits,
       including bits 63:40 and 127:104 above the two 40-bit addresses,
       which ``doc/interface.rst`` says are ignored, and ``shift_sel``
       (EVD).
   * - ``u_stage.read_upper_q``, ``u_herm.pending``
       (``u_stage.read_upper_q[10]``)
     - 21
     - Duplicate
     - ``read_upper_q`` bits equal ``read_upper_q[0]``, and ``pending``
       equals the valid bits of the comparison pipeline.

.. list-table:: ``um_seq``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - ``next_q``, ``flight_q``, ``commit_result_q``, ``step_q``,
       ``expand_q``, ``flight_clear_q`` (``next_q[64]``)
     - 1,408
     - Constant (448), duplicate (608), no load (352)
     - Fields of the packed and in-flight steps (PE bases, group fields,
       touched elements) that are constant, unread or equal by the RTL of
       ``um_seq`` itself. For example the first group of a pack always
       starts at PE 0, so ``bbase`` of the first group (``next_q[68:64]``)
       is 0 in every entry of the pack table, and the issue and write halves
       read only bits 3:0 of each 5-bit PE base. Synthesis of the unit alone
       kept these bits, also behind a wrapper that limits the start to QRD
       of order 2 to 8, so they are not removed because of the other units.
       Synthesis of the whole design searched further and found them. The
       rest of the group was not traced bit by bit.
   * - ``job_q``, ``iter_cap`` and ``shift_sel`` (``job_q[58]``)
     - 256
     - No load
     - Mode not yet built (EVD).
   * - ``job_q``, flags 7:1 (``job_q[41]``), ``resv_q[79:73]``,
       ``fin_q[39:33]``
     - 238
     - Constant
     - ``um_ld`` sets only flag 0 (zero row or column). The others are set
       by modes not yet built or by ``um_st``.
   * - ``job_q``, ``ctx`` (``job_q[94]``)
     - 160
     - No load
     - The context number of each entry, which is never read.
       Synthesis kept it in the unit alone.
   * - ``resv_q[71:40]``
     - 32
     - Constant
     - Mode not yet built. Permutation and iteration count are zero.
   * - ``active_q``
     - 1
     - Duplicate
     - Equal to ``u_st.u_axi.alive_q``.

.. list-table:: ``um_ctx``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - Right-basis memory ``g_mem[2]``, its write registers (``wr_data_q``,
       ``wr_word_q``, ``wr_re_q``, ``wr_im_q``) and ``store_p_q``
       (``g_mem[2].u_mem.g_bank[10].u_im.g_flops.mem_q[0][0]``)
     - 41,754
     - Duplicate
     - Mode not yet built (GMD, and the norm partials of sorted QRD). In
       QRD the memory is written only with the identity at load and no step
       reads it, so most bits equal a few others.
   * - Scalar memory ``g_scalar`` and ``scalar_addr_q``, ``scalar_wr_q``,
       ``scalar_data_q`` (``g_scalar[0].u_bank.g_flops.mem_q[0][0]``)
     - 28,104
     - No load
     - Mode not yet built (EVD, GMD). No QRD step writes a scalar or reads
       one as an operand.
   * - Direction store ``g_dir`` and ``dir_addr_q``, ``dir_wr_q``,
       ``dir_data_q`` (``g_dir[0].u_bank.g_flops.mem_q[0][0]``)
     - 10,937
     - No load
     - Mode not yet built (EVD). QRD rotations take their direction in
       lockstep and never replay a stored one.
   * - ``vpe_in_q``, ``bpe_in_q`` (``vpe_in_q[21]``)
     - 1,200
     - Constant, no load
     - Mode not yet built. The stored direction, the third operand ``z``,
       ``dsrc``, ``mirror``, ``half`` and the upper op-code bits are never
       set by a QRD step.
   * - ``vpe_step_q``, ``bpe_step_q`` (``vpe_step_q[0]``)
     - 449
     - Constant, duplicate
     - Mode not yet built. The same control fields one stage earlier.
   * - ``wb_q``
     - 8
     - No load
     - The writeback bus to ``um_seq``, which only its assertions read.
       The list of ``um_mdp`` has no line for these bits.
   * - ``store_tag_q[0]``, ``store_read_tag_q[0]``
     - 2
     - No load
     - The ``last`` bit of the store tag, which ``um_st`` does not read.

.. list-table:: ``um_pev``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - Hyperbolic, logarithm, exponential and pre-add datapath
       (``hyp_x_q``, ``log_offset_q``, ``mean_ref_q``, ``pre_sum_q4``,
       ``u_hexp``) (``g_pe[0].u_pe.hyp_x_q[1][10]``)
     - 11,520
     - No load (most), constant
     - Mode not yet built: ``PE_HLOG``, ``PE_HGM`` and ``PE_HEXP`` (GMD and
       the norm downdate of sorted QRD), ``PE_PRE`` (EVD shift).
   * - Direction words ``word_q``, ``rot_word``, ``out_word_q``
       (``g_pe[0].u_pe.rot_word[0][13]``)
     - 10,048
     - No load, constant
     - Mode not yet built (EVD). Replay of a stored direction and the word
       written to the direction store.
   * - Second copies of x and y (``rot_ref_x``, ``u_align.ref_x_q1``,
       ``start_x_q5``, ``term_y_q5``, ``u_post_x.ref_q``)
       (``g_pe[0].u_pe.rot_ref_x[10][0]``)
     - 6,176
     - Duplicate (most), no load
     - Mode not yet built. They differ only under the operations above.
       Under ``PE_CVEC`` and ``PE_CROT``, ``rot_ref_x`` equals ``rot_ref_y``
       and ``start_x_q5`` equals ``term_x_q5``.
   * - Control pipeline ``ctrl``, ``rot_ctrl``, ``rot_flags``
       (``g_pe[0].u_pe.rot_ctrl[10][10]``)
     - 4,176
     - Constant, duplicate, no load
     - Mode not yet built. Op-code, ``dsrc``, ``mirror`` and ``half`` bits
       that QRD never sets.
   * - Angle output ``u_angle``, ``angle_q4``, ``start_z_q5``,
       ``g_rot[*].u_stage.z_o`` (``g_pe[0].u_pe.angle_q4[0]``)
     - 2,976
     - Constant (most), duplicate
     - Mode not yet built. The angle of ``PE_CROTA`` and of the hyperbolic
       steps, which no QRD step issues.
   * - ``valid[30:25]`` (``g_pe[0].u_pe.valid[25]``)
     - 96
     - No load
     - The output valid of each PE. ``um_ctx`` does not read it, because
       the write half of a step comes from the schedule of ``um_seq``.

.. list-table:: ``um_peb``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - Direction words ``word_q``, ``rot_word``
       (``g_pe[0].u_pe.rot_word[0][10]``)
     - 4,672
     - No load (most), constant
     - Mode not yet built (EVD). Replay of a stored direction. QRD basis
       rotations take the lockstep direction.
   * - Control pipeline ``ctrl`` (``g_pe[0].u_pe.ctrl[10][5]``)
     - 384
     - Constant
     - Mode not yet built. ``dsrc`` and ``mirror``, which QRD never sets.
   * - ``u_post_x.ref_q``, ``u_post_x.u_norm.ref_q1``
       (``g_pe[0].u_pe.u_post_x.ref_q[0][0]``)
     - 384
     - Duplicate
     - ``u_post_x`` and ``u_post_y`` take the same reference exponent
       (``rot_ref``) and hold the same pipeline of it. Synthesis kept both
       in the unit alone.
   * - ``valid[30:25]`` (``g_pe[0].u_pe.valid[25]``)
     - 96
     - No load
     - The output valid of each PE, as in ``um_pev``.

.. list-table:: ``um_st``
   :header-rows: 1

   * - Registers
     - Bits
     - Fate
     - Reason
   * - Right-basis pool ``u_buf.g_bank[*].u_p_ram`` and ``u_buf.p_q``
       (``u_buf.g_bank[0].u_p_ram.g_flops.mem_q[0][27]``)
     - 10,719
     - Duplicate
     - Mode not yet built (GMD). The pool is written only for jobs with
       ``right_basis``, so in QRD it holds its start values.
   * - ``u_resv.jobs_q``, ``u_axi.rec_q``, ``u_axi.slots_q``,
       ``u_axi.fin_o``, ``u_gen.perm_q``, ``u_gen.g1_perm_q``,
       ``u_gen.rd_perm_q``, ``u_gen.rd_col_q`` (``u_axi.fin_o[0]``)
     - 1,808
     - Constant, no load (24)
     - Mode not yet built. Permutation and column map (sorted QRD, GMD),
       iteration count (EVD) and the flags that only those modes set are
       zero, and so are the reserved and upper status bits of held records,
       which ``um_jobq`` writes as zero.

Synthesis can't prove across the units that every job is QRD, so some
registers that only a mode not yet built reaches are still in the netlist
of ``um_mdp``. They are 15,552 bits of the right-basis memory of
``um_ctx``, 4,590 bits of the right-basis pool of ``um_st`` and the
``right_basis``, ``perm_basis`` and ``pivoted`` bits of the store job
table. The registers of ``um_mdp`` will grow again as EVD, GMD and sorted
QRD are built.

Register-file macros
--------------------

The context banks, the staging buffer and the store buffer are built of
the platform's 1R1W register files, 128 macros in all (see Register-file
macros in ``doc/core.rst``). Their pins and timing come from the
platform's LEF and Liberty files, ``fakeregfile_64x64`` and
``fakeregfile_32x46`` in ``lef/`` and ``lib/NLDM/`` of the ASAP7
platform.

.. list-table::
   :header-rows: 1

   * - Item
     - ``fakeregfile_64x64``
     - ``fakeregfile_32x46``
   * - Words and bits
     - 64 x 64
     - 32 x 46
   * - Size (LEF) and area (Liberty)
     - 8.36 x 28.0 um, 229.3 um²
     - 6.08 x 16.8 um, 82.4 um²
   * - Read port
     - ``rclk``, ``ren_in``, ``raddr_in[5:0]``, ``rdata_out[63:0]``
     - ``rclk``, ``ren_in``, ``raddr_in[4:0]``, ``rdata_out[45:0]``
   * - Write port
     - ``wclk``, ``wen_in``, ``waddr_in[5:0]``, ``wdata_in[63:0]``,
       ``wmask_in[63:0]``
     - ``wclk``, ``wen_in``, ``waddr_in[4:0]``, ``wdata_in[45:0]``,
       ``wmask_in[45:0]``
   * - Clock to ``rdata_out``
     - 218 ps at every slew and load
     - 218 ps at every slew and load
   * - Setup and hold of every other input
     - 50 ps and 50 ps
     - 50 ps and 50 ps
   * - Input pin load
     - 5 fF
     - 5 fF
   * - Minimum clock period
     - 157 ps
     - 157 ps

The Liberty files launch the read data at the rising edge of ``rclk``, so a
read returns its word in the next cycle. They give no function for
``ren_in``, ``wen_in`` or ``wmask_in``. The RAM wrapper drives all three
active high, a mask bit of one writing its bit, as the platform's
behavioural view of ``fakeregfile_32x46`` takes both enables. That view
ignores the mask, and the view of ``fakeregfile_64x64`` has other ports
than its LEF and Liberty, so neither view is used. The project's own models
in ``dv/macros/`` stand in for the macros in simulation. Each Liberty file
is in nanoseconds and picofarads, which synthesis converts, and the macro
libraries are read last because the first library sets the units. The
platform has one Liberty file a macro, and ``syn/config.mk`` gives the same
file to the slow and the fast corner. Its 50 ps hold time then also holds
at the fast corner, where layout must meet it on every macro input.

Before and after
~~~~~~~~~~~~~~~~

Each unit was synthesized with::

   make synth TOP_MODULE=<unit> TOP_FILELIST=rtl/<unit>.f BUILD=build/impl/<unit> SYNTH_THREADS=2
   make synth-macro-paths TOP_MODULE=<unit> TOP_FILELIST=rtl/<unit>.f BUILD=build/impl/<unit>

on a copy of commit ``d6f60f5``, with every array in flops, and on a copy of
commit ``d548fff``, with the macros, to which the second target was copied
from commit ``dde0386``. ``um_ld`` was built once more from commit
``28eff83``, in which a word of one part has its write mask tied high. The
estimate is synthesis's own (``FLOW-040``), and the written-netlist slack is
the worst endpoint of the netlist timed as written. The last column is the
worst path that starts at a macro's ``rdata_out``, from ``make
synth-macro-paths``.

.. list-table:: ``make synth`` of the units with the arrays in flops and in macros
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (um²)
     - Estimate (ps)
     - Written netlist (ps)
     - Macro read data (ps)
   * - ``um_ctx``, flops
     - 1,012,350
     - 217,317
     - 147,866.1
     - +3
     - -462.8
     - (none)
   * - ``um_ctx``, 48 macros
     - 408,955
     - 48,837
     - 69,298.1
     - +2
     - -18.4
     - +1,025.0
   * - ``um_ld``, flops
     - 286,590
     - 77,164
     - 43,162.1
     - +2
     - -116.4
     - (none)
   * - ``um_ld``, 16 macros
     - 69,775
     - 15,902
     - 14,631.4
     - +1
     - -1,500.9
     - +577.2
   * - ``um_ld``, 16 macros, mask tied high
     - 69,561
     - 15,899
     - 14,607.5
     - +18
     - -169.9
     - +534.8
   * - ``um_st``, flops
     - 221,924
     - 60,102
     - 33,454.8
     - +2
     - +54.3
     - (none)
   * - ``um_st``, 64 macros
     - 69,960
     - 16,084
     - 15,759.7
     - +30
     - -101,806.3
     - +1,126.8

The macros take 11,007.6 um² of ``um_ctx``, 3,669.2 um² of ``um_ld`` and
5,274.4 um² of ``um_st``. Synthesis did not relax the clock in any run.

The read paths meet the clock with 534 ps or more to spare. In ``um_ctx``
the read data reaches the PE operand registers through the operand crossbar
in 653 ps, 218 ps of it in the macro, so the operand stage and the context
turn T of 34 cycles are unchanged.

In the written netlist each macro pin loads 5 fF, several times a cell
input, and wide nets are left unbuffered. In the first build of ``um_ld``
the write enable of a staging bank drove the 58 mask pins and the enable of
its macro, and the worst path, at -1,500.9 ps, reached a write address gated
by it. A staging word has one part, so the wrapper now ties its mask high
and the enable alone gates the write. The worst path into a staging macro
then has +852.3 ps, and the worst endpoint of ``um_ld`` is an input-port
path of the read engine (``desc_req_valid_i`` to ``u_rd.cur_rest_q``),
which does not pass a macro.

In ``um_st`` the enable of the V and L pools drives the write masks of all
16 banks, 1,728 pins, from one register, and the written netlist misses at
those pins by 101.8 ns. Synthesis's estimate buffers this net and meets the
clock (+30 ps), and layout must buffer it too. The word of a store bank has
three parts and the P pool is written only for some jobs, so the wrapper
keeps these masks.

The worst endpoint of ``um_ctx`` is an input-port path into the scalar write
data, which does not pass a macro. Before the change it was a port path into
a read register of the scalar file.

Layout
------

Each unit is laid out from its own synthesis with ``make pnr-unit-<unit>``
(see Running the flow), with ``SYNTH_THREADS=2`` and ``PNR_CORES=2``, from
the one ``syn/config.mk`` and ``syn/um_mdp.sdc``. The table gives the
figures of the final report at both corners, the router's DRC count and the
verdict of the equivalence check of the routed netlist against the RTL,
with the commit whose RTL was laid out. Cells are standard cells after
layout (fill and tap cells not counted) and the area is their area.

.. list-table:: ``make pnr-unit-<unit> SYNTH_THREADS=2 PNR_CORES=2``
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Macros
     - Area (um²)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - RTL
   * - ``um_regs``
     - whole
     - 13,905
     - 0
     - 1,738.3
     - +69.3
     - +75.8
     - +647.0
     - +9.0
     - 0
     - equivalent
     - ``d6f60f5``
   * - ``um_gmd``
     - whole
     - 105,249
     - 0
     - 13,344.7
     - +128.1
     - +71.6
     - +697.8
     - +8.8
     - 0
     - equivalent
     - ``6bc7b67``
   * - ``um_jobq``
     - whole
     - 180,209
     - 0
     - 22,259.3
     - +38.1
     - -199.8
     - +660.8
     - -133.9
     - 0
     - equivalent
     - ``d6f60f5``
   * - ``um_ld``
     - whole
     - 112,901
     - 16
     - 18,249.3
     - +154.0
     - +54.2
     - +483.1
     - +2.6
     - 0
     - equivalent
     - ``ee2d890``
   * - ``um_st``
     - whole
     - 105,171
     - 64
     - 20,066.5
     - -12,552.4
     - -236.9
     - -11,477.3
     - -152.3
     - 0
     - not run
     - ``ee2d890``

Every net was routed in each of these runs: ``syn/check_layout.py``
compares the nets that the router finished with the nets of the final
design, and they were equal.

``um_jobq`` fails hold at both corners (276 endpoints, -5,753 ps in all).
Every failing path starts at an input port. The worst runs from
``desc_beat_i[172]`` to ``u_check.job_data_q[96]``: the data arrives at
116 ps, 50 ps of minimum input delay and two cells, while the register sees
the clock at 242 ps at the slow corner once the tree is built. Repair found
19,237 endpoints with hold violations after global routing and placed
61,391 repair buffers (5,356 um², 24% of the unit's area), most of them for
hold, and could not close the rest. The earlier layout of ``um_jobq`` with
the same constraints met hold (+5.5 ps at the fast corner) with about
50,000 hold buffers. The inputs of a unit are driven inside ``um_mdp`` by
registers on the same clock tree, so they can't change before the tree's
insertion delay plus a clock-to-output delay. Proposed constraint: time the
ports of a unit against a virtual clock of the same period whose source
latency (``set_clock_latency -source``) is the insertion delay of the
unit's tree, and keep the 50 ps and 20 ps as the minimum delays beyond it.
A second attempt with this change was not run, and the constraints are
unchanged, so the miss stands for ``um_jobq``.

``um_st`` fails setup at both corners because ``u_buf.valid_q`` drives
1,793 pins, the write enables and masks of every store-buffer macro tile,
through one buffer left at 9.1 pF. A registered write enable per bank or
per tile in ``um_st_buf`` is the fix, and it was not built in this release.
Its hold miss has the same input-port cause as that of ``um_jobq``. The
equivalence check of its routed netlist was not run, because the layout
finished after the other runs had ended.
The layout check stops ``make pnr`` before the equivalence check, which
was then run alone with ``make pnr-equivalence`` on the routed netlist and
found it equivalent to the RTL.

The PE arrays (``um_pev`` and ``um_peb``, 16 copies of a PE each) are
represented by ``syn/um_pe_pair.sv``, one value PE and one basis PE with the
basis PE's lockstep direction inputs tied to the value PE's direction
outputs. It leaves out the other 15 PEs of each array and the select of each
lockstep direction bit over the 16 value PEs (``um_pev`` and ``um_peb``),
so the lockstep path of the pair is one net shorter than in the arrays. The
lockstep select of each PE leaves as an output port so that its registers
stay in the netlist.

Netlist simulation
------------------

``make gate-test`` runs ``dv/tests/gate/test_gate.py`` on a synthesized
netlist in the simulator, with the PDK's cell models and the register-file
macro models of ``dv/macros/``. Every register starts unknown, since the
netlist gets no random start. It holds two tests:

- ``test_reset_from_unknown`` resets the block and requires every AXI valid
  and ready output, both AXI4-Lite responses and the four interrupt lines to
  be 0 or 1 on each of the 20 cycles after reset.
- ``test_short_job_list`` runs a 4x4 QRD, an 8x8 GMD and an 8x8 EVD from one
  ring and compares every output region with the model.

By default it takes the whole design's netlist from ``make synth``. With
``GATE_UNIT=<unit>`` it takes that unit's netlist from ``make
pnr-unit-<unit>`` in place of the unit's RTL in ``um_mdp``, so a unit's
netlist can be checked at the top level without the whole design's. The
normal ``make test`` does not pick these tests up.

In this release ``make gate-test GATE_UNIT=um_gmd`` was run with the
netlist of ``um_gmd`` (RTL of ``6bc7b67``) in the RTL of ``um_mdp`` from
before the macro merge, and both tests passed. Every control output was
known on each of the 20 cycles after reset, and the three jobs ended OK
with all three output regions equal to the model. On the shared machine
the run took 81 minutes. The whole design's netlist was not
simulated, and no other unit's netlist was.

Not run
-------

- The whole design was not laid out. It is far above the 40,000 cells at
  which the layout is taken unit by unit.
- ``um_st`` was still in layout when this was written.
- ``um_seq``, ``um_evd``, ``um_ctx`` and the PE pair (``um_pe_pair``)
  were not laid out in this release for lack of time. ``make pnr-units``
  lists them, and ``make pnr-unit-<unit>`` runs each. The earlier layout of
  ``um_seq`` (+103.3 ps setup and +4.6 ps hold) was made on its RTL before
  the staged expansion and is not repeated here.
- ``um_regs`` and ``um_jobq`` were laid out on the RTL of ``d6f60f5`` and
  ``um_gmd`` on that of ``6bc7b67``. ``um_gmd`` has not changed since.
  ``um_regs`` and ``um_jobq`` changed afterwards (timing fixes, the
  completion-ring room rule, the index-error counter and the dispatch
  queue of 32 entries), and their layouts were not repeated on that RTL.
- The machine was shared and heavily loaded during these runs, so the run
  times (4 minutes for ``um_regs``, 55 for ``um_gmd`` and 93 for ``um_jobq``)
  are no guide to the flow's own speed.

Failing paths and proposed fixes
--------------------------------

A path fails when synthesis's estimate or the routed layout shows negative
slack. Paths whose written-netlist timing is far below zero and whose
estimate has a few picoseconds to spare are listed as at risk, because the
layout of those units was not run. The fixes are proposals for the owners.

.. list-table::
   :header-rows: 1

   * - Path
     - Unit
     - Measured
     - Proposed RTL fix
   * - P1, ``pack_order_q`` and ``pack_group_q`` to ``commit_next_index_q``,
       ``commit_result_q`` and ``step_q``
     - ``um_seq``
     - Fixed. The pack stage now reads a constant table built at
       elaboration over order, width and group position, and the whole
       design moved from -126 ps to -10 ps (``make synth``, 9.5 minutes with
       four threads). The remaining -10 ps is the issue expansion of
       ``um_seq_issue`` (``expand_q`` to the bank-read fields of
       ``step_q``), where later groups overwrite the bank fields of earlier
       ones in a priority chain. ``um_seq`` alone then measures +3 ps. Before
       the fix: -126 ps by the estimate of ``make synth`` on ``um_mdp``
       (to ``step_q``), -448.2 ps and 46 cells in the written netlist (to
       ``commit_next_index_q``). The unit alone met
       its estimate (+60 ps) and its layout (+103.3 ps). Why the two
       estimates differ was not examined. The GMD descriptions later grew
       the issue expansion to -10,002 ps, and it has since been split into
       stages (see Whole design).
     - ``um_seq_pack`` reads four candidate groups from the QRD table, fits
       them one after another (PE counts added, bank and element masks
       accumulated) and then adds the count to the group index. All of this
       depends only on order, width and group index, so build the group
       count, the PE bases and the touch mask for every order, width and
       index at elaboration into a constant table, as ``build_qrd_table``
       does, and leave the pack stage a table read and one 7-bit add.
       Splitting the fit over two cycles also works, but then a context
       must not be selected again until its index is written back.
   * - P2, lockstep direction to the rotation stage of another PE
     - ``um_pev`` and ``um_peb``
     - Met by ``um_peb`` alone, and by ``um_pev`` alone apart from the two
       paths named in Processing elements, after the retiming described
       there. The basis PE now forms both lane sums, and the lockstep bit
       only picks one. ``um_mdp`` was not synthesized again, so the path
       from registers of ``um_pev`` into ``um_peb`` was not measured. The
       earlier figures follow. Both units built together
       (``make synth TOP_MODULE=um_pe TOP_FILELIST=dv/unit/um_pe/dut.f``,
       which also times the written netlist) went from 0 to +8 ps by the
       estimate and from -395.6 to -256.2 ps in the written netlist. Their
       worst endpoint is now an input port to the first alignment stage
       (``vpe_in_i[778]`` to ``u_pev.g_pe[6].u_pe.u_align.ref_y_q1[0]``, 12
       cells), the worst between registers is the gain add of a value PE
       (-164.7 ps, ``u_gain.g_gain.prod_sum_q[24]`` to ``magnitude_o[24]``),
       and that of ``u_peb`` is its normalization rounding (-146.4 ps). No
       lockstep path is among the ten worst. Alone (``make synth`` with
       ``TOP_MODULE`` set to the unit), ``um_pev`` went from +23 to +13 ps
       and from -298.1 to -204.6 ps, its worst endpoint now the angle add of
       a chain stage (``g_rot[7].u_stage.z_o[31]`` to
       ``g_rot[8].u_stage.z_o[25]``), and ``um_peb`` from +6 to +3 ps and
       from -98.2 to -134.8 ps, on the same normalization path as before.
       Before the first fix: the ten worst endpoints of ``um_mdp`` (-555.0
       ps, 38 to 43 cells) and -451.6 ps inside ``um_pev``. After the
       changes of P7, no lockstep path of ``um_pev`` alone has negative
       slack in the written netlist.
     - A lockstep rotation, value or basis, runs ``PE_LOCK_LAG`` = 1 cycle
       behind its direction source and takes each direction bit from the
       register in which the source stored it (``rot_word[k+1][k]``), and
       the quadrant bit from ``word_q`` one stage after ``PE_QUAD_STAGE``.
       The value PE's rotation chain has 21 stages, so ``L_PE`` stays 30
       and T stays 34 (see the pipeline section of the arithmetic chapter).
       Every lockstep source must be a direction source of the same step.
       Each chain stage takes its add/subtract terms, one-hot shift selects
       and holds from registers loaded a stage ahead (``lane_q`` and
       ``terms_q``), with a copy for each half lane. Synthesis joins equal
       registers, so these copies are written in blocks with the ``keep``
       attribute. The start values of stage 3 take a one-hot select decoded
       in stage 2 (``start_sel_q``). Each 26-bit lane add is split at bit
       13 with the upper half formed for both carries, and the angle adds
       form both signed sums and pick one by the direction. The
       exponential's first stage shifts by the low three exponent bits and
       forms its small magnitude a stage later.
   * - P3, ring configuration to ``u_fetch.addr1_q`` and ``u_rec.limit_q``
     - ``um_jobq``
     - Fixed. ``um_jobq`` alone (``make synth`` and ``make synth-paths``):
       before the fix, -267.1 ps and a total of -133,472 ps in the written
       netlist, from ``ring_cfg_i`` to ``addr1_q`` and ``limit_q``, and +34
       ps by the estimate. After it, no path starts at ``ring_cfg_i``, the
       written netlist shows -167.0 ps and a total of -1,584 ps, and the
       estimate +35 ps. The worst paths left run from ``desc_beat_i`` to
       ``u_check.in_end_q`` and ``out_end_q``, which the fix did not touch
       (-193 ps before it). The layout was not run again. Before the fix the
       first layout failed (-36.4 ps setup, -2.4 ps hold) and passed with the
       repair margins (+15.0 ps).
     - ``um_jobq`` registers the ring configuration (``cfg_q``), the ring
       enable, abort and start as ``gate_q``, and the submission and
       completion ring sizes and masks. ``QUOTA`` passes a second register
       (``quota_q``), and a difference between the two holds the grant for
       a cycle. The record bounds are kept as three registers (``space_q``,
       ``wrap_q``, ``room_q``) whose minimum is taken at the ring choice,
       and ``limit_q`` is gone. The fetch pointer, reservation and credit
       sums are formed from registers and selected by the grant. The base,
       size and window registers change only while a ring is disabled and
       idle, and the later use of ``SQ_PROD``, ``CQ_CONS``, ``CTRL``,
       ``QUOTA`` and ``WEIGHT`` is stated in doc/interface.rst.
   * - P4, ``u_table.used_q`` to ``status_q``, and ``u_table.retire_ptr_q``
       to ``held_q`` and ``in_record_q``
     - ``um_jobq``
     - Fixed. In the same runs of ``um_jobq`` alone, the worst path between
       registers went from -8.6 ps (``retire_ptr_q`` to ``in_record_q``) to
       -0.5 ps (``u_rec.space_q`` to ``hint_valid_q``), and the retire
       search of the table shows +21.6 ps. ``um_mdp`` was not synthesized
       again.
       Before the fix: -192.7 ps and 48 cells (the first) in ``um_mdp``'s
       written netlist, and -336.6 ps and 53 cells (the second) in the
       earlier build of ``um_mdp``.
     - The next free entry is kept as a registered one-hot
       (``free_next_q``). It is searched in groups of eight from ``used_q``
       for both outcomes of the current allocation, and the arriving
       descriptor only selects one. The entry is written by the one-hot
       without a decode, and an entry freed in a cycle is found from the
       next. The retire pointer is a mask (``retire_mask_q``), the pick is
       one-hot and registered (``retire_pick_q``), and ring and status are
       read by AND-OR in the next cycle, so the entry is freed, ``held_q``
       falls and the completion event leaves one cycle later than before.
   * - P5, completion event and register writes to ``count_q``
     - ``um_regs``
     - Passes layout (+69.3 ps setup at the slow corner). -98.2 ps and 29
       cells in ``um_mdp``'s written netlist, from ``cpl_event_o`` of
       ``um_jobq``.
     - No change needed for timing. If the margin shrinks, register the
       counter clear and the event decode one cycle ahead of the saturating
       add.
   * - P6, ``u_axi.u_order_fifo.rd_ptr_q`` to ``m_axi_wdata_o``, and
       ``u_axi.u_ready_fifo.rd_ptr_q`` to ``u_axi.awaddr_q``
     - ``um_st``
     - Fixed. In ``um_st`` alone the written netlist now has no negative
       endpoint, and its worst is +54.3 ps with 31 cells (``make
       synth-paths``, ``u_axi.part_q`` to ``u_axi.aw_q[47]``, the next-page
       address). Synthesis's estimate is +2 ps (``make synth``), on the
       buffer read from ``u_gen`` to ``u_buf``, which this change left as
       it was. Builds of intermediate versions of this change gave +21 to
       +41 ps on paths into ``u_buf``, so the estimate moves by a few tens
       of picoseconds from build to build. Before the fix: +4 ps by the
       estimate (the first path), -94.0 ps and 30 cells in the written
       netlist (the second), and -225.3 ps and 18 cells from ``resv_i`` to
       ``u_resv.jobs_q``, the worst endpoint of the unit. The registers grew
       from 55,638 to 60,102, most of them for the four record bursts that
       are now held (1,330 bits each).
     - AW and W are driven from an output register with a skid register
       behind it, so ``AWREADY`` and ``WREADY`` reach only those registers
       and the ports see only registers. The ready queue and the W order
       queue have a registered head, and the head job's address and burst
       sizes are copied from the job table when it enters the head, so the
       AW stage reads no FIFO or table by pointer. The job table entry is
       written a cycle after the reservation, which takes the region
       arithmetic and the table's write enables off ``resv_i``. The beat
       generator keeps its output room in a register (``credit_q``) instead
       of adding up the valid bits of its pipeline before each issue.
   * - P7, first gain stage and angle step of the value PE
     - ``um_pev``
     - Fixed, see Processing elements: ``um_pev`` alone now gives +137 ps
       by the estimate and -26.2 ps in the written netlist, on paths
       outside the gain and the angle step. The earlier figures follow.
       ``um_pev`` alone, ``make synth TOP_MODULE=um_pev``, with
       ``SCALE`` and ``CROTZ`` in place. On commit ``8584fc4``, before these changes, the run gave
       the earlier figures again: +13 ps by the estimate, -204.6 ps (33
       cells, the angle add of P2) and a total of -106,961 ps in the written
       netlist. A first round of fixes gave +52 ps, -228.1 ps (14 cells,
       ``in_i[1691]`` to ``g_pe[14].u_pe.u_align.ref_y_q1[3]``) and a total
       of -78,663 ps. The second round, which the RTL holds, gives +16 ps,
       -240.4 ps (33 cells, the row that adds the coefficient for a negative
       value, ahead of the partial-product tree) and a total of -55,747 ps.
       A longer listing of the same netlist (its 4,000 worst endpoints, not
       a make target) shows 1,118 negative endpoints, all of them in the
       first gain stage (down to -240.4 ps, from ``coef_x_q`` and
       ``coef_y_q`` and from the sign bit of the last chain stage) and in
       the angle add of the chain (down to -72.0 ps, from the step select in
       ``lane_q``), against 2,447 before, which also covered the alignment,
       the lockstep and sign directions, the lane adds, the gain add, the
       log, angle and exponential adds and the input ports. The area grew
       by 18% (from 63,456.4 um²), most of it for the second sum of each
       lane. ``um_peb`` and ``um_mdp`` were not synthesized again.
     - Done: each micro-rotation of a value PE forms the sum and the
       difference of each lane, and the direction (lockstep bit, sign of y
       or z) only picks one. Every add that was one ripple chain is split
       into kept half-word parts, the upper part formed for both carries:
       lanes, angle steps, gain add, ``PRE`` and ``SCALE`` add, log offset,
       angle fold and exponential remainder. Without ``keep`` synthesis
       joins the parts again. The alignment registers only the exponent
       differences in stage 0 and picks the shift side in stage 1, the log
       rows are built from a registered exponent, the own quadrant bit is
       resolved at issue, and both rounding increments are formed before
       the quadrant bit picks one. The exponential's remainder is zero for
       other operations and joins the chain by an OR. The angle step is
       picked by a one-hot select from ``lane_q``. Then the gain took the
       signed value with a constant correction row, so no fold or adder sits
       ahead of its tree, with coefficient copies for each half row (see
       Processing elements).
   * - P8, ``u_pack.gen2_group_q`` to ``u_pack.use_usage_q``
     - ``um_seq``
     - At risk. In the second build of ``um_seq`` alone (see Whole design)
       this is the latest path by the estimate (+45 ps) and -231.6 ps in
       the written netlist. The first build, without EVD descriptions, had
       no path into ``use_usage_q`` among the three worst of the packer.
     - The use stage of the packer forms the PE counts, bank masks and
       touched elements and entries of four described groups
       (``desc_use`` of ``gmd_desc`` and ``evd_desc``) in one cycle.
       Proposed: split it into two registered stages, per lane and then the
       OR over the lanes, so that a packed step is ready seven cycles after
       its pick instead of six. Synthesis also counts a large share of the
       packer's gates in the lane indices that ``gmd_desc`` computes
       (``desc.v[lane]``), which constant lane indices would avoid.
   * - P9, ``u_fix.sign_o`` to ``u_track.diff_q3`` in ``um_gmd_track``
     - ``um_gmd``
     - Improved. -227.9 ps in the written netlist of ``um_mdp`` (commit
       ``f3bb6bf``). ``um_gmd`` alone (``make synth TOP_MODULE=um_gmd
       TOP_FILELIST=rtl/um_gmd.f``) gave -105.2 ps on this path before the
       change, with an estimate of -75 ps. The first attempt split the
       add: the estimate went to +6 ps and the worst endpoint of
       ``u_track`` to -84.8 ps, the alignment in ``um_gmd_fix``. The second
       attempt, which the RTL holds, also aligns with one shift: estimate
       +5 ps, worst endpoint of ``u_track`` -82.4 ps, which is this add
       again, now behind a carry of fan-out 18 that the written netlist
       leaves unbuffered. The worst endpoint of the unit moved to the
       context start (``start_i`` to ``s1_wait_q``, -155.0 ps from the
       input budget of 30%).
     - ``m - V_k`` is split at bit 17 into kept parts, the upper half
       formed for both carries, and the subtraction takes the carry-in of
       the lower half instead of a separate increment. ``um_gmd_fix``
       aligns the significand with one right shift from the top of the
       exact range in place of a left and a right shift and their select.
       The settled bits and their cycle are unchanged.
   * - P10, ``u_beat.beat_slot_q`` to ``u_beat.side_q`` and
       ``u_beat.red_row_q`` to ``u_beat.slot_row_max_q``
     - ``um_ld``
     - Improved. -124.3 ps in the written netlist of ``um_mdp`` (commit
       ``f3bb6bf``). In ``um_ld`` alone the first path went from -36.9 ps
       to +134.4 ps and the second from -15.5 ps to +10.5 ps. The worst
       endpoint of ``u_beat`` is now -42.8 ps, from the set-up decision of
       ``u_ctl`` through a decode of fan-out 129 to the slot registers,
       which the change did not touch. The first attempt, without the
       parallel maximum, left the merge at -29.3 ps.
     - The slot state of the next beat (format, order, block exponent,
       position and beats left) is looked up one cycle ahead from
       ``beat_slot_i`` into registers, with a beat or a set-up of the same
       slot in that cycle taken from the update. The accumulators of the
       slot entering the merge are looked up in the same way, and the merge
       takes the largest of five exponents by parallel compares instead of
       a tree three compares deep. Assertions check the looked-up values
       against the slot registers. Beats, writes and the screening result
       keep their cycles.
