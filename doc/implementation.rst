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
   make synth-paths

``make synth`` prints cells, registers, area and the worst setup slack by
synthesis's own estimate of the layout (wires, clock tree and port buffers).
``make synth-paths`` times the written netlist with ideal clocks, wire loads
by fan-out and wide nets left unbuffered, and writes the ten worst
endpoints, the ten worst between registers and the three worst in each
instance below the top to ``paths.txt`` beside the netlist. Its slack is
lower than the estimate. On ``um_regs`` it gave -124.7 ps where the estimate
gave +13 ps and the routed layout +69.3 ps, so treat it as a ranking of
paths, not as a sign-off figure.

A unit is built alone from its own file list, ``rtl/<unit>.f``, which names
the packages first. ``SDC_FILE`` must be given for synthesis because the
``Makefile`` otherwise looks for ``syn/<unit>.sdc``, and must not be given
for layout, where a relative path would reach the flow's own make::

   make synth       TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f SDC_FILE=syn/um_mdp.sdc BUILD=build/impl/um_jobq
   make synth-paths TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f SDC_FILE=syn/um_mdp.sdc BUILD=build/impl/um_jobq
   make pnr         TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f BUILD=build/impl/um_jobq PNR_CORES=2

The figures below were measured with exactly these commands, with the unit
name in place of ``um_jobq``. ``BUILD`` only places the outputs, and
``SYNTH_THREADS`` (1 to 4 here) does not change the netlist. ``make pnr``
ends with the equivalence check of the routed netlist against the RTL. Where
the layout check stops it first, ``make pnr-equivalence`` with the same
variables runs that step alone.

``make synth`` of ``um_mdp`` took 9.5 to 14 minutes with
``SYNTH_THREADS=4`` and some 5 GB of memory, and ``make synth-paths`` another
2 to 3 minutes.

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

.. list-table:: ``make synth`` and ``make synth-paths`` on ``um_mdp``
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,652,523
   * - Registers
     - 372,532
   * - Area
     - 240,514.2 um²
   * - Worst setup slack, slow corner, synthesis estimate
     - -10 ps, from ``u_seq.expand_q[54]`` to ``u_seq.step_q[2327]``, after
       the fix of path P1 (-126 ps before it)
   * - Worst setup slack, slow corner, written netlist
     - -523.8 ps after the fix of P1 (-555.0 ps before it)
   * - Clock relaxed by synthesis
     - No. The miss was 7.3% before the fix of P1 and is 0.6% after it,
       and the netlist was built at 1,739 ps.
   * - Register bits found constant
     - 8,560 (for example ``angle_q4[0]`` of the value PEs)

The ten worst endpoints of the written netlist all belong to one path
family, the lockstep direction of the PEs (see path P2 below).

.. list-table:: Ten worst endpoints, ``make synth-paths`` on ``um_mdp``
   :header-rows: 1

   * - Slack (ps)
     - Cells
     - Start
     - End
   * - -555.0
     - 42
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.x_o[25]``
   * - -537.1
     - 41
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.x_o[24]``
   * - -535.1
     - 42
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.y_o[25]``
   * - -514.5
     - 42
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.y_o[24]``
   * - -507.0
     - 43
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.y_o[15]``
   * - -486.6
     - 43
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.y_o[14]``
   * - -478.6
     - 39
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.x_o[15]``
   * - -473.3
     - 40
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.x_o[23]``
   * - -460.8
     - 38
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.x_o[14]``
   * - -460.6
     - 39
     - ``u_pev.g_pe[10].u_pe.rot_ctrl[4][16]``
     - ``u_peb.g_pe[12].u_pe.g_rot[4].u_stage.y_o[25]``

The worst endpoint of each instance gives a wider view:

.. list-table:: Worst endpoint in each unit, ``make synth-paths`` on ``um_mdp``
   :header-rows: 1

   * - Instance
     - Registers
     - Slack (ps)
     - Cells
     - Start
     - End
   * - ``u_peb``
     - 33,328
     - -555.0
     - 42
     - ``u_pev.g_pe[9].u_pe.rot_ctrl[5][16]``
     - ``u_peb.g_pe[15].u_pe.g_rot[5].u_stage.x_o[25]``
   * - ``u_pev``
     - 48,720
     - -451.6
     - 41
     - ``u_pev.g_pe[10].u_pe.rot_ctrl[4][16]``
     - ``u_pev.g_pe[2].u_pe.g_rot[4].u_stage.x_o[25]``
   * - ``u_seq``
     - 16,496
     - -448.2
     - 46
     - ``u_seq.pack_order_q[2]``
     - ``u_seq.commit_next_index_q[5]``
   * - ``u_jobq``
     - 20,496
     - -192.7
     - 48
     - ``u_jobq.u_table.used_q[124]``
     - ``u_jobq.u_table.status_q[40][3]``
   * - ``u_ld``
     - 76,124
     - -110.2
     - 24
     - ``u_ld.u_beat.final_slot_q[2]``
     - ``u_ld.u_beat.done_zero_line_o``
   * - ``u_regs``
     - 1,773
     - -98.2
     - 29
     - ``u_jobq.u_table.cpl_event_o[2]``
     - ``u_regs.count_q[143]``
   * - ``u_st``
     - 42,571
     - -48.1
     - 26
     - ``u_st.u_axi.u_ready_fifo.rd_ptr_q[2]``
     - ``u_st.u_axi.awaddr_q[39]``
   * - ``u_ctx``
     - 133,024
     - +275.5
     - 15
     - ``u_seq.step_q[612]``
     - ``u_ctx.wr_data_q[1097]``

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
     - 109,958
     - 16,753
     - 14,414.4
     - +60
     - ``ring_aborting_i[0]`` to ``resv_q[25]``
     - -212.8, 40
   * - ``um_ctx``
     - 1,014,698
     - 217,260
     - 148,175.1
     - +5
     - ``step_valid_i`` to ``g_mem[1].u_mem.g_bank[10].u_re.rd_data_o[1]``
     - -257.3, 13
   * - ``um_pev``
     - 399,323
     - 83,712
     - 57,029.6
     - +3
     - ``g_pe[7].u_pe.rot_ctrl[1][15]`` to ``g_pe[2].u_pe.g_rot[1].u_stage.y_o[25]``
     - -312.8, 10
   * - ``um_peb``
     - 179,283
     - 38,864
     - 27,165.0
     - +18
     - ``vdir_i[325]`` to ``g_pe[2].u_pe.g_rot[10].u_stage.y_o[25]``
     - -99.2, 29
   * - ``um_st``
     - 201,764
     - 55,638
     - 30,962.4
     - +4
     - ``u_axi.u_order_fifo.rd_ptr_q[3]`` to ``m_axi_wdata_o[87]``
     - -225.3, 18

The units add up to 2.3 million cells and 515,942 registers, against 1.6
million cells and 372,532 registers for the whole design. Once the units are
connected, synthesis drops registers that are constant or that nothing
reads. ``um_ctx`` keeps 217,260 registers alone and 133,024 in ``um_mdp``,
``um_pev`` 83,712 and 48,720. Which registers were dropped, and why, was not
examined. The owners should confirm that they are meant to be unused.

Layout
------

``um_regs``, ``um_jobq`` and ``um_seq`` were laid out with ``make pnr`` as
shown above, with ``PNR_CORES=2``. Every net was routed, because the flow's detailed-route
step stops with an error on an unrouted net.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``um_regs``
     - ``um_jobq``
     - ``um_seq``
   * - Routed signal nets
     - 13,756
     - 173,258
     - 146,387
   * - Router DRC violations
     - 0
     - 0
     - 0
   * - Antenna violations
     - 0
     - 0
     - 0
   * - Setup slack, slow corner (ps)
     - +69.3
     - +15.0
     - +103.3
   * - Hold slack, slow corner (ps)
     - +75.8
     - +59.8
     - +67.6
   * - Setup slack, fast corner (ps)
     - +647.0
     - +625.9
     - +421.6
   * - Hold slack, fast corner (ps)
     - +9.0
     - +5.5
     - +4.6
   * - Standard cells after layout
     - 13,905
     - 174,927
     - 149,282
   * - Timing repair buffers
     - 3,721
     - 57,735
     - 32,553
   * - Equivalence of routed netlist and RTL
     - equivalent
     - equivalent
     - equivalent
   * - Run time of ``make pnr``
     - 1 min 57 s
     - 11 min 20 s
     - 14 min 51 s

The first ``um_jobq`` layout, before the repair margins and the floorplan
hook were added, failed with -36.4 ps setup at the slow corner (16
endpoints, from ``ring_cfg_i[170]`` to ``u_fetch.addr1_q[0][39]``) and -2.4
ps hold at the fast corner (348 endpoints, such as ``u_fetch.addr1_q[0][18]``
to ``u_fetch.addr2_q[0][18]``). Router DRC was 0 and the routed netlist was
equivalent to the RTL. The setup path carried eleven hold buffers (338 ps) at
its endpoint, which hold repair had placed there for a shorter path to the
same register.

About 50,000 of the repair buffers of ``um_jobq`` are hold buffers (24,795
placed at clock tree synthesis and 25,886 after global routing). All repair
buffers together take 5,148.8 um², 24% of the unit's cell area after layout.
A likely cause is the minimum input delay. It is 50 ps from the clock source,
while the unit's registers see the clock some 150 ps later at the fast corner
once the tree is built. If the inputs of a unit are driven by
registers on the same clock tree, as they are inside ``um_mdp``, the minimum
input delay can be raised to their insertion delay plus a clock-to-output
delay. The buffers were not traced path by path, and the change was not made,
since it needs the integration's agreement.

