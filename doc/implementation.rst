Implementation
==============

``um_mdp`` is synthesized for the ASAP7 RVT cells at the slow corner with one
clock, ``clk_i``, at 1,739 ps (575 MHz), and laid out by the stock
OpenROAD-flow-scripts with the slow (WC) and fast (BC) corners. One pipeline
stage is budgeted for about one 26-bit add. The whole design has some 1.85
million cells, far above the 40,000 past which a block may be laid out unit
by unit. It is synthesized and timed whole, and ``make pnr`` lays out every
unit whole, the PE arrays included, each from its own synthesis and from the
same ``syn/config.mk`` and ``syn/um_mdp.sdc``. The tools behind each step
are listed in ``tools/README.rst``.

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
   * - Port delay reference
     - the clock pin of the unit's first register by name, with its
       propagated arrival
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2.0 fF

The register at the far end of a port hangs on the same balanced clock
tree as the unit's own registers, so the port delays count from the clock
at one of them and not from the ideal edge. After clock-tree synthesis that
pin carries its real arrival at each corner, which is within the tree's
skew of every other register. A fixed source latency would fit neither
both corners nor every unit: the insertion delay at the registers was 52
to 72 ps at the fast corner and 84 to 111 ps at the slow one in the
``um_regs`` layout, and 192 ps at the fast corner in ``um_st``. Counted
from the ideal edge, the minimum input delay met that whole insertion, and
``um_st`` missed hold by 59 ps at both corners on 15,160 endpoints.
Synthesis reads ``-reference_pin`` as the plain clock, which is the
pin's arrival before the clock tree.

``rst_ni`` is released in step with ``clk_i``. It resets ``um_regs``, and
the reset stage of ``um_regs`` resets every other unit (see Reset stage).
The release of both resets is timed as recovery and removal, that of
``rst_ni`` against the input budget. Synthesis leaves both reset nets
unbuffered for layout, so the constraints cut ``rst_ni`` and the reset stage
from timing until layout has built their buffer trees. ``syn/config.mk``
sets ``UM_RESET_TIMED`` for the layout steps, and the constraints read it.
These two cuts are the only timing exceptions.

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

For the whole design alone (``DESIGN_NAME`` ``um_mdp``) it also draws the
register-file macros to the edges of the die (see Layout, Whole design).

Reset stage
~~~~~~~~~~~

``um_regs`` holds the reset of the other units in a register, which
``rst_ni`` clears asynchronously and which is set to 1 at every clock edge
out of reset. Its output ``core_rst_no`` drives the ``rst_ni`` input of
every other unit in ``um_mdp``. ``um_regs`` itself stays on ``rst_ni``, so
its AXI4-Lite ports still accept an access in the first cycle after reset.
The other units take their first clock edge out of reset one cycle after
``um_regs``, before any register write can reach them. The AXI manager
ready outputs ``m_axi_bready_o`` and ``m_axi_rready_o`` therefore rise at
the second rising edge after ``rst_ni`` rises, as the interface
specification gives under Reset, one edge later than ``m_axi_bready_o``
rose with one reset. No other port behaviour changes.

.. list-table:: Reset port of ``um_regs``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``core_rst_no``
     - out
     - Reset of every other unit, active low. Low while ``rst_ni`` is low,
       high from the first clock edge after ``rst_ni`` rises.

The stage is there for timing. Driven from ``rst_ni``, the reset tree had
to reach the reset pin of every register of the core within the part of
the cycle that the input delay leaves, and it missed recovery in the
whole-design layout (see Layout, Whole design). From a register the tree
has the whole cycle.

Port budgets
------------

A unit laid out alone keeps 70% of the period less the uncertainty
(1,167.3 ps) on its side of each port, since the constraints give the
other side 30% as input or output delay.
That share covers a neighbour whose port is a register, with its
clock-to-output or setup time and the wire. A connection with logic after
the driver's last register and before the receiver's first register would
be given 140% of the period across the two layouts, and only the whole
design's synthesis, which has no wires between units, times it in full.
Such a connection therefore belongs to a port group in
``syn/um_mdp.sdc``, which sets the output delay at the driver and the input
delay at the receiver so that they add up to the period plus the clock
uncertainty (1,789 ps). The timing of each unit subtracts the uncertainty
as well, so the logic at both ends shares 1,589 ps (1,739 - 3 x 50 ps).
That is 100 ps less than the whole design's timing gives the same path,
which is the period less the uncertainty. A group takes effect only in the
units it names, which the constraints read from ``current_design``. That
command returns the design in synthesis and its name in the router, so
``get_name`` is tried on it. The whole design, the PE arrays and
``um_seq_pivot`` match no group. A group whose port is missing from its
unit stops the constraints with an error.

Finding the connections
~~~~~~~~~~~~~~~~~~~~~~~

Each unit was synthesized alone with ``make synth TOP_MODULE=<unit>
TOP_FILELIST=rtl/<unit>.f BUILD=build/impl/<unit> SYNTH_THREADS=1`` on
commit ``a0c678a`` (the RTL of ``09cb57e``), with the default port delays.
``tools/port_logic.tcl`` then classifies every port bit of the netlist by
the cell that drives or loads it through buffers and inverters (a register,
a constant or logic), follows the worst slack from a port with logic to the
far register, counts the logic cells on the way, and writes the port's slack
in the same timing of the written netlist that ``make synth`` prints.
``syn/port_pairs.py`` pairs the bits through the instances of
``rtl/um_mdp.sv`` and prints the connections with logic at both ends. The
need of a side is the time of its worst path inside the unit, which is
1,167.3 ps less the port's slack at the default delays. ``tools/README.rst``
gives the command that runs the script on a netlist, and the pairing reads
its results from ``build/impl/<unit>/synth/ports.tsv``::

   python3 syn/port_pairs.py --build build/impl

Every output of ``um_ctx``, ``um_gmd``, ``um_evd``, ``um_pev`` and
``um_peb`` comes from a register. The outputs with logic behind them are
these:

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - Logic cells
     - Launched by
   * - ``um_regs``
     - ``ring_cfg_o`` enable bit of each ring, ``s_axil_awready_o``,
       ``s_axil_wready_o``, ``s_axil_arready_o``
     - 1
     - registers
   * - ``um_jobq``
     - ``ring_status_o`` busy bit of each ring, ``rec_req_valid_o``
     - 3, 1
     - registers
   * - ``um_ld``
     - ``desc_req_ready_o``
     - 1
     - ``desc_req_valid_i``
   * - ``um_ld``
     - ``job_ready_o``, ``reread_ready_o``
     - 12, 6
     - registers
   * - ``um_seq``
     - ``reread_addr_o``, ``reread_block_exp_o``, ``reread_fmt_o``,
       ``reread_job_o``, ``reread_order_o``, ``reread_ring_o``
     - 5 to 7
     - registers
   * - ``um_seq``
     - ``start_ready_o``
     - 8
     - ``start_i``
   * - ``um_st``
     - ``rec_req_ready_o``
     - 5
     - registers
   * - ``um_st``
     - ``resv_ready_o``
     - 4
     - ``resv_i`` and ``resv_valid_i``

The AXI4-Lite ready outputs are ports of the whole design and keep the
defaults. Every other output on this list reaches logic in the unit that
receives it, which gives the ten groups below, with 17 port pairs. The
three outputs launched by an input pass through their unit, so their need
includes the default input delay of 521.7 ps at that input. The driver of
each of those inputs is a register, and these connections have a budget of
their own (see Fed-through connections).

Groups
~~~~~~

Each split was chosen so that both ends kept about the same slack in the
netlists above, with the output delay near (1,789 ps + receiver need -
driver need) / 2, rounded to 10 ps. The slacks after are the port slacks
of the netlists of ``make synth`` of each changed unit on commit
``c6fd787``, and for ``um_regs`` of the synthesis in ``make pnr-unit-um_regs
PNR_CORES=2 SYNTH_THREADS=2`` on ``097b6c7``, which has the same
constraints. Needs are in ps, with the logic cells of the worst path in
parentheses.

.. list-table::
   :header-rows: 1

   * - Group
     - Driver port
     - Receiver port
     - Driver need
     - Receiver need
     - Output and input delay (ps)
     - Slack after, driver and receiver (ps)
   * - ``desc_req_ready``
     - ``um_ld.desc_req_ready_o``
     - ``um_jobq.desc_req_ready_i``
     - 685.7 (1)
     - 62.6 (1)
     - 580, 1,209
     - +425.8, +417.4
   * - ``job_ready``
     - ``um_ld.job_ready_o``
     - ``um_jobq.job_ready_i``
     - 782.6 (12)
     - 954.8 (10)
     - 980, 809
     - +109.3, +1.6
   * - ``rec_req_ready``
     - ``um_st.rec_req_ready_o``
     - ``um_jobq.rec_req_ready_i``
     - 512.3 (5)
     - 781.3 (10)
     - 1,030, 759
     - +287.8, +164.4
   * - ``rec_req_valid``
     - ``um_jobq.rec_req_valid_o``
     - ``um_st.rec_req_valid_i``
     - 193.2 (1)
     - 729.6 (3)
     - 1,160, 629
     - +340.2, +321.8
   * - ``reread``
     - ``um_seq.reread_addr_o``, ``_block_exp_o``, ``_fmt_o``, ``_job_o``,
       ``_order_o``, ``_ring_o``
     - ``um_ld.reread_addr_i`` and the same five
     - 735.9 (7)
     - 637.5 (5)
     - 850, 939
     - +264.9, +163.9
   * - ``reread_ready``
     - ``um_ld.reread_ready_o``
     - ``um_seq.reread_ready_i``
     - 411.8 (6)
     - 1,126.5 (11)
     - 1,250, 539
     - +181.6, -27.2
   * - ``resv_ready``
     - ``um_st.resv_ready_o``
     - ``um_seq.resv_ready_i``
     - 803.0 (4)
     - 900.7 (11)
     - 940, 849
     - +34.5, -27.5
   * - ``ring_enable``
     - ``um_regs.ring_cfg_o`` bits 212, 425, 638, 851
     - ``um_jobq.ring_cfg_i``, same bits
     - 234.0 (1)
     - 78.9 (1)
     - 820, 969
     - +669.6, +640.1
   * - ``ring_busy``
     - ``um_jobq.ring_status_o`` bits 18, 69, 120, 171
     - ``um_regs.ring_status_i``, same bits
     - 707.0 (3)
     - 900.6 (7)
     - 990, 799
     - +362.4, +77.4
   * - ``start_ready``
     - ``um_seq.start_ready_o``
     - ``um_ld.start_ready_i``, and ``start_valid_i`` and
       ``start_ready_i`` of ``um_gmd`` and ``um_evd``
     - 1,001.0 (8)
     - 836.3 (8), 929.8 (10), 804.8 (13)
     - 860, 929
     - -93.9, and +13.4, -64.5, +10.6

``um_gmd`` and ``um_evd`` AND ``start_valid_o`` of ``um_ld`` with
``start_ready_o`` of ``um_seq`` at their inputs. Both of their start ports
take the group's input delay, although ``start_valid_o`` leaves a register
of ``um_ld``. The receiver needs of these two units in the table were
measured at ``start_valid_i`` when the AND still lay in ``um_mdp``.

Fed-through connections
~~~~~~~~~~~~~~~~~~~~~~~

Three ready outputs of the groups are formed from inputs of their own
unit, and each of these inputs is driven straight from a register of the
neighbouring unit. The connection is given 250 ps from the clock to the
receiving port, which stands for that register's clock-to-output and the
wire between the units. The receiver takes 250 ps as its maximum input
delay. The driver takes an output delay of 1,439 ps, the period less the
uncertainty less 250 ps, because its own timing subtracts the uncertainty,
so its layout holds the port to the same 250 ps. Unlike a group's, this
pair adds up to the period less the uncertainty.

.. list-table::
   :header-rows: 1

   * - Driver outputs (1,439 ps)
     - Receiver inputs (250 ps)
     - Ready output formed from the inputs
   * - ``um_ld.start_valid_o``, ``start_o``
     - ``um_seq.start_valid_i``, ``start_i``
     - ``um_seq.start_ready_o``
   * - ``um_seq.resv_valid_o``, ``resv_o``
     - ``um_st.resv_valid_i``, ``resv_i``
     - ``um_st.resv_ready_o``
   * - ``um_jobq.desc_req_valid_o``, ``desc_req_o``
     - ``um_ld.desc_req_valid_i``, ``desc_req_i``
     - ``um_ld.desc_req_ready_o``

The needs in the tables above count the default input delay of 521.7 ps at
these inputs, because the path runs from the input port to the ready output
inside the unit. With 250 ps at the input, the start ready takes an output
delay of 950 ps rather than the 860 ps of the table. Less the 521.7 ps, the
start ready needs 479 ps in ``um_seq``, against the 489 ps that the
constraints leave it (1,739 - 50 - 250 - 950 ps). Its receivers take an
input delay of 839 ps and keep 850 ps for their own logic, against needs of
836.3 ps in ``um_ld``, 929.8 ps in ``um_gmd`` and 804.8 ps in ``um_evd``
at the default delays, so the layouts decide (see Layout). The path from
the start register of ``um_ld`` through ``um_seq`` and back needs
250 + 479 + 836 ps, within the 1,689 ps of one period less the
uncertainty.

Synthesis with the groups
~~~~~~~~~~~~~~~~~~~~~~~~~

The units that the groups touch were synthesized again with ``make synth``
as above (``BUILD=build/after/<unit>``) on ``c6fd787``, and ``um_regs``
inside ``make pnr-unit-um_regs`` on ``097b6c7``. Before are the figures of
the same command on ``a0c678a``. ``um_ctx``, ``um_pev`` and ``um_peb`` have
no group and were not synthesized again.

.. list-table::
   :header-rows: 1

   * - Unit
     - Estimate before, after (ps)
     - Written netlist before, after (ps)
     - Worst after
   * - ``um_regs``
     - +44, +40
     - +77.0, +66.2
     - ``ring_status_i[121]``, which keeps the default delay, to
       ``index_error_q``
   * - ``um_jobq``
     - +9, +2
     - -167.9, -30.0
     - estimate at ``ring_status_o[69]``, netlist from ``u_check.job_data_q``
       to ``u_table.done_q``
   * - ``um_ld``
     - +2, -93
     - -29.2, -36.5
     - estimate at ``reread_ready_o``, netlist from ``reread_valid_i`` (a
       default delay) to ``u_beat``
   * - ``um_seq``
     - +10, -114
     - -144.7, -188.2
     - estimate from ``start_i`` to ``start_ready_o``, netlist in the
       packer's use stage
   * - ``um_st``
     - +1, -50
     - -31.5, -12.1
     - estimate from ``resv_i`` to ``resv_ready_o``, netlist at a bank's
       word register
   * - ``um_gmd``
     - +58, +2
     - +7.9, -164.5
     - netlist from ``g_wait_q`` to a node copy of ``u_track``, register to
       register
   * - ``um_evd``
     - +73, +73
     - +138.5, +10.6
     - netlist from ``start_valid_i``

The estimate of synthesis adds the buffers at the ports, so it misses on
three ready outputs whose netlist port slack is positive: ``reread_ready_o``
of ``um_ld`` by 93 ps, ``resv_ready_o`` of ``um_st`` by 50 ps and
``start_ready_o`` of ``um_seq`` by 114 ps. The written-netlist figure of
``um_gmd`` fell by 172 ps on a path that no group touches, after only the
input delay of ``start_valid_i`` changed, which shows again how far that
figure moves between builds. A second split, with output delays of 1,150
ps on ``reread_ready_o`` and 910 ps on ``resv_ready_o``, gave estimates of
-3 ps in ``um_ld``, -20 ps in ``um_st`` and -131 ps in ``um_seq``, with
``reread_ready_i`` at -138.6 ps in the netlist of ``um_seq``, so the even
split was kept.

``make pnr-unit-um_regs PNR_CORES=2 SYNTH_THREADS=2`` passed on
``4f3c7bf`` and again on ``097b6c7`` with the same figures: 12,974 cells,
setup +93.2 ps and hold +32.7 ps at WC, setup +565.2 ps and hold +9.4 ps at
BC, no DRC, equivalent, in 2 minutes. The layout of ``d6f60f5`` shown in
Running the flow gave +69.3, +75.8, +647.0 and +9.0 ps. The router's log shows both groups of
``um_regs`` taken, and its written constraints hold 799 ps as the maximum
input delay of ``ring_status_i[18]``.

Outside the units
~~~~~~~~~~~~~~~~~

``um_mdp`` holds only instances and wires. It wires ``core_rst_no`` of
``um_regs`` to the reset input of every other unit. ``um_seq_pivot`` sits
beside the sequencer in ``um_mdp`` and is synthesized and laid out as a unit
of its own. The ports of ``um_seq`` on the pivot are registers. ``um_gmd``
and ``um_evd`` form their start handshake at their inputs, and ``um_gmd``
selects the source tags of the scalar writes from ``wb_data_i`` ahead of its
own input register.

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
netlist, gives the fate of every register bit of the RTL, and
``tools/README.rst`` shows how the lists of a unit built alone and of
``um_mdp`` are compared.

A unit is built alone from its own file list, ``rtl/<unit>.f``, which names
the packages first. ``TOP_FILELIST`` follows ``TOP_MODULE`` and
``SDC_FILE`` is ``syn/um_mdp.sdc`` unless given, so both may be left out for
synthesis. ``SDC_FILE`` must not be given for layout, where a relative path
would reach the flow's own make::

   make synth       TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f SDC_FILE=syn/um_mdp.sdc BUILD=build/impl/um_jobq
   make synth-paths TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f SDC_FILE=syn/um_mdp.sdc BUILD=build/impl/um_jobq
   make pnr-design  TOP_MODULE=um_jobq TOP_FILELIST=rtl/um_jobq.f BUILD=build/impl/um_jobq PNR_CORES=2

``make pnr-design`` lays out the netlist of ``TOP_MODULE`` that ``make
synth`` left in ``BUILD``, checks its figures with ``syn/check_layout.py``
and proves the routed netlist equal to the RTL. Where the layout check
stops it first, ``make pnr-equivalence`` with the same variables runs the
proof alone. The figures below were measured with these commands, with the
unit name in place of ``um_jobq``, the last of them under its earlier name
``make pnr``. ``BUILD`` only places the outputs, and ``SYNTH_THREADS`` (1 to
4 here) does not change the netlist.