Not run
-------

- The whole design was not laid out. Its size (1.6 million cells) is far
  above the 40,000 cells at which the layout is taken unit by unit.
- ``um_ld``, ``um_ctx``, ``um_pev``, ``um_peb`` and ``um_st`` were not laid
  out for lack of time. Each is above 170,000 cells (``um_ctx`` above one
  million), and ``um_jobq`` and ``um_seq`` at 110,000 cells took 11 and 15
  minutes on two cores.
- No reduced-size build exists. The sizes are constants of ``um_pkg``,
  not parameters of ``um_mdp``.
- The synthesized netlist was not simulated, neither in the top-level test
  nor from unknown values through reset.
- The RTL changed while these runs were made. The whole design, ``um_seq``
  and ``um_st`` were measured on the latest RTL. ``um_regs`` and ``um_jobq``
  were synthesized again after the RTL was reformatted and gave identical
  netlists, and no later change touched them. ``um_ld``, ``um_ctx``,
  ``um_pev`` and ``um_peb`` were measured on the RTL before its
  reformatting and were not run again. An earlier build of ``um_mdp``,
  before a one-line change in ``um_st_resv.sv``, missed by 144 ps instead of
  126 ps on the same ``um_seq`` path, so figures of a few tens of
  picoseconds move from build to build.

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
       ``commit_next_index_q``). The unit alone meets
       its estimate (+60 ps) and its layout (+103.3 ps). Why the two
       estimates differ was not examined.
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
     - At risk: the ten worst endpoints of ``um_mdp`` (-555.0 ps, 38 to 43
       cells) and -451.6 ps inside ``um_pev``. Alone, the latest path of
       both units by the estimate, with +3 and +18 ps.
     - A PE in lockstep takes direction bit i of stage i from another value
       PE in the same cycle: that PE's ``valid`` and ``rot_ctrl`` choose its
       own direction, ``um_pev`` selects a source for value PEs, ``um_peb``
       selects again through ``lock_sel``, and the 26-bit add or subtract of
       stage i follows. Take the direction from the word that the source
       has already registered (``rot_word[S+1][i]``) and run the locked PE
       one cycle behind its source, or register ``lock_dir`` at the
       consuming PE with one more stage there. Either leaves one select and
       one add per stage, and changes the lockstep latency, which the
       sequencer and the latency assertions of ``um_peb`` must follow.
   * - P3, ring configuration to ``u_fetch.addr1_q`` and ``u_rec.limit_q``
     - ``um_jobq``
     - Failed the first layout (-36.4 ps setup, -2.4 ps hold), passes with
       the repair margins (+15.0 ps). -267.1 ps and 30 cells from
       ``ring_cfg_i`` in the written netlist.
     - ``addr1_q`` adds the ring base to a slot masked by ``(1 <<
       sq_log2_size) - 1``, and ``limit_q`` takes the size mask, four
       subtractions and a chain of three minimums, all from ``ring_cfg_i``
       in one cycle. Register
       the ring configuration at the ``um_jobq`` boundary, with the ring
       size masks decoded into registers, since they change only on a
       register write. No input port then reaches the adders, and the hold
       buffers of the short paths no longer sit on the long ones.
   * - P4, ``u_table.used_q`` to ``status_q``, and ``u_table.retire_ptr_q``
       to ``held_q`` and ``in_record_q``
     - ``um_jobq``
     - At risk: -192.7 ps and 48 cells (the first) in ``um_mdp``'s written
       netlist, -336.6 ps and 53 cells (the second) in the earlier build of
       ``um_mdp``, -8.6 ps and 44 cells in the unit alone. The unit's layout
       passes.
     - Both are searches of the 128-entry table that are encoded to an
       index and decoded again in the same cycle. The lowest free entry is
       found by a priority encoder over ``used_q`` and compared with every
       entry to write ``status_q``. Keep the next free entry as a registered
       one-hot, updated from the next ``used_q``, and write by it directly.
       The retire pick compares all entries with ``retire_ptr_q``, runs two
       priority encoders and reads ``ring_q`` and ``status_q`` by the result
       before ``held_q`` is updated. Keep the pointer as a 128-bit mask
       register, pick one-hot, read by AND-OR, and register the pick so that
       ``held_q`` and the completion event follow a cycle later.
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
     - At risk: +4 ps by the estimate (the first path), -94.0 ps and 30
       cells in the written netlist of the unit (the second).
     - ``m_axi_wdata_o`` is chosen between record and matrix data by the
       head of ``u_order_fifo`` with no register before the port. Drive the
       W channel from registers (a skid buffer on ``wdata``, ``wstrb`` and
       ``wlast``). ``awaddr_q`` takes the head of ``u_ready_fifo`` by its
       read pointer and adds one to the 4 KB page in the same cycle. Give
       that FIFO a registered head.