Every unit is synthesized and laid out by::

   make pnr

It lays out each unit of ``PNR_UNITS`` whole, from its own synthesis in
``build/units/<unit>/``, with the log in ``build/units/<unit>.log``. The
units are ``um_pev``, ``um_ctx``, ``um_seq``, ``um_peb``, ``um_jobq``,
``um_st``, ``um_gmd``, ``um_ld``, ``um_evd``, ``um_regs`` and
``um_seq_pivot``, in that order, largest first. ``PNR_JOBS`` units run at a
time, one for every 4 cores and every 11 GB of memory of the machine and at
least 1, and each takes ``PNR_CORES`` cores, the machine's cores divided by
``PNR_JOBS`` and at least 2. On 8 cores and 24 GB that is two units at a
time on 4 cores each. Both can be set on the command line. ``make
pnr-unit-<unit>`` runs one unit, as ``make synth`` and ``make pnr-design``
in its build folder::

   make pnr-unit-um_peb PNR_CORES=3 SYNTH_THREADS=3

Each unit prints one line, which also goes to ``build/units/summary.txt``::

   pnr: <unit> pass|FAIL cells <n> macros <n> area_um2 <um2> setup_wc_ps <ps> hold_wc_ps <ps> setup_bc_ps <ps> hold_bc_ps <ps> drc <n> equivalence <verdict> minutes <n> commit <commit>

``make pnr`` replaces the former ``make pnr-units``, whose lines began with
``pnr-units:``. A figure that the run did not leave reads ``missing``, and
``commit`` names the checked-out commit, marked ``-dirty`` when the tree
held changes. The verdict is that of ``make synth`` and ``make pnr-design``
together, so a failed check of ``syn/check_layout.py`` or a proof that is
not ``EQUIVALENT`` fails the unit. The check fails on a missing report,
figure or net count, and it also compares the nets that the router finished
with the nets of the final design. ``make pnr`` fails unless ``summary.txt``
holds a ``pass`` line for every unit.

The whole design's netlist of ``make synth`` (``build/synth/um_mdp.v``) is
laid out in ``build/pnr`` by::

   make pnr-whole

It checks the layout's figures with ``syn/check_layout.py`` but does not
prove the routed netlist equal to the RTL, because one proof of 1.85
million cells is past the checker. The routed netlist of every unit is
proved by ``make pnr``.

``make synth`` of ``um_mdp`` with ``SYNTH_THREADS=3`` takes 10 to 20 minutes
to write the netlist, at a peak of 9 to 11 GB of memory, and 6 to 10
minutes more to time it.

Elaboration
-----------

``make elab`` passes on ``um_mdp`` and, with ``TOP_MODULE`` and
``TOP_FILELIST`` set as above, on each unit, and ``make synth`` gives no
warning of a read past the end of an array. The unit file lists also pass
the lint commands of ``make lint``.

Whole design
------------

Plain ``make synth`` from a clean clone of commit ``107cd7f``, the RTL of
the current tree, gave 1,851,859 cells, 346,977 of them registers, with the
128 register-file macros, and 282,010.0 um², in 18 minutes on 2 cores.
Synthesis's estimate meets the clock with +7.0 ps, and the written netlist
misses it by 436.1 ps (total negative slack -271,160 ps). A run on the same
RTL in another tree gave the same netlist figures and endpoints. The worst
written-netlist endpoint of each instance, from ``build/synth/paths.txt``:

.. list-table:: Written-netlist worst endpoints, ``make synth`` on commit ``107cd7f``
   :header-rows: 1

   * - Instance
     - Slack (ps)
     - Worst endpoint
   * - ``u_seq``
     - -436.1
     - ``u_pack.use_usage_q``, from ``u_pack.gen_group_q``, the packer's use
       stage
   * - ``u_jobq``
     - -300.0
     - ``u_table.retire_mask_q``, from ``u_table.retire_q``
   * - ``u_ld``
     - -119.4
     - ``u_beat.done_zero_line_o``
   * - ``u_regs``
     - -75.1
     - a window base register of ring 1, from ``u_axil.aw_addr_q``
   * - ``u_st``
     - -36.7
     - ``u_axi.rec_out_ptr_q``, from ``m_axi_bid_i``
   * - ``u_evd``
     - -31.2
     - ``g_defl[5].u_defl.gap_q1``, from the diagonal copies

``u_gmd``, ``u_ctx``, ``u_pev``, ``u_peb`` and ``u_pivot`` meet in the
written netlist, and no path from the reset stage is timed there, because
synthesis leaves the reset nets to layout. The number of failing endpoints
of each instance was not taken for this netlist.

With the new GMD round order and pending rule, ``make synth
SYNTH_THREADS=3`` on commit ``f7a5b48`` gave 1,851,781 cells, 346,839
of them registers, and 282,143.4 um², in 8 minutes. Synthesis's estimate
met the clock with +18.0 ps, and the written netlist missed it by 318.7 ps
(total negative slack -179,077 ps), with the packer's use stage worst as
well: ``u_ld`` -111.4 ps, ``u_evd`` -77.4 ps, ``u_jobq`` -72.6 ps, ``u_pev``
-57.8 ps and ``u_gmd`` -41.5 ps, and the other instances met. The written
netlist's figures move between builds of nearly the same RTL.
On commit ``95f12c4``, before this change, the same
target gave 1,849,822 cells, +14.0 ps by the estimate and -290.6 ps in the
written netlist at 2,756 endpoints (2,343 of them in ``u_seq``), with the
packer's use stage worst as well.

On the RTL of the release, ``make synth SYNTH_THREADS=2`` on commit
``e8ac9c7`` gave 1,816,336 cells, 339,959 of them registers, and
277,316.9 um², with +29.0 ps by the estimate and -271.7 ps in the written
netlist, whose misses were the packer's use stage of ``u_seq`` (-271.7),
the retire mask of ``u_jobq`` (-222.8), a node copy of ``u_gmd``'s tracker
(-43.0) and a word register of the store buffer of ``u_st`` (-23.7).
The earlier run below is kept for its path analysis.

The whole design was synthesized with ``make synth SYNTH_THREADS=3`` on
commit ``100fe44``, with the narrowed crossbars of ``um_ctx`` and the shared
modules. Writing the netlist took 590 s at a peak of 11.1 GB of memory, on
three cores of a machine that ran a netlist simulation and proofs on
others, and timing it took about 10 minutes more.

.. list-table:: ``make synth`` on ``um_mdp``, commit ``100fe44``
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,809,078, of them 128 register-file macros (64 ``fakeregfile_64x64``
       and 64 ``fakeregfile_32x46``)
   * - Registers
     - 339,965
   * - Area
     - 276,971.5 um²
   * - Worst setup slack, slow corner, synthesis estimate
     - +23.0 ps
   * - Worst setup slack, slow corner, written netlist
     - -268.5 ps, from ``u_jobq.u_table.retire_q`` to
       ``u_jobq.u_table.retire_mask_q``
   * - Total negative slack, written netlist
     - -31,998.3 ps
   * - Clock relaxed by synthesis
     - No

The written netlist is timed with ideal clocks and unbuffered wide nets.
The same units laid out alone meet setup at the slow corner by +101.8 ps
(``um_gmd``) or more (see Layout), so this figure ranks paths and is no
sign-off. The worst written-netlist endpoint of each instance:

.. list-table:: Worst written-netlist endpoint of each instance, ``make synth`` on ``um_mdp``, commit ``100fe44``
   :header-rows: 1

   * - Instance
     - Slack (ps)
     - Endpoint
     - Start
   * - ``u_jobq``
     - -268.5
     - ``u_table.retire_mask_q[101]``
     - ``u_table.retire_q[21]``, the job table's retire mask
   * - ``u_seq``
     - -216.3
     - ``u_pack.use_usage_q[363]``
     - ``u_pack.gen_group_q[201]``, the packer's use stage
   * - ``u_gmd``
     - -17.1
     - ``plan_q[156]``
     - ``u_track.g_node_copy[4].u_copy.rd_data_o[2]``
   * - ``u_ld``
     - -9.0
     - ``u_herm.u_cmp_im.s3_mag_q[20]``
     - ``u_herm.u_cmp_im.s2_sub_q``
   * - ``u_st``
     - +6.5
     - ``u_buf.g_bank[14].wr_word_q[19]``
     - ``u_buf.job_q[0]``
   * - ``u_pev``
     - +43.0
     - ``g_pe[7].u_pe.g_rot[7].u_stage.z_o[30]``
     - ``g_pe[7].u_pe.lane_q[7][0]``
   * - ``u_regs``
     - +66.0
     - ``u_axil.r_data_q[28]``
     - ``u_axil.ar_addr_q[3]``
   * - ``u_peb``
     - +134.9
     - ``g_pe[9].u_pe.u_post_x.u_gain.magnitude_o[24]``
     - ``g_pe[9].u_pe.u_post_x.u_gain.g_gain.prod_carry_q[24]``
   * - ``u_evd``
     - +163.3
     - ``g_defl[4].u_defl.gap_q1[5]``
     - ``u_copy.g_diag[4].u_copy.rd_data_o[18]``
   * - ``u_ctx``
     - +223.7
     - write enable of a V bank macro
     - ``wr_re_q[0]``
   * - ``u_pivot``
     - +268.0
     - ``pair_q[42]``
     - ``u_ctx.scalar_data_q[54]``

The build of commit ``2fa85e6``, with full crossbars in ``um_ctx``, gave
1,872,276 cells, 340,043 registers, 286,406.1 um², +4.0 ps by the estimate
and -339.8 ps in the written netlist in the packer's use stage of ``u_seq``,
with the job table's retire mask at -87.1 ps. Between the two builds the
retire mask moved by 181 ps with the same RTL of ``um_jobq``, and
``u_ld``'s ``u_beat.done_zero_line_o`` went from -198.4 ps to -9.0 ps or
better, which shows how far the written-netlist figure of a path moves
between builds. The store buffer's write enable, which drove 1,795 macro
pins and missed by 103,228 ps in the written netlist of an earlier build,
is gone from the listing.

The paths that were worst before these changes now pass: the copy of
``um_evd`` (-402.7 ps before), the context-memory read address from the
issue stage (-128.3 ps), the read engine of ``um_ld`` from
``m_axi_arready_i`` (-124.3 ps) and the exponential of a value PE (-107.4
ps). The written-netlist misses that remain are listed in the README's
known issues.

The value PE has since been split into stage modules. Its registers are
named here as they were measured. The rotation chain (``g_rot``,
``lane_q``) now lies under ``u_chain`` and the alignment (``u_align``) under
``u_start``, which also holds for the unit table below.

Units
-----

Each unit was synthesized alone with ``make synth TOP_MODULE=<unit>
TOP_FILELIST=rtl/<unit>.f BUILD=build/impl/<unit> SYNTH_THREADS=2`` (one or
two threads), which prints both slack figures. The inputs carry 30% of the
period as input delay, so a path from a port has 70% of the period less
the uncertainty for its logic. The figures of a unit whose RTL did not change in the latest timing work come
from its last build, and the commit column says which RTL was built. The
machine was shared during these runs, and repeated builds of the same RTL
moved the written-netlist figure of a path by up to about 100 ps, so that
figure ranks paths and is no sign-off.

.. list-table:: ``make synth`` of each unit alone
   :header-rows: 1

   * - Unit
     - Estimate (ps)
     - Written netlist (ps)
     - Worst path of the written netlist
     - RTL
   * - ``um_regs``
     - +44
     - +77.0
     - ``ring_status_i`` to ``index_error_q``
     - ``90fba5e``
   * - ``um_jobq``
     - +8
     - -54.7
     - ``u_check.job_data_q`` to the dispatch queue pointers, register to
       register. Every input port has +50.2 ps or more.
     - ``a165680``
   * - ``um_ld``
     - +2
     - -29.2
     - ``u_beat.done_zero_line_o``, register to register. Every input port
       has +28.5 ps or more, ``m_axi_arready_i`` +401.4 ps.
     - ``2e8c43b``
   * - ``um_seq``
     - +1
     - -205.1
     - The packer's use stage (``u_pack.gen2_group_q`` to
       ``u_pack.use_usage_q``), then ``phase_q`` to ``phase_q`` at -171.5
     - ``6680edb``
   * - ``um_ctx``
     - +12
     - -211.0
     - ``step_i`` context number bits to the read data registers of the
       scalar file (``g_scalar[6].u_bank``), then of the direction store at
       -175.7, through one shared decode with a fan-out of 615. From the
       synthesis of ``make pnr-unit-um_ctx``
     - ``7251fff``
   * - ``um_pev``
     - +215
     - +3.8
     - ``in_i`` exponent bits to ``u_align.shift_x_q1``
     - ``0943e25``
   * - ``um_peb``
     - +187
     - +55.0
     - ``terms_q`` to a rotation stage
     - ``e7f3d57``
   * - ``um_gmd``
     - +58
     - +7.9
     - the rounding and complement of ``um_gmd_fix``
     - ``310824e``
   * - ``um_evd``
     - +6
     - +180.0
     - (none negative)
     - ``e7f3d57``
   * - ``um_st``
     - +1
     - -31.5
     - ``u_buf.job_q`` to a bank's word register (the job look-up and the
       pivot select), which gave +46.2 ps in a build of the same logic a
       commit earlier, and ``m_axi_bid_i`` to ``u_axi.rec_out_ptr_q`` at -8.9
     - ``45b4d46``

``um_seq`` was last built before its two final commits, which move the
generator start out of the branches of the context table and were not
synthesized alone. Its use stage forms the PE counts, bank masks and
touched elements of four described groups in one cycle. Splitting it
would mean splitting ``group_use`` of the step package across two stages,
which was not done.

Timing structure
----------------

Each path that missed the clock was fixed in the RTL. The measures below
are what the RTL now holds, unit by unit, and none of them changes a result.
``L_PE`` stays 30 cycles, and the context turn T is 32 cycles.

Sequencer
   The issue half of the step expansion takes four registered stages:
   select, describe (lane by lane, group by group), place (each group's
   lanes shifted to its PE bases) and read (bank, scalar and direction
   reads decoded from the placed PEs). A bank that is not read gets word 0,
   so each bank's read address comes from a register of its own and no net
   reaches the address pins of every macro. The write half is expanded from
   the flight record in stages of the same kind. The pending bits of a step
   clear as many cycles before its write as the select leads the issue, plus
   the two cycles of write forwarding, so the deeper expansion leaves T
   unchanged. The packer reads its QRD
   groups from a constant table built at elaboration over order, width and
   group position, and runs one generator step per stage, so a packed step
   is ready eight cycles after its pick. The ring abort levels and the
   start are registered before they reach the context table.

Processing elements
   Every micro-rotation forms the sum and the difference of each lane, and
   the direction (the lockstep bit, or the sign of y or z) only picks one. A
   lockstep rotation runs one cycle behind its direction source and takes
   each direction bit from the register in which the source stored it. Adds
   that were one ripple chain are split into kept half-word parts with the
   upper part formed for both carries (lanes, angle steps, gain add, ``PRE``
   and ``SCALE``, log offset, angle fold). The first gain stage multiplies
   the signed value by the coefficient with one constant correction row, so
   no fold or add sits ahead of the carry-save tree. The normalizer forms
   its exponent, increment and range checks in the shift stage. The
   exponential registers both carry-save rows of ``|Z| x INVLN2`` and adds
   them in the next stage, with the carry into the quotient cut into kept
   12-bit blocks, because synthesis had built it as one ripple chain. The
   ``CROTA`` angle is aligned by one right shift by 159 - e, whose low bits
   are the inverted exponent bits, so no subtract or direction select sits
   ahead of its pi compare.

Context memory
   The write word of each bank is zero when that bank is not written. The
   sequencer's words have the same upper bits in every bank, and whole-design
   synthesis had merged the 48 write-word registers into one, whose
   inverter drove 48 macro write addresses and the copy register of
   ``um_evd`` (-402.7 ps). Result selects are decoded into one line per
   source and PE.

Decision units
   ``um_evd_copy`` registers the snooped writes at its input. In
   ``um_gmd_track`` the subtraction ``m - V_k`` takes the complemented
   operand from ``um_gmd_fix``, so the sign is only the carry-in, and is
   split into three parts with carry select. ``um_gmd_fix`` aligns with one
   right shift. The lowest ready context is found by a tree of pairs, t0 is
   compared for both parities before the parity picks one, and a start
   leaves the waits and node sets of a context alone, because the answer at
   the rank point sets all of them before they are read. The rank
   recurrence has one 12-bit add or compare in each of its 15 register
   stages.

Registers
   Each error counter adds its increment in two halves and forms the upper
   half for both carries of the lower one, so the carry out of the 33-bit
   add no longer drives the saturation select of all 32 bits. Before this
   change ``um_regs`` alone gave -12.1 ps in the written netlist on that
   path.

Job queue
   The ring configuration, enable, abort, start, ring sizes and quotas are
   registered before use, and the record bounds are kept as three
   registers whose minimum is taken at the ring choice. The next free table
   entry is a registered one-hot searched in groups of eight for both
   outcomes of the current allocation. The retire pointer is a mask with a
   registered one-hot pick. The descriptor check registers load every cycle
   and ``valid_q`` qualifies their result, which keeps about 250 enables off
   ``desc_beat_valid_i``, and the window check runs per ring.

Load unit
   A skid register sits behind the AR register, so ``m_axi_arready_i``
   loads only those two registers and one AR can still leave every cycle.
   Descriptor requests are no longer split at 4 KB, because ``um_jobq``
   already ends every descriptor burst at the boundary. The slot state of
   the next beat and the accumulators of the slot entering the merge are
   looked up one cycle ahead, and the merge takes the largest of five
   exponents by parallel compares.

Store unit
   The store buffer writes each bank from its own enable, row and word
   registers, loaded one cycle after the job look-up, so no net reaches
   the macros of more than one bank and no look-up or pivot select feeds a
   macro pin. One step now lands in the buffer at the end of cycle c +
   ``STORE_DATA_OFFSET`` + 2. Before this change one register drove the
   write enables and masks of all 64 store-buffer macros (1,795 pins,
   -103,228 ps in the written netlist of the whole design). AW and W are
   driven from an output register with a skid register behind it, and the
   head job's address and burst sizes are copied into registers when it
   reaches the head of the ready queue.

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

Layout
------

Every unit
~~~~~~~~~~

Plain ``make pnr`` from a clean clone of commit ``107cd7f``, the RTL and
settings of the current tree, laid out every unit whole and passed in 61
minutes on 8 cores, two units at a time on 4 cores each. The machine had
at most 11.2 GB of memory in use, and the build folders under
``build/units/`` took 57 GB of disk. Every unit routed every net with no
DRC or antenna violation, met setup and hold at both corners, and its
routed netlist was proved equal to its RTL (verdict EQUIVALENT). The
minutes include synthesis and the equivalence check. The last column gives
the worst setup slack of the unit's synthesis, in its written netlist and
by synthesis's estimate (see Units).

.. list-table:: ``make pnr`` on ``107cd7f``
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um²)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Equivalence
     - Minutes
     - Synthesis, netlist / estimate (ps)
   * - ``um_regs``
     - 12,643
     - 0
     - 1,641.1
     - +376.9
     - +36.9
     - +653.3
     - +8.4
     - 0
     - equivalent
     - 2
     - +44.4 / +4.0
   * - ``um_jobq``
     - 193,952
     - 0
     - 24,928.0
     - +80.3
     - +29.1
     - +167.5
     - +8.1
     - 0
     - equivalent
     - 8
     - -26.2 / -41.0
   * - ``um_ld``
     - 100,475
     - 16
     - 17,146.7
     - +76.5
     - +16.8
     - +134.3
     - +4.0
     - 0
     - equivalent
     - 5
     - -221.5 / -102.0
   * - ``um_seq``
     - 397,116
     - 0
     - 48,561.6
     - +53.1
     - +29.7
     - +161.7
     - +7.3
     - 0
     - equivalent
     - 30
     - -95.5 / -52.0
   * - ``um_seq_pivot``
     - 1,947
     - 0
     - 194.4
     - +426.4
     - +24.1
     - +805.7
     - +9.6
     - 0
     - equivalent
     - 1
     - +243.7 / +328.0
   * - ``um_gmd``
     - 121,555
     - 0
     - 15,564.2
     - +108.2
     - +28.9
     - +522.5
     - +8.6
     - 0
     - equivalent
     - 4
     - -132.6 / +55.0
   * - ``um_evd``
     - 82,240
     - 0
     - 10,764.7
     - +300.9
     - +23.6
     - +584.1
     - +7.7
     - 0
     - equivalent
     - 3
     - +43.9 / +52.0
   * - ``um_pev``
     - 672,982
     - 0
     - 87,771.5
     - +343.7
     - +21.2
     - +775.5
     - +5.5
     - 0
     - equivalent
     - 25
     - +3.8 / +215.0
   * - ``um_peb``
     - 344,374
     - 0
     - 43,465.9
     - +361.8
     - +30.7
     - +769.7
     - +5.7
     - 0
     - equivalent
     - 13
     - +55.0 / +187.0
   * - ``um_st``
     - 124,611
     - 64
     - 21,540.8
     - +250.5
     - +5.5
     - +376.5
     - +6.0
     - 0
     - equivalent
     - 9
     - -135.9 / +0.0
   * - ``um_ctx``
     - 469,573
     - 48
     - 69,682.8
     - +214.0
     - +35.9
     - +636.4
     - +3.7
     - 0
     - equivalent
     - 27
     - -351.4 / +35.0

Every unit has the same figures as in its earlier layout where its RTL did
not change. ``um_regs`` gained the reset stage and ``um_gmd`` and
``um_evd`` the start handshake, and their figures above are of the new RTL.

Release layout
~~~~~~~~~~~~~~

The table gives the last layout of each unit, laid out whole with ``make
pnr-unit-<unit> PNR_CORES=N SYNTH_THREADS=N`` on the commit of its last
column. Every unit but the PE arrays was laid out on commit ``6c15f20``, the
RTL of the release, N being 3 for ``um_ctx``, ``um_ld``, ``um_regs`` and
``um_seq_pivot`` and 2 for the others, three units at a time on six cores
beside proofs and simulations. The PE arrays were then represented by a
reduced pair of one value PE and one basis PE (see Earlier layouts).
``um_ld``, ``um_jobq`` and ``um_seq``, whose outputs drive the fed-through
inputs, were laid out again with ``PNR_CORES=2 SYNTH_THREADS=2``, two units
at a time, once those outputs took their output delay of 1,439 ps (see
Fed-through connections). ``um_ld`` and ``um_seq`` ran on commit ``e5a0735``
and ``um_jobq`` on ``074bfa4``, which changes only documents. ``um_regs``,
with the new reset value of ``TOL.RANK_SHIFT``, was laid out again on
``ed5dcda`` with ``PNR_CORES=1``. ``um_seq`` was laid out once more on
``e60b9a0`` with ``PNR_CORES=3 SYNTH_THREADS=3``, after its pick and ready
changes. ``um_ctx``, with the write forwarding, was laid out again on
``9db711f`` with ``PNR_CORES=4 SYNTH_THREADS=4``, and ``um_seq``, with the
earlier pending-bit clear and the pick of pivot and EVD answers, on
``1dbf7d6`` with ``PNR_CORES=3 SYNTH_THREADS=3``, at the same time beside
simulations. ``um_seq`` was laid out again on ``f7a5b48`` with the same
settings (18 minutes), once GMD groups left the left basis out of the
pending bits and the GMD round order changed. ``um_ld`` and ``um_st`` share
the masked RAM wrapper, whose new parameter only turns off a simulation
check for ``um_ctx``, so they were not laid out again.

The PE arrays were laid out whole on commit ``f379886``, whose PE RTL is
the current one, ``um_peb`` with ``PNR_CORES=3 SYNTH_THREADS=3`` at a peak
of 5.2 GB of memory and ``um_pev`` with ``PNR_CORES=4 SYNTH_THREADS=4`` at
7.1 GB. ``um_gmd`` and ``um_evd``, after the start handshake and the tag
select moved into them, were laid out again on commit ``e5f494e`` with
``PNR_CORES=2``.

These layouts came before the reset stage of ``um_regs`` (see Reset
stage), and all of them were run again in the ``make pnr`` above. Every unit
routed every net with no DRC violation, met setup and hold at both corners,
and its routed netlist was proved equal to its RTL (verdict EQUIVALENT). The
minutes include synthesis and the equivalence check.

.. list-table:: ``make pnr-unit-<unit>``
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um²)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Minutes
     - Commit
   * - ``um_regs``
     - 12,694
     - 0
     - 1,641.7
     - +371.9
     - +26.1
     - +647.7
     - +9.4
     - 2
     - ``ed5dcda``, before the reset stage
   * - ``um_jobq``
     - 193,952
     - 0
     - 24,928.0
     - +80.3
     - +29.1
     - +167.5
     - +8.1
     - 6
     - ``074bfa4``
   * - ``um_ld``
     - 100,475
     - 16
     - 17,146.7
     - +76.5
     - +16.8
     - +134.3
     - +4.0
     - 4
     - ``e5a0735``
   * - ``um_seq``
     - 397,116
     - 0
     - 48,561.6
     - +53.1
     - +29.7
     - +161.7
     - +7.3
     - 18
     - ``f7a5b48``
   * - ``um_seq_pivot``
     - 1,947
     - 0
     - 194.4
     - +426.4
     - +24.1
     - +805.7
     - +9.6
     - 2
     - ``6c15f20``
   * - ``um_gmd``
     - 121,555
     - 0
     - 15,564.2
     - +108.2
     - +28.9
     - +522.5
     - +8.6
     - 6
     - ``e5f494e``
   * - ``um_evd``
     - 82,240
     - 0
     - 10,764.7
     - +300.9
     - +23.6
     - +584.1
     - +7.7
     - 4
     - ``e5f494e``
   * - ``um_pev``
     - 672,982
     - 0
     - 87,771.5
     - +343.7
     - +21.2
     - +775.5
     - +5.5
     - 22
     - ``f379886``
   * - ``um_peb``
     - 344,374
     - 0
     - 43,465.9
     - +361.8
     - +30.7
     - +769.7
     - +5.7
     - 13
     - ``f379886``
   * - ``um_st``
     - 124,611
     - 64
     - 21,540.8
     - +250.5
     - +5.5
     - +376.5
     - +6.0
     - 7
     - ``6c15f20``
   * - ``um_ctx``
     - 469,573
     - 48
     - 69,682.8
     - +214.0
     - +35.9
     - +636.4
     - +3.7
     - 48
     - ``9db711f``

In the layouts of ``um_ld``, ``um_jobq`` and ``um_seq`` on ``e5a0735`` and
``074bfa4``, the worst setup path at both corners ends at a driving output
of a fed-through connection (``start_o[106]``, ``desc_req_o[45]`` and
``resv_o[68]``), with 76.5, 80.3 and 64.6 ps to spare at the slow corner.
Each path runs from its register through an inverter and a port buffer,
and in ``um_seq`` through a hold buffer as well.

In the layout of ``um_seq`` on ``f7a5b48`` the worst setup path at the slow
corner runs from ``start_i`` to ``start_ready_o`` (+53.1 ps), and the worst
hold path at the fast corner from ``evd_rsp_i`` to its register in
``u_decide`` (+7.3 ps). In the layout of ``um_ctx`` on ``9db711f`` the worst setup path
at the slow corner runs from ``vpe_out_i`` to the scalar write data
(+214.0 ps), and the worst hold path at the fast corner from a write data
register to the delayed copy of one forwarding module (+3.7 ps). In the
layout of ``um_peb`` on ``f379886`` the worst setup path at the slow corner
runs from ``vdir_i[38]`` to a rotation stage of ``g_pe[11]``, and the worst
hold path at the fast corner lies inside ``g_pe[3]``.

Two units needed a second setting. ``um_seq_pivot``, which ``um_mdp``
places beside the sequencer and which is now laid out on its own, has
1,336 port bits for about 1,100 cells, and at the common utilization its
pins did not fit the die perimeter (76 um against the 128 um needed). It is
laid out at a core utilization of 8%. ``um_st`` missed setup at the slow
corner by 56.5 ps on commit ``76c8586``, from ``resv_i`` to
``resv_ready_o`` (see Port budgets), and with the fed-through inputs on
``e8ac9c7`` it met setup with +172.0 ps but missed hold by 7.3 ps at the
slow corner and 2.6 ps at the fast one, on input paths into the store
buffer's registers, after hold repair reached its buffer limit. Runs of
the same commit with the settings given on the command line gave -12.3 ps
(hold margin 0), -4.7 ps (core utilization 35%, placement density 0.40),
-3.2 ps (hold margin 10 ps) and -3.8 ps (35%, 0.40 and 10 ps) at the slow
corner. At 30%, 0.35 and the common margin of 10 ps it met hold with
+5.5 ps and +6.0 ps, and ``syn/config.mk`` now sets these for ``um_st``.
The routed ``um_seq`` of ``e8ac9c7``, with the same RTL, met setup and
hold, but its equivalence proof ended undecided after the budget of
1,800 s with 8,267 registers of the golden without a partner. A rerun of
that job with the reset named (``rst_ni`` low for one cycle) proved it
equivalent in about five minutes. The release layout of ``um_seq`` and its
layout of ``e5a0735`` were proved equivalent by the job as it stands.

XOR2 and XNOR2 arcs at the fast corner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the slow library, each input of ``XOR2x1``, ``XOR2x2``, ``XNOR2x1`` and
``XNOR2x2`` has two timing groups to ``Y``: a positive-unate and a
negative-unate one, each with a ``when`` condition on the other input. The
fast library of the SIMPLE cells (``FF_nldm_250407``, which the platform's
``FF_nldm_211120`` file name points to) has the same two and a third,
non-unate group with no condition. The layout links the slow library, so at
the fast corner both conditional arcs of every input are timed with the
fast tables and the third group is left out. The layout log warns of this
for input ``A`` only, but input ``B`` loses its third group as well. No
input-to-output arc of these cells goes untimed at BC.

The third group is faster than the conditional arcs on some edges, so
leaving it out can make BC hold look better than it is. The routed layouts
of ``um_ld``, ``um_jobq`` and ``um_seq`` in the table above were timed as
the layout times them and again with the fast library linked, which times
the third group too, with ``tools/fast_corner_arcs.tcl`` of commit
``70ed0f8`` (no make target, see ``tools/README.rst``). Both timings gave
each unit the worst BC slack of the table, and no path through these cells
came near failing at BC:

.. list-table:: Worst BC slack through the cells' inputs (ps), slow library linked / fast library linked
   :header-rows: 1

   * - Unit
     - Hold through ``A``
     - Hold through ``B``
     - Setup through ``A``
     - Setup through ``B``
   * - ``um_ld``
     - +12.34 / +12.08
     - +13.77 / +13.75
     - +459.03 / +458.99
     - +437.98 / +437.93
   * - ``um_jobq``
     - +9.63 / +9.63
     - +9.67 / +9.67
     - +591.51 / +591.51
     - +736.13 / +736.13
   * - ``um_seq``
     - +28.99 / +26.46
     - +12.07 / +9.34
     - +968.74 / +968.68
     - +970.30 / +970.06

``syn/config.mk`` keeps the platform's libraries. Naming the
``FF_nldm_211120`` file for BC changes nothing, because it is the same
library. Reading the fast libraries first would time the third group at
BC, but the slow library has no such group, and the timer then times it at
WC with the fast tables. WC hold through an ``A`` input then fell from
+92.54 to +61.56 ps in ``um_ld``, from +75.37 to +54.54 ps in ``um_jobq``
and from +118.12 to +103.89 ps in ``um_seq``. Run the script on a new
layout and check that its BC hold slack through these cells stays positive
with the fast library linked.

Whole design
~~~~~~~~~~~~

``make pnr-whole`` lays out the whole design flat from the netlist of
``make synth``, with the settings that every unit takes and the macro
regions of ``syn/macro_regions.tcl`` (see Running the flow). The whole
design was laid out twice on commit ``f379886``, before the reset stage and
the macro regions, each time with ``make pnr`` as it then was, which laid
out the netlist of ``make synth`` as ``make pnr-design`` does now.

The first run, with the default of 2 cores, finished in 1.8 hours. Every
net was routed with no DRC or antenna violation, hold was met at both
corners and setup at the fast corner, and the worst setup slack at the slow
corner was -6.72 ps, with a total negative slack of -7.41 ps. Its paths
were not kept.

The second run, with ``PNR_CORES=4``, showed after global routing a worst
setup slack of -37.4 ps, with a total negative slack of -23,924.5 ps over
2,228 endpoints. The worst path was the recovery path from ``rst_ni`` to a
register reset pin in ``u_pev``, which took the input delay of 521.7 ps and
then a buffer chain across the die to some 347,000 register reset pins. The
second worst path (-5.91 ps) ran from the read data of a ``um_ctx`` macro
(``g_mem[1].g_bank[3]``), which the macro placer had put at (744, 1 um),
in the bottom right corner of the die of 754 um a side, to
``u_ctx.bpe_in_q[204]`` at (171, 291 um). The other context macros lay
along the top edge and the lower left edge. Detailed routing ran out of
memory in its third iteration (24.3 GB at the peak, with 4 threads) and did
not finish.

Two changes followed. The reset stage of ``um_regs`` gives the reset tree
a whole cycle (see Reset stage). For the whole design alone,
``syn/config.mk`` sets ``MACRO_PLACEMENT_TCL`` to
``syn/macro_regions.tcl``, which gives each macro a guidance region along
one edge before the macro placer runs: the macros of two context memories
along the top, those of the third along the left, the store buffer along
the bottom and the load buffer at the top right.

With both changes, the whole design was laid out again on commit
``0c18d7a``, whose RTL and layout settings are those of the current tree,
from its ``make synth`` netlist (1,851,859 cells) with 4 cores, through the
flow's ``grt`` target, which runs the steps of ``make pnr-whole`` up to and
including global routing with its timing repair. It took 49 minutes at a
peak of 17.7 GB. The macro placer put the context macros along the top
edge, the load buffer at the top right and the store buffer along the
bottom, with no macro in a corner away from its unit. After the clock tree
the worst setup slack at the slow corner was +83.0 ps. After global routing
it was +85.8 ps, from a phase register of the sequencer's context table to
a release register, with no negative setup or hold slack (total negative
slack 0 for both) and a worst hold slack of +9.4 ps. The recovery path from
``rst_ni`` to the reset stage met with +108.3 ps, and the worst path from
the reset stage to a register of the core, in ``u_peb``, with +115.9 ps.
Global routing left a congestion total of 9,205 at 36.6% use of the routing
resources. Detailed routing, the final report and the fast-corner figures
of the whole design were not run on this RTL. With 4 threads its detailed
routing ran out of the machine's 24 GB on ``f379886``, and with 2 the whole
run takes some 1.8 hours, which did not fit beside the unit layouts of
``make pnr``.

Earlier layouts
~~~~~~~~~~~~~~~

Each unit was laid out from its own synthesis with ``make pnr-unit-<unit>
PNR_CORES=3 SYNTH_THREADS=3`` (see Running the flow), from the one
``syn/config.mk`` and ``syn/um_mdp.sdc``. The table gives the figures of
the final report at both corners, the router's DRC count, the verdict of
the equivalence check of the routed netlist against the RTL, and the
commit that was laid out. The RTL of every unit is the same in all of
these commits and in the current one, except for the shared modules below,
the start handshake that ``um_gmd`` and ``um_evd`` have since taken, and
the reset stage of ``um_regs``. Cells are standard cells after
layout (fill and tap cells not counted) and the area is their area. Every
net was routed in each passing run: ``syn/check_layout.py`` compares the
nets that the router finished with the nets of the final design, and they
were equal. Each run shared the machine with other layout and simulation
runs.

.. list-table:: ``make pnr-unit-<unit> PNR_CORES=3 SYNTH_THREADS=3``
   :header-rows: 1

   * - Unit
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
     - 12,820
     - 0
     - 1,642.4
     - +86.6
     - +33.3
     - +639.7
     - +9.3
     - 0
     - equivalent
     - ``a65ee38``
   * - ``um_jobq``
     - 194,426
     - 0
     - 25,044.1
     - +312.5
     - +27.0
     - +753.2
     - +8.8
     - 0
     - equivalent
     - ``e772bf6``
   * - ``um_ld``
     - 101,485
     - 16
     - 17,259.5
     - +314.3
     - +33.2
     - +509.9
     - +8.8
     - 0
     - equivalent
     - ``a028aad``
   * - ``um_seq``
     - 395,031
     - 0
     - 48,264.0
     - +160.8
     - +23.8
     - +402.5
     - +7.0
     - 0
     - equivalent
     - ``a028aad``
   * - ``um_gmd``
     - 100,689
     - 0
     - 12,892.2
     - +101.8
     - +23.4
     - +780.6
     - +8.1
     - 0
     - equivalent
     - ``eff22a8``
   * - ``um_evd``
     - 82,147
     - 0
     - 10,826.8
     - +396.6
     - +23.7
     - +826.3
     - +9.2
     - 0
     - equivalent
     - ``eff22a8``
   * - ``um_pe_pair``
     - 62,728
     - 0
     - 8,086.4
     - +497.6
     - +31.0
     - +853.5
     - +7.3
     - 0
     - equivalent
     - ``eff22a8``
   * - ``um_st``
     - 119,096
     - 64
     - 20,950.1
     - +328.2
     - +2.4
     - +493.1
     - +3.7
     - 0
     - equivalent
     - ``a65ee38``
   * - ``um_ctx``
     - 440,689
     - 48
     - 65,818.8
     - +149.3
     - +22.7
     - +309.3
     - +7.9
     - 0
     - equivalent
     - ``7251fff``

Every unit meets setup and hold at both corners with no DRC violation, and
its routed netlist is equivalent to its RTL. ``um_ctx`` ran with
``PNR_CORES=4 SYNTH_THREADS=4`` and took 37 minutes. Hold is the
tightest figure in every unit, 2.4 to 9.3 ps. It is tightest at the fast
corner (7.0 to 9.3 ps) except in ``um_st``, whose hold slack is 2.4 ps at
the slow corner and 3.7 ps at the fast one. A small change of the RTL or of
the settings can therefore bring hold misses back.
Hold repair after the clock tree reached its buffer limit in ``um_jobq``
(31,115 buffers), and the repair after global routing fixed the 6,791
endpoints that were left. ``um_seq`` took 45,112 hold buffers.

``um_jobq`` and ``um_st`` first missed hold on input-port paths, because
the minimum input delay counted from the ideal clock edge met the whole
clock-tree insertion (see Constraints). With the port delays counted from
a register's clock pin, ``um_jobq`` passes at the common utilization,
density and hold margin. ``um_st`` keeps its lower core utilization (40%),
placement density (0.45) and hold margin (3 ps), set in
``syn/config.mk``, with which it passed.

After these runs, logic that two modules held in identical copies moved
into three shared modules: the placement of group lanes onto the PEs of
``um_seq_issue`` and ``um_seq_write`` into ``um_seq_place``, the request
state and answer register of ``um_evd`` and ``um_gmd`` into
``um_dec_port``, and the ring slot address of the descriptor fetch and the
record writer of ``um_jobq`` into ``um_jobq_slot_addr``. The equivalence
checker proved ``um_seq_issue``, ``um_seq_write``, ``um_evd``, ``um_gmd``,
``um_jobq_fetch`` and ``um_jobq_rec`` each equal to its earlier RTL,
register by register, with each side as the reference in turn (the longest
proof, ``um_seq_issue``, took 302 s). Synthesis of ``um_gmd`` and
``um_jobq`` gives the same cells, area and slacks as before. ``um_evd``
keeps its 16,226 registers but grows from 53,127 to 53,963 cells
(8,411.6 um² against 8,399.4), and the written netlist's slack moves from
+180.0 to +138.5 ps, with its worst path in the unchanged copy logic.
``um_seq`` was not synthesized again, and no unit was laid out again.

Three files past about 600 lines of logic were then split, with no change
of function. The sequencer was split along its stages into ``um_seq_ctx``
(the context table, starts and the packer pick), ``um_seq_select`` (select,
hold and commit stages, flight line and load request), ``um_seq_decide``
(decision requests and answers) and ``um_seq_release`` (store reservation,
context release and re-read), with the step timing constants and
round-robin picks in the package ``um_seq_flow_pkg`` (see doc/core.rst,
Sequencer modules). The value PE was split into ``um_pe_start`` (stages 0
to 3), ``um_pe_chain`` (the angle tables and the micro-rotation chain) and
the rest in ``um_pe_value``, with their shared types in
``um_pe_value_pkg``. The lane descriptors and step expansion of
``um_step_pkg`` moved into ``um_step_desc_pkg``. Every register kept its
name within its module.

``make rtl-equiv`` proves a unit equal to its RTL at an earlier commit. It
synthesizes both sides and proves each netlist against the other side's
reference, so the proof runs in both directions. The checker pairs
registers by name, and a split adds an instance level to the name of every
register it moves (``u_chain.`` and the others), so that before the names
were matched the proofs of ``um_pe_value`` and ``um_pev`` ended undecided
with some 4,200 registers of ``um_pe_value`` without a partner.
``EQUIV_DROP_LEVELS`` now drops the named levels from every name of the
split side (``tools/equiv_rename.py``), one to one, and the proof of the
renamed files holds for the originals. Against the RTL of commit
``09cb57e``, before any of the splits, these proofs passed (verdict
EQUIVALENT in both directions), each run with ``SYNTH_THREADS=1``:

.. list-table:: ``make rtl-equiv EQUIV_BASE=09cb57e``
   :header-rows: 1

   * - Unit
     - Levels dropped
     - Proof, each direction
     - Whole run
   * - ``um_gmd``, ``um_evd``, ``um_ctx``
     - none (package split only)
     - EQUIVALENT
     - 33 s, 31 s and 136 s
   * - ``um_seq`` (package split only, before the sequencer split)
     - none
     - EQUIVALENT
     - 1,198 s
   * - ``um_pe_value``
     - ``u_start``, ``u_chain``
     - EQUIVALENT, 11 s and 15 s
     - 38 s
   * - ``um_pev``
     - ``u_start``, ``u_chain``
     - EQUIVALENT, 234 s and 258 s
     - 1,121 s
   * - ``um_seq`` (sequencer split)
     - ``u_ctx``, ``u_select``, ``u_decide``, ``u_release``
     - undecided in the first direction after the 1,800 s budget, with
       8,267 registers of the context table without a partner; the second
       direction did not run
     - 2,104 s

Before the names were matched, the sequencer split's proof ended undecided
with 70,194 registers without a partner. Its two jobs were then run again
by hand with the reset named (``rst_ni`` low for one cycle, what
``EQUIV_RESET=1`` now adds), on the same synthesized sides. The netlist of
commit ``09cb57e`` against the reference of the split RTL proved
EQUIVALENT in about 9 minutes. The netlist of the split RTL against the
reference of ``09cb57e`` ended undecided again after its 1,800 s budget,
with the checker reporting that the reset leaves registers unset. The split
of ``um_seq.sv`` is therefore proved in one direction only. It also rests
on ``unit/um_seq``, ``unit/um_seq_evd`` and ``unit/um_seq_pack``, the proof
``um_seq_reread``, lint, and every top-level test, which pass on the split
RTL (``.ci/run`` on ``76c8586``), and on the release layout of ``um_seq``,
whose routed netlist is equivalent to the split RTL.

``um_ctx`` builds its operand and result crossbars only for the sources
that the step generators give each input. A source outside an input's set
reads as zero, and the assertions ``ctx_operand_source`` and
``ctx_result_source`` stop a simulation in which a step names one. Every
input can also be set to zero. The bank select of each input is not
narrowed, because a PE's bank follows from how groups are packed into a
step, not from the PE's index.

.. list-table:: Sources of the ``um_ctx`` crossbars
   :header-rows: 1

   * - Input
     - Sources
   * - Value PE, x operand
     - V, real halves of P, scalar file
   * - Value PE, y operand
     - V, P, scalar file
   * - Value PE, z operand
     - scalar file
   * - Basis PE, x and y operands
     - L, P
   * - V bank halves
     - value PE x and y results, load data
   * - L bank, real halves
     - basis PE x and y results, constant one
   * - L bank, imaginary halves
     - basis PE x and y results
   * - P bank, real halves
     - value PE x result, basis PE x and y results, constant one
   * - P bank, imaginary halves
     - value PE y result, basis PE x and y results
   * - Scalar file entries
     - value PE x, y and z results

With these crossbars ``um_ctx`` synthesizes to 276,696 cells
(51,171.6 um²), against 391,248 cells (68,113.2 um²) with full crossbars,
in which each of 80 PE operand inputs picked from 96 bank halves and 8
scalars, and each of 104 written results from 80 PE outputs and the load
path. It routes at a core utilization of 22% and a placement density of
0.40, set for it alone in ``syn/config.mk``, which give a die of 485.4 um
a side. Global routing ended with an overflow of 3,031 tracks on 2,969
edges, 0.3% of the die above capacity and 113% of the capacity at the
tightest spot, and detailed routing finished all 427,221 nets with no DRC
or antenna violation. Hold repair added 61,841 buffers after the clock
tree and 7,725 after global routing. The worst setup path at the slow
corner runs from ``bpe_out_i`` to the write data registers.

The two earlier attempts, with full crossbars, did not route. At the
common 50% utilization (commit ``eff22a8``) the die was 371.7 um a side,
and global routing stopped with an overflow of 1,078,632 on 555,443 nets,
with 64.5% of the die above capacity, after 90 minutes. At 30% and a
placement density of 0.40 (commit ``39d5c3b``) the die was 479.3 um,
placement and the clock tree passed with +51.6 ps of setup slack at the
slow corner, and global routing stopped with an overflow of 143,419 tracks
on 579,429 nets, with 27.8% of the die above capacity, after 101 minutes.

The written netlist of the narrowed ``um_ctx`` misses the clock by
211.0 ps on the read registers of the scalar file and by 175.7 ps on those
of the direction store, both from the issued context number, where the
estimate gives +12 ps. Synthesis shares one decode of the context number
over all twelve banks on a net with a fan-out of 615. The read logic is
the same as with full crossbars, whose build met these registers with
+218.8 ps, and the layout meets setup with +149.3 ps at the slow corner.

The 48 macros were placed inside the core with no overlap, every macro pin
on a routing track, and every row tapped.

Until they were laid out whole, the PE arrays (``um_pev`` and ``um_peb``,
16 copies of a PE each) were represented in these layouts by
``um_pe_pair``, one value PE and one basis PE with the basis PE's lockstep
direction inputs tied to the value PE's direction outputs. It left out the
other 15 PEs of each array and the select of each lockstep direction bit
over the 16 value PEs, so the lockstep path of the pair was one net shorter
than in the arrays. The pair and its file list have since been removed,
and the ``um_pe_pair`` row of the table above is of that pair, not of the
arrays.

Netlist simulation
------------------

``make gate-test`` runs ``dv/tests/gate/test_gate.py`` on a synthesized
netlist in the simulator, with the PDK's cell models and the register-file
macro models of ``dv/macros/``. It holds two tests:

- ``test_reset_from_unknown`` starts every register unknown, resets the
  block and requires every AXI valid and ready output, both AXI4-Lite
  responses, the four interrupt lines and the 37 one-bit valid and ready
  outputs of the units inside ``um_mdp`` to be 0 or 1 on each of the 20
  cycles after reset. It runs event-driven on the four-state cell models.
- ``test_short_job_list`` runs a 4x4 QRD, an 8x8 GMD and an 8x8 EVD from one
  ring (8,105 cycles) and compares every output region and record with the
  model. By default it runs on the compiled build from random two-state
  values, because event-driven it took 3 to 11 times as long.
  ``GATE_JOBS=four-state`` runs it event-driven from unknown values as well.

By default the test takes the whole design's netlist from ``make synth``.
With ``GATE_UNIT=<unit>`` it takes that unit's netlist from
``build/units/<unit>/synth`` (left there by ``make pnr``, by ``make
pnr-unit-<unit>`` or by
``make synth TOP_MODULE=<unit> TOP_FILELIST=rtl/<unit>.f
BUILD=build/units/<unit>``) in place of the unit's RTL in ``um_mdp``, so a
unit's netlist can be checked at the top level without the whole design's.
The normal ``make test`` does not pick these tests up.

Each unit was synthesized alone and run both ways, ``um_ctx`` again on
commit ``7251fff`` with its narrowed crossbars. ``um_seq``, ``um_evd``,
``um_gmd`` and ``um_jobq`` ran before their shared modules were split out
(see Layout), so their netlists come from RTL that the equivalence checker
proved equal to the current RTL.
Every netlist passed both tests in both modes: every control output was
known after reset, and the three jobs ended OK with every output region
and record equal to the model. The times below are wall times on a machine
shared with layout runs, at load averages of 9 to 25.

.. list-table:: ``make gate-test GATE_UNIT=<unit>`` and ``GATE_JOBS=four-state``, commit ``3c51095``
   :header-rows: 1

   * - Unit netlist
     - Cells
     - Job list, compiled
     - Job list, event-driven from unknown values
   * - ``um_regs``
     - 9,462
     - 39 s
     - 497 s
   * - ``um_jobq``
     - 138,458
     - 153 s
     - 1,017 s
   * - ``um_gmd``
     - 71,312
     - 45 s
     - 1,437 s
   * - ``um_evd``
     - 53,127
     - 50 s
     - 393 s
   * - ``um_ld``
     - 71,176
     - 165 s
     - 585 s
   * - ``um_st``
     - 72,739
     - 44 s
     - 460 s
   * - ``um_ctx``, full crossbars
     - 391,248
     - 81 s
     - 1,482 s
   * - ``um_seq``
     - 315,334
     - 274 s
     - 1,858 s
   * - ``um_ctx``, narrowed crossbars, commit ``7251fff``
     - 276,696
     - 77 s
     - 691 s
   * - ``um_pev``
     - 540,328
     - 277 s
     - 3,052 s
   * - ``um_peb``
     - 287,550
     - 95 s
     - 1,214 s

Two faults planted in copies of the ``um_gmd`` netlist, which were not
committed, were caught: a register without its reset failed the reset
test, and one response bit tied to 0 failed the job list at its first
record. Each netlist runs inside otherwise RTL, so no path between two
netlists is simulated, and the netlists carry no delays.

The reset test also reads the one-bit valid and ready fields inside the
struct output ports of the unit in place, which ``dv/tests/gate/port_valids.py``
lists from the unit's RTL. This check ran on commit ``b7fb81a`` with the
netlists of ``um_regs``, ``um_jobq`` and ``um_ld`` (which have no such
field), ``um_ctx`` (34 bits in 4 ports, and again on its narrowed netlist of
commit ``7251fff``) and ``um_peb`` (16 bits), and every bit was known after
reset. The other units ran before the check was
added. Data bit 0 of two ports of ``um_ctx``, added to the list in a trial
that was not committed, was reported unknown and failed the test, so the
check reads the bits it names.

With the new GMD round order and pending rule, ``make gate-test`` ran on
the whole design's netlist from ``make synth`` on commit ``f7a5b48``
(1,851,781 cells). The reset from unknown values, event-driven, kept the 13
control outputs known for 20 cycles (512 s of simulation, 627 s for the
target at a peak of about 16.3 GB), and the short job list (7,697 cycles)
ran on the compiled build with every output region and record equal to the
model (32 s). With the write forwarding and the answer pick, the same
target on the netlist of commit ``95f12c4`` (1,849,822 cells) took 1,245 s
for the reset and 51 s for the job list, beside layouts and simulations.

On the RTL of the release, ``make gate-test`` ran on the whole design's
netlist from ``make synth`` on commit ``e8ac9c7`` (1,816,336 cells). The
reset from unknown values, event-driven, kept the 13 AXI, AXI4-Lite and
interrupt control outputs known for 20 cycles (658 s of simulation), and
the short job list (a 4x4 QRD, an 8x8 GMD and an 8x8 EVD, 8,105 cycles) ran
on the compiled build with every output region and record equal to the
model (32 s). Both ran beside the 8-core ``.ci/run`` of ``6c15f20``. The
runs below are of an earlier netlist.

The whole design's netlist (1,809,078 cells, flat, from ``make synth`` on
commit ``100fe44``, whose RTL is the current one) passed both tests of
``make gate-test``, run alone on the machine. Every one of the 13 control
outputs of ``test_gate`` (the AXI valid and ready signals, the AXI4-Lite
ready, valid and response signals and ``irq_o``) was known on each of the
20 cycles after reset, event-driven from unknown values, in 684 s, most of
it before the first cycle, at a peak of about 16 GB. The short job list
(4x4 QRD, 8x8 GMD and 8x8 EVD, 8,105 cycles) ran on the compiled build from
random two-state values in 42 s, and the three jobs ended OK with every
output region and record equal to the model. The compiled build took 94 s
at a peak of 14.3 GB, which is why it had to be stopped earlier, when
layout runs shared the machine. Neither unit ports nor struct ports are
visible in the flat netlist, so the reset test reads only the top outputs.
The job list was not run event-driven from unknown values on the whole
netlist, which at the rate of ``um_pev`` scaled to the whole netlist would
take some three hours. An earlier netlist (1,872,276 cells, commit
``f6c5cc3``, with full crossbars in ``um_ctx``) passed the reset test as
well.

Not run
-------

- The routed netlist of the whole design is not proved equal to its RTL,
  because one proof of 1.85 million cells is past the checker. The routed
  netlist of every unit is proved by ``make pnr``.
- The whole design on the current RTL was laid out only up to global
  routing. Its detailed routing, final report and fast-corner figures were
  not run (see Layout, Whole design).
- Of the netlist simulations, only ``make gate-test`` on the whole
  design's netlist was run on the current RTL (commit ``107cd7f``): the
  reset from unknown values passed event-driven in 880 s and the short job
  list passed compiled in 49 s (7,697 cycles). The netlists of the units
  alone were not simulated on it.
- The job list was not run event-driven from unknown values on the whole
  design's netlist (see Netlist simulation).
