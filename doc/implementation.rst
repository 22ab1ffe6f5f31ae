==================================
frp_root_port Implementation
==================================

1 Design
========

The root port is synthesized for ASAP7 at the slow corner against one clock of 2.778 ns (360 MHz). Synthesis reads the same file lists as simulation, with the macro define set, so the RAM wrappers map to the platform's SRAM and register-file macros. The whole design is built with each of the eleven units and the reset synchronizer kept as its own module, so that cells, area and paths can be given per unit. Each unit can also be built alone from its own file list and the common files, which is how the unit figures below were measured while the RTL is still changing.

Every netlist is timed at the slow corner as it is written. Synthesis builds its own fan-out trees rather than leaving them to placement, so the netlist timing does not depend on a later repair step. Each unit is then placed and routed alone at the slow and fast corners (section 4), and its routed netlist is proved equal to its RTL (section 5). The whole design is too large to lay out in one run. Routed units are also simulated inside the RTL top with a top-level test (section 6).

1.1 Libraries and Corner
------------------------

The following table lists the libraries read by synthesis. The standard cells come first because the first library sets the units (ps, fF). The macro libraries are in ns and pF.

==========================  ===================================================================
Item                        Setting
==========================  ===================================================================
Standard cells              ASAP7 7.5-track RVT, NLDM, SS corner: AO, INVBUF, OA, SEQ, SIMPLE
Corner                      Slow (SS, 0.63 V, 100 C)
Macros                      ``fakeram7_256x256``, ``fakeregfile_128x64``
Cells not used              ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*``, ``ICG*``
Define                      ``FRP_ASAP7_MACROS``
Registers                   Stored in their source polarity, for the equivalence check
Combinational loops         Refused, the run stops
==========================  ===================================================================

The library list, the cell exclusions and the unit list are kept in ``syn/asap7.mk``.

1.2 Constraints
---------------

The following table gives the constraints of ``syn/frp_root_port.sdc``. The same file constrains the whole design and each unit.

=============================  ==========================================================
Constraint                     Value
=============================  ==========================================================
Clock ``clk`` on ``clk_i``     2778 ps
Clock uncertainty              50 ps
Input delay, data and reset    max 917 ps (a third of the period), min 20 ps
Output delay                   max 917 ps, min 20 ps
Reference of the port delays   clock arrival at the first flip-flop of the block by name
False path                     from ``rst_ni``
=============================  ==========================================================

Every port delay counts from the clock's arrival at one flip-flop of the block, the first by name that is not a macro. Before the clock tree is built that arrival is the ideal edge, so synthesis and placement see the plain budgets. After it, the port delays move with the tree, as the registers of the neighbouring unit do, because they hang from the same tree. With an ideal reference a 20 ps minimum input delay arrives about one tree latency before the capturing edge (up to 212 ps at the slow corner in the receive data link), and hold repair has to pad every input by that much.

The reset keeps its port delays so that every port is constrained, but it is not timed. It enters through the synchronizer, and the reset tree behind the synchronizer is left unbuffered by synthesis. Its recovery checks are timed after the tree is built.

A unit built alone sees a third of the period outside each of its ports, also on ports that another unit drives straight from a register. Paths that start at such a port (``cfg_i`` is the common case) can fail in the unit run and pass in the whole design. Section 3 marks them.

1.3 RAM Macros
--------------

The following table gives the mapping of the RAM wrappers. ``frp_ram_sp`` takes 256-deep arrays in 256-bit tiles. ``frp_ram_1r1w`` takes arrays whose depth is a multiple of 128, in 64-bit columns and 128-word rows.

==============  ==================  =================  ===============================
Wrapper         Macro               Instances          Units
==============  ==================  =================  ===============================
frp_ram_sp      fakeram7_256x256    4                  replay
frp_ram_1r1w    fakeregfile_128x64  225                dl_tx 17, replay 8, tx_queue 50,
                                                       rx_buf 120, ob_tracker 28,
                                                       ib_bridge 2
==============  ==================  =================  ===============================

The 229 macros take 72,925 um2 of the design's area.

1.4 Reported Figures
--------------------

Two setup slacks are given for each netlist because they answer different questions. The netlist slack is the static timing of the netlist as written, with an ideal clock and wire loads estimated from fan-out and design area. The layout slack is the estimate of synthesis after a rough placement, with the clock tree and port buffers counted and heavy nets repaired. A path that is slow in the first and not in the second is usually one cell driving too much load, such as an adder output on the write pins of several macros, which placement repair would buffer. Status follows the netlist slack, because that is the figure the netlist holds without repair.

Every run also checks the netlist for latches, for cells that no library defines and for combinational loops. A run that cannot read a report it needs ends with an error.

2 Results
=========

2.1 Whole Design
----------------

The whole design was synthesized twice, by ``make synth``. The first run found the paths of section 3, and the units were retimed. The following table gives both runs.

=============================  ===============  ===============
Figure                         First run        Second run
=============================  ===============  ===============
Cells                          758,989          762,703
Registers                      136,745          139,785
Area, cells and macros         181,883 um2      182,452 um2
Macros                         229              229
Netlist slack (WNS)            -415 ps          -43.6 ps
Total negative slack           -9,053 ps        -50.1 ps
Failing endpoints              115              3
Layout slack                   +32 ps           +23.9 ps
Latches                        0                0
Cells without a library cell   0                0
Combinational loops            0                0
Run time, 8 threads            about 3 minutes  about 3 minutes
=============================  ===============  ===============

In the second run the three failing endpoints are in the outbound tracker's write path: from the write beat address (``u_wr_req.beat_addr_q``) to the count of the B response queue, 56 levels and -44 ps, and from the burst size to the non-posted output queue, -1 ps. 360 MHz is therefore not met by synthesis after two attempts, and the miss is listed among the known issues.

A third run by ``make synth``, on the RTL of section 4.5 and for the netlist simulation of section 6, gave 762,374 cells and 182,508 um2 with the same 229 macros. Its netlist slack is -114.0 ps (total -290.9 ps) at 4 endpoints, all in the receive buffers' read path from the output count (``u_pread.u_out.count_q``) to ``ret_data_q``, 26 levels. The outbound tracker's write path meets in this run, and the layout slack is +10.8 ps. It ran on two threads in about 16 minutes on the loaded machine.

Two more runs by ``make synth`` were made on the RTL with this revision's fixes merged (the early completion check, the counted errors, the S6 write rule and the retimed tracker front ends). The following table gives them. The second of them differs from the first only by the stray count of the early completion check, which was moved a cycle later, yet its replay paths came out 200 ps slower, so the spread between runs is large.

=============================  ==========================  ==========================
Figure                         Fourth run                  Fifth run
=============================  ==========================  ==========================
Cells                          798,225                     800,615
Registers                      145,588                     145,593
Area, cells and macros         188,080 um2                 188,023 um2
Netlist slack (WNS)            -144.3 ps                   -272.2 ps
Total negative slack           -3,614.6 ps                 -16,622.1 ps
Failing endpoints              54                          106
Layout slack                   +0.2 ps                     +11.3 ps
Worst path                     early completion check,     replay, store sequence
                               stray count (41 levels)     to read descriptor (28)
=============================  ==========================  ==========================

The receive buffers grew by about 45,000 cells for the early completion check, whose 256 records are flops.

The fifth run was repeated by ``make synth`` on the commit "Share one event spreader between link control and the transmit queue for their FCPE events" and gave the same figures to the picosecond, so a run is repeatable on one RTL and the spread comes from small RTL changes. Its worst path starts at the store's sequence number, which fans out to 13 loads from a weak inverter, runs through a ripple subtract of the unacknowledged count (1.33 ns), the Ack compare, the replay start and stop, and the flush of the read descriptor queue (``u_read.u_desc``), which feeds its pointers and the write enable of its 64 entry bits. The early completion check was 80 ps short in the same run, from its record write flags (``wr_valid_q``) through the pass chain to the reservation left at a close (``left_q``), 53 levels.

Both paths were retimed with the cycle behaviour at the ports unchanged. Replay now keeps the count of unacknowledged TLPs in a register, updated from the stored TLP end and the purged Ack distance of the same cycle, with an assertion that it equals the store's sequence less the acknowledged one less 1. The descriptor queue takes its push ahead of the flush, which clears its pointers in the same cycle, so the entry written then is never read. The early completion check selects the reservation left at a close a cycle later, from the pass and write flops it already holds and a copy of the close's own lookup, just before the sum that used it. The sixth run, by ``make synth`` on the commit "Select the early completion check's close reservation a cycle later from the pass flops", gave the figures below.

=============================  ==========================
Figure                         Sixth run
=============================  ==========================
Cells                          798,019
Registers                      145,615
Area, cells and macros         187,946 um2
Netlist slack (WNS)            -87.7 ps
Total negative slack           -1,234.2 ps
Failing endpoints              47, all in the outbound tracker
Layout slack                   +16.2 ps
Worst path, replay             +214 ps (read descriptor to the output data)
Worst path, receive buffers    +64 ps (early completion check, write flags to
                               the owed DWs of the next write, 42 levels)
Run time, 4 threads            about 20 minutes on the loaded machine
=============================  ==========================

Replay and the early completion check meet in the sixth run. The 47 failing endpoints are in the outbound tracker, whose RTL was not changed: from the write position (``u_wr_req.pos_q``) to the byte enables (``u_wr_req.bw_q``), 35 levels and -88 ps, of which about 1 ns is four nets of fan-out 66 to 93; from the decoded read address (``u_rd_req.u_decode.addr_q``) to the ring credit (``u_ring.credit_q``), 48 levels and -55 ps; and from the same address to the timeout ticks of the table (``u_table.tick_q``), 37 levels and -28 ps. 360 MHz is therefore not met by synthesis, and the miss is listed among the known issues.

The following table gives cells and area of each kept module in the second run.

=================  =========  ==============
Module             Cells      Area (um2)
=================  =========  ==============
frp_link_ctrl      452        74.0
frp_dl_rx          57,861     8,207.9
frp_dl_tx          59,764     13,190.3
frp_replay         42,053     19,107.8
frp_tx_queue       44,703     20,329.9
frp_tlp_check      32,048     4,689.8
frp_rx_buf         216,016    62,378.7
frp_ob_tracker     234,110    42,705.3
frp_ib_bridge      61,672     9,611.2
frp_msg            56         6.5
frp_regs           13,893     2,144.1
frp_rst_sync       4          0.9
Top-level glue     71         5.3
=================  =========  ==============

The area of each module includes its macros.

2.2 Units
---------

The unit figures below are from the first run, before the retiming. After it, unit runs gave +29.7 ps for the receive buffers, +77.5 ps for replay, +86 ps for the inbound bridge and -17 ps at 2 endpoints for the outbound tracker. The following table gives each unit built alone, measured by ``make synth-unit UNIT=<unit>`` (all of them by ``make synth-units``, about three minutes for the eleven).

==========  ========  ===========  ==========  ===========  ===========  ========  ===================
Unit        Cells     Area (um2)   Registers   Netlist      Layout       Failing   Status
                                               slack (ps)   slack (ps)   ends
==========  ========  ===========  ==========  ===========  ===========  ========  ===================
link_ctrl   467       74.5         117         +932         +1013        0         Met
dl_rx       57,549    8,199.6      9,001       +63          +183         0         Met
dl_tx       60,180    13,168.1     8,768       +27          +36          0         Met
replay      37,887    18,683.2     7,426       +99          +5           0         Met, layout marginal
tx_queue    43,895    20,307.7     11,315      +111         +70          0         Met
tlp_check   30,457    4,416.7      4,929       +127         +6           0         Met, layout marginal
rx_buf      210,305   62,017.5     30,413      -182         +8           1,800     Missed
ob_tracker  231,012   42,143.2     50,766      -285         -209         884       Missed
ib_bridge   59,937    8,929.4      11,889      -83          +69          3         Missed at unit ports
msg         69        7.7          8           +1446        +1442        0         Met
regs        12,596    2,004.0      3,040       +179         +172         0         Met
==========  ========  ===========  ==========  ===========  ===========  ========  ===================

No unit holds a latch, a loop or a cell without a library cell. "Layout marginal" marks a layout slack under 3% of the period (83 ps), which is the spread seen between the estimate and routed layouts.

The second stage of the LCRC and DLLP CRC check in the receive data link has about 1.4 ns of slack in the unit run. The closest path of that unit is the sequence check after it (``crc2_valid_q`` and ``ctm_i`` to ``next_seq_q``), which meets with +63 ps.

3 Paths That Miss 2.778 ns
==========================

The following table lists the path families with negative netlist slack in the first run, the worst path of each, from ``make synth`` (design) and ``make synth-unit`` (unit). All but the outbound tracker's write path were met in the second run. A family is one pair of start and end registers. "Unit only" marks paths that start at a port driven by a register of another unit and pass in the whole design.

==========  ======  ====================================  =======================================  ======  ==========  =========================================================
Unit        Run     Start                                 End                                      Levels  Slack (ps)  Construct
==========  ======  ====================================  =======================================  ======  ==========  =========================================================
ob_tracker  design  ``u_table.cpl_q``                     ``u_ring.arrive_q``                      17      -415        Chunk end add in the push cycle, adder cell on macro pins
ob_tracker  design  ``u_table.cpl_q``                     ``u_ring.u_end`` macro ``wdata_in``      16      -217        Same sum, written to every register-file row
ob_tracker  design  ``u_table.cpl_q``                     ``u_ring.credit_q``                      47      -116        Same chunk, then the credit sum
ob_tracker  design  ``s_axi_arsize``, ``s_axi_arlen``     ``u_rd_req.ar_end_q``                    40      -263        End address from the AXI pins, 64-bit shift and adds
ob_tracker  design  ``s_axi_awsize``, ``s_axi_awlen``     ``u_wr_req.aw_end_q``                    40      -222        End address from the AXI pins, 64-bit shift and adds
ob_tracker  design  ``u_rd_req.ar_addr_q``                ``u_rd_req.cur_q``, ``u_np_out``         42-52   -52         Next piece address and window decode in one cycle
ob_tracker  design  ``u_wr_req.beat_addr_q``              ``u_wr_req.u_np_out``                    50      -21         Next piece address and window decode in one cycle
ob_tracker  unit    ``cfg_i`` (windows)                   ``u_rd_req``, ``u_wr_req``, ``u_table``  35-45   -261        Unit only, 64-bit window compares and offset add
ob_tracker  unit    ``cfg_i`` (windows)                   ``s_axi_arready``                        26      -129        Unit only, ready through the window decode
rx_buf      unit    ``u_front.b_end_data_q``              ``u_job``, ``u_pq``, ``u_npq`` entries   44-46   -182        Five-slot serial credit and space loop, packed writes
rx_buf      unit    ``p_free_ptr_q``                      ``drop_data_q``                          55      -149        Ring space into the same loop, serial drop sums
rx_buf      unit    ``u_pread.inflight_q``                ``u_fc.allocated_q``                     21      -147        Pop on 38 loads, then the credit add
rx_buf      design  ``u_front.b_seg_data_q``              ``u_fc.allocated_q``                     51      -171        Serial credit loop, then the credit add
rx_buf      design  ``u_front.open_q``                    ``u_front.alloc_c_q``, ``alloc_p_q``     39      -135        Six chained pointer adds over the segments
replay      design  ``u_store.next_seq_q``                ``u_read.slots_used_q``                  33      -9          Read slot count from the store sequence in one cycle
ib_bridge   unit    ``cfg_i`` (MSI and firewall windows)  ``u_wr.b_kind_q``, ``u_rd.b_report_q``   37-40   -83         Unit only, 16 window compares in the classify stage
==========  ======  ====================================  =======================================  ======  ==========  =========================================================

Each of these is written up for the unit's designers with a suggested change, and none is eased in the constraints. The figures change with the RTL and are taken again with the targets named above.

4 Placement and Routing
=======================

4.1 Flow
--------

Each unit is placed and routed alone by the stock OpenROAD flow for ASAP7, from the netlist of ``make synth-unit`` and the constraints of section 1.2. All settings are in ``syn/config.mk``, which takes the unit from ``FRP_UNIT``. ``make pnr-unit UNIT=<unit>`` runs synthesis of the unit, the layout and the check of section 4.4, and ``make pnr`` runs every unit, two at a time on four cores each. ``make pnr-layout`` and ``make pnr-check`` run the last two steps alone. The following table gives the settings.

==============================  ==================================================================
Setting                         Value
==============================  ==================================================================
Corners                         WC (SS cells) and BC (FF cells), with the macro libraries in both
Die                             40% utilization, 30% for the receive data link, square
Die, link control and messages  70 um x 70 um, sized for about 2,570 port bits
Pin slots                       Every track for the TLP checks, inbound bridge and registers
Macro halo                      6 um at the pin edges, 2 um above and below
Rows and power grid at macros   Kept 6 um from the pin edges (``syn/pdn.tcl``)
Macro position                  Moved after placement so that the pins lie on M4 and M5 tracks
                                (``syn/macro_tracks.tcl``)
Macro pin edges                 M5 blocked from 0.2 um outside to 0.1 um inside each macro's pin
                                edge, M4 behind the pins (``syn/macro_pin_blockage.tcl``)
Clock non-default rule          Upper half of the tree only (``-apply_ndr half``)
Hold repair                     20 ps over the constraint (``HOLD_SLACK_MARGIN``)
Setup repair                    Every failing endpoint (``TNS_END_PERCENT`` 100)
Final figures                   ``syn/layout_report.tcl``, after the flow's final report
==============================  ==================================================================

The register-file macro has its 210 signal pins on M4 along one 33.6 um edge, 24 nm squares on a 0.048 um grid. Its own M4 supply rails begin 48 nm from that edge and its M4 obstruction 0.1 um from it, so the router could drop a V4 via from M5 straight onto a pin. The M4 enclosure of that via reaches 23 nm either side of its centre, which is 11 nm past the pin, and a rail inside the end-of-line window of that enclosure is a spacing fault. The SRAM macro has the same pins but an M4 obstruction over its whole outline, which rules out such vias, and it showed no faults. Three settings follow from this, and no rule of the platform is changed.

- Each macro is moved, by less than one track pitch, so that its pins lie on M4 tracks across the edge and on M5 tracks along it. The placer puts macros on the manufacturing grid only.
- M5 is blocked over a strip from the pin edge to the M4 obstruction, so the pins are reached on M4 from outside the macro.
- The clock tree gives its non-default rule to the upper half of its levels. Where macros cover over a quarter of the core the tree otherwise rules every level, the nets into the macro clock pins too, so that wider wires end at pins 24 nm from a rail.

With the move alone, replay still had 922 router violations in its sixth iteration (321 at the end of the earlier runs). With the M5 block added it ended at 20, all on clock nets at the read clock pins, and the clock rule did not change those (section 4.7). M4 is also blocked behind the pins, and the M5 block reaches 0.2 um out of the macro; neither removed the clock faults either. The rows, neighbouring macros and power grid are still kept 6 um from the pin edges, which costs little area.

4.2 Port Delays and Hold
------------------------

In the first layout of link control, hold failed at four endpoints: -87 ps at the slow corner from ``cfg_i`` to ``resend_q`` and -1.8 ps at the fast corner from ``link_up_q`` to ``link_up_prev_q``. Two settings were changed, and no constraint was eased. The port delays now count from the clock at a register of the block (section 1.2), so an input is timed as the register of the neighbouring unit that drives it. Before, a 20 ps minimum input delay arrived one tree latency before the capture edge, which is 81 ps to 89 ps at the slow corner and 42 ps to 45 ps at the fast corner in link control. Hold repair now aims 20 ps over the constraint, because the detailed placement and routing that follow the last repair move short paths by a few picoseconds, which left the fast-corner miss. The clock uncertainty of 50 ps still applies to hold.

Hold repair pads many paths on the wide units. In the receive data link it added 13,569 hold buffers to 6,339 endpoints, which is most of the growth from the synthesized to the laid-out cell count in section 4.5.

4.3 Unit Size
-------------

None of the units has a size parameter. Tags, queue depths and buffer sizes are constants of ``frp_pkg`` and of the units' own packages, and the 1024-bit datapath sets most of the logic, so no unit can be made smaller through synthesis without editing its RTL. Every unit is therefore laid out at its full size, also the seven units past 40,000 cells (receive and transmit data link, replay, transmit queue, receive buffers, outbound tracker, inbound bridge).

4.4 Layout Check
----------------

``syn/check_layout.py`` passes or fails one routed unit from the flow's files. It fails on a missing file, a missing section or key, a line it cannot parse, an unrouted net, a router DRC violation, and a negative setup or hold slack at either corner. It also fails when a port of the routed netlist lacks a minimum or a maximum delay in the final constraints. The following table gives what it reads.

==============================  ==================================================================
File                            Figures
==============================  ==================================================================
``6_layout_checks.rpt``         Die, cells, routed and unrouted nets, worst and total slack per corner
``5_route_drc.rpt``             Router violations, one entry each
``5_2_route.log``               Last violation count of the router, which must match the report
``6_final.v``, ``6_final.sdc``  Ports of the unit, and the port delays of the final constraints
==============================  ==================================================================

A net counts as unrouted when it has two or more pins and no wire. The slacks come from the flow's timing with parasitics extracted from the routed wires. A unit whose router leaves faults that shorts or opens make the extraction refuse has no ``6_layout_checks.rpt``, and fails on that.

4.5 Results
-----------

The figures below were measured on the RTL of the commit "Build the Verilator model through the compiler cache when it is installed", which is also the RTL of "Let the deliberate test bugs of every unit gate the run". The later merge of main at "Merge branch 'main' into wip-formal" changed the RTL of every unit but messages, and only what section 4.6 lists was run again on it. Each unit was synthesized by ``make synth-units``, laid out by ``make pnr-layout UNIT=<unit>`` and checked by ``make pnr-check UNIT=<unit>``, which are the steps of ``make pnr-unit``. Link control was run by ``make pnr-unit UNIT=link_ctrl`` itself. Run times are wall time of the flow on four cores, with the machine shared and loaded at 20 to 30 jobs. The following table gives the units that were routed to the end.

==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========
Unit        Cells,       Cells,       Die (um)          Routed  DRC   Setup WC  Hold WC   Setup BC  Hold BC   Run time
            synthesis    layout                         nets          (ps)      (ps)      (ps)      (ps)      (s)
==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========
link_ctrl   467          1,030        70.00 x 70.00     1,147   0     +1008.9   +70.0     +1434.3   +16.7     195
dl_rx       57,549       81,345       169.32 x 169.32   82,558  0     +676.6    +42.2     +1256.4   +9.9      762
tlp_check   30,457       50,191       109.08 x 109.08   52,004  0     +715.8    +66.7     +1274.7   +16.4     418
msg         69           108          70.00 x 70.00     124     0     +1404.3   +58.5     +1610.8   +13.5     148
regs        12,596       20,838       74.78 x 74.78     21,326  0     +672.0    +62.5     +840.2    +17.4     354
==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========

Every one of these units passes ``make pnr-check``: every net is routed, the router leaves no violation, and setup and hold slack are positive at both corners. The cell count after layout includes the clock tree, port buffers and hold buffers (1.4 to 2.2 times the synthesized count).

Link control, measured before the settings of section 4.2, missed hold by -87 ps (slow) and -1.8 ps (fast) at four endpoints. With them it holds +70.0 ps and +16.7 ps.

The units with register-file macros do not close routing. The router ends each of them with violations at the M4 pin edges of the macros, where it reports the pins as hemmed in by the macro's obstruction, and the flow stops. Setup after global routing was met, as the table shows, and hold was not read from these runs. The following table gives these runs, made with the settings of section 4.1.

==========  ===========  ======  ==============  ===================================  ============  ========
Unit        Cells,       Macros  Router          Where the flow stopped               Setup after   Run time
            synthesis            violations                                           global route  (s)
                                                                                      (ps)
==========  ===========  ======  ==============  ===================================  ============  ========
dl_tx       60,180       17      1,600           Detailed routing, nets left open     +136.8        1,675
replay      42,019       12      321             Final report, extraction refused     +310.7        765
ib_bridge   61,789       2       346             Detailed routing, nets left open     +398.5        1,328
tx_queue    43,895       50      3,862           Final report, extraction refused     +754.6        948
rx_buf      218,895      120     9,364           Final report, extraction refused     +571.2        1,933
==========  ===========  ======  ==============  ===================================  ============  ========

The pins of ``fakeregfile_128x64`` are 24 nm squares at the macro edge, 0.144 um apart on M4, with the macro's M4 obstruction 76 nm behind them and its M1 to M3 obstructions over them. Moving rows and macros 6 um away raised the transmit data link's count from 1,475 to 1,600, and the power grid halo left it at 1,600 (replay stayed at 321), so the faults sit at the pins themselves and not in the space around them. Section 4.1 gives the cause that was found later and the settings that answer it, and section 4.7 the runs with them.

4.6 After the Merge of Main
---------------------------

The following table gives the units that were run again on the merged RTL by ``make pnr-unit UNIT=<unit>`` and ``make equiv-unit UNIT=<unit>``. The other units were not run again, and their figures in sections 4.5 and 5 are for the RTL before the merge.

==========  ===========  ===========  ======  ====  ========  ========  ========  ========  ========  ==============
Unit        Cells,       Cells,       Routed  DRC   Setup WC  Hold WC   Setup BC  Hold BC   Run time  Equivalence
            synthesis    layout       nets          (ps)      (ps)      (ps)      (ps)      (s)
==========  ===========  ===========  ======  ====  ========  ========  ========  ========  ========  ==============
link_ctrl   536          1,128        1,247   0     +785.6    +54.2     +844.4    +19.9     82        Equivalent
regs        13,182       21,856       22,896  0     +662.0    +61.5     +832.3    +16.4     127       Equivalent
msg         69           108          124     0     +1404.3   +58.5     +1610.8   +13.5     68        Equivalent
tlp_check   30,473       50,740       52,562  0     +711.8    +64.9     +1272.7   +15.3     139       Equivalent
==========  ===========  ===========  ======  ====  ========  ========  ========  ========  ========  ==============

Each passes ``make pnr-check``. The netlist simulation of section 6 and the layouts of the other units were not run again on the merged RTL.

4.7 Macro Units With the Pin Access Settings
--------------------------------------------

Replay was used to find the settings of section 4.1, because it is the smallest unit with both macros. Each run below is ``make pnr-layout UNIT=replay`` and ``make pnr-check UNIT=replay`` (the first also ran ``make synth-unit``), on four cores with the machine loaded at 25 to 37 jobs. The first two runs laid out the netlist of the commit "Share one event spreader between link control and the transmit queue for their FCPE events", the others that of the retimed RTL of "Select the early completion check's close reservation a cycle later from the pass flops" (``make pnr-unit UNIT=replay``). The following table gives the router violations left at the end of each run.

===  ==================================================================  ===========  ==================================================
Run  Settings, in the order added                                        Violations   Where
===  ==================================================================  ===========  ==================================================
1    Macros moved onto the tracks of their pins                          922          At the pin edges of all eight register files, in
                                                                         (iteration   the sixth iteration, when the run was stopped
                                                                         6)
2    M5 blocked over the pin strips ("Move macros onto the tracks of     20           Read clock pins of the register files
     their pins and block the layer above their pin edges")
3    Clock rule on the upper half of the tree                            22           Read clock pins of all eight register files
4    M4 blocked behind the pins ("Block M4 behind the macro pins and     22           The same
     keep the clock rule to the upper half of the tree")
5    M5 block reaching 0.2 um out of the macro ("Reach the M5 block      22           The same
     0.2 um out of the macro pin edges so no pin stub falls under the
     minimum area")
6    Clock nets allowed on M2 and M3, vias inside M4 pins                22           The same
     (``MIN_CLK_ROUTING_LAYER``, ``VIA_IN_PIN_*``), not kept
===  ==================================================================  ===========  ==================================================

Run 2 brought the faults of the signal pins to zero. The 20 to 22 left are on the clock leaf nets at the read clock pin (``rclk``) of every register file, the pin whose edge lies 24 nm from a supply rail of the macro. The clock wire there runs 35 nm to 73 nm into the macro, past the 24 nm pin (35 nm is the M4 enclosure of a V4 via at the pin centre), and meets the rail (corner, end-of-line and plain spacing) and the macro obstruction. No signal pin does this. Neither the blocks of runs 4 and 5 nor the settings of run 6 moved it, and the router reports 71 vias standing out of their pins in run 6 although they were asked to stay inside. The cause within the router is not known, and the remaining options are a clock pin that the router can reach from outside the macro (a change of the platform's view) or a repair of the routed clock wires at these pins. Run 6 is not kept in ``syn/config.mk``, because it changed nothing.

The following table gives the figures of runs 2 and 6 from ``make pnr-check UNIT=replay``, which fails on the violations alone in both.

==============================  =======================  =======================
Figure                          Run 2                    Run 6
==============================  =======================  =======================
Die                             223.72 um x 223.72 um    223.55 um x 223.55 um
Cells, layout                   60,968                   62,012
Macros                          12                       12
Routed nets                     63,239, none unrouted    64,283, none unrouted
Router violations               20                       22
Setup, WC and BC                +529.7 ps, +1174.0 ps    +618.7 ps, +1203.2 ps
Hold, WC and BC                 +29.8 ps, +15.3 ps       +21.1 ps, +1.1 ps
Run time                        707 s                    about 15 minutes
==============================  =======================  =======================

Two more units were run by ``make pnr-unit UNIT=<unit>`` on the same RTL. The following table gives them. The transmit queues ran with the settings of run 5, which are those of ``syn/config.mk``, and the receive buffers with those of run 4.

==========  ===========  ======  ===============  ==============================================  ========  ========
Unit        Cells,       Macros  Router           State                                           Setup WC  Hold WC
            synthesis            violations                                                       (ps)      (ps)
                                 (before)
==========  ===========  ======  ===============  ==============================================  ========  ========
tx_queue    43,698       50      150 (3,862)      Routed, every violation on a clock leaf at a    +577.7    +26.9
                                                  read clock pin. BC: +745.3 ps setup, +15.1 ps
                                                  hold. 80,308 cells after layout
rx_buf      271,635      120     2,201 at         Stopped in detailed routing when the revision   not read  not read
                                 iteration 4      was closed
                                 (9,364)
==========  ===========  ======  ===============  ==============================================  ========  ========

Both fail ``make pnr-check``. The transmit data link, inbound bridge and outbound tracker were not run with these settings in the time available. Section 7 lists them.

5 Equivalence
=============

Each routed netlist is proved equal to the RTL of its unit, at the same full size it was laid out at, by ``make equiv-unit UNIT=<unit>`` (``make equiv`` for all). The reference is the RTL as written by synthesis in the same ``make synth-unit`` run that gave the netlist, with the RAM macros as black boxes compared at their pins. The inner stages of that synthesis run guide the proof. The routed netlist holds the cells that placement, the clock tree and hold repair added. Only exit code 0 of the checker counts as a pass. A difference, a run out of time (``EQ_WALL``, 3600 s) or a refused input fails the target.

The proof compares the outputs and the next state of the netlist against the reference, with registers free to be merged or moved, from any power-up state of the netlist that the reference can also take. Where the reference reads past the end of an array or leaves a constant open (an ``x`` in its findings), the netlist may take any value there. That applies to the units marked in the table below. The clock-crossing and glitch guards of the checker are not a sign-off, but the design has one clock.

A deliberately altered copy of the link control netlist, with one AND2 cell changed to an OR2, was reported not equivalent (exit code 1), so the check can fail.

The following table gives the result of each unit that has a routed netlist, by ``make equiv-unit UNIT=<unit>`` on the netlists of section 4.5. Replay, the transmit queue and the receive buffers are included because their router finished and wrote the netlist, although the layout has the faults of section 4.5. The macros are not counted among the cells.

==========  ============  ===================================  ====================  ========
Unit        Cells,        Reference x may take any value       Result                Run time
            netlist                                                                  (s)
==========  ============  ===================================  ====================  ========
link_ctrl   1,030         No                                   Equivalent, exit 0    7
dl_rx       81,345        Yes, a read past an array end        Equivalent, exit 0    559
tlp_check   50,191        No                                   Equivalent, exit 0    198
msg         108           No                                   Equivalent, exit 0    7
regs        20,838        Yes, two ``parallel_case`` choices   Equivalent, exit 0    47
replay      62,986        No                                   Equivalent, exit 0    204
tx_queue    79,286        No                                   Equivalent, exit 0    41
rx_buf      334,520       Yes, an array read and a constant    Equivalent, exit 0    249
==========  ============  ===================================  ====================  ========

The routed netlist of replay run 6 (section 4.7), on the RTL of the commit "Select the early completion check's close reservation a cycle later from the pass flops", was checked again by ``make equiv-unit UNIT=replay``. The following table gives the result. The layout still has the 22 router faults of section 4.7, which do not touch the netlist.

==========  ============  ===================================  ====================  ========
Unit        Cells,        Reference x may take any value       Result                Run time
            netlist                                                                  (s)
==========  ============  ===================================  ====================  ========
replay      62,012        No                                   Equivalent, exit 0    165
==========  ============  ===================================  ====================  ========

6 Netlist Simulation
====================

The whole netlist of ``make synth`` is simulated with the platform's ASAP7 RVT cell models and the RAM macro models of ``syn/gls/frp_macro_models.v``. Three runs are made, each a simulation of its own. The four-state runs start from unknown values, and the compiled run has no unknown values but builds and runs in minutes. ``make gls`` runs all three in turn, and each can be run alone. The following table gives the runs.

============================  ===========================  ==========================================
Target                        Simulation                   Test
============================  ===========================  ==========================================
``make gls-reset``            Four states, event-driven    ``test_gls_reset.reset_outputs_known``
``make gls-traffic``          Two states, compiled         ``test_gls_traffic.traffic_one_each_way``
``make gls-traffic-4state``   Four states, event-driven    ``test_gls_traffic.traffic_one_each_way``
============================  ===========================  ==========================================

In the four-state runs every register and RAM word starts unknown. The reset test requires the 24 control outputs of the top (valid, ready, frame and level outputs) to be unknown before the power-on reset falls, which shows that the run starts from unknown values, and 0 or 1 in each of the 32 cycles after reset. Data, address and response fields are not included, because they are only read under their valid.

In the compiled run every register and RAM word starts at a random value. The traffic test brings the link up with the partner model, then makes one 256-byte outbound AXI write and a read of the same bytes, and one 256-byte inbound memory write and an inbound read of the same bytes. The reference model checks the write and read TLPs at the partner (``check_mem_write_tlps``, ``check_mem_read_tlps``, ``check_read_tlp``), the bytes of the inbound write on AXI (``InboundWriteOrder``) and the completions of the inbound read (``check_completions``), against the bytes that the model expects the inbound write to leave in memory. The outbound read must return the written bytes, and the partner, the link and the DL_Up checks of the testbench must report no fault. In four states the testbench also reports every unknown control value it reads. A copy of the test whose expected completion data had one bit changed failed on the data (run with link control in gates), so the check can fail.

6.1 Whole Netlist
-----------------

The runs took the netlist of ``make synth`` on the commit "Add the Max_Payload_Size setting to the package and CTRL, and the outbound payload limit from link control to the tracker and bridge", with 804,741 cells and 229 macros in a 117 MB file. Each ran under ``nice -n 10`` with its address space limited to 14 GiB. The following table gives the results of one ``make gls``, which took 11.7 minutes and passed.

==============================  ==============================  ==============================  ==============================
Figure                          ``make gls-reset``              ``make gls-traffic``            ``make gls-traffic-4state``
==============================  ==============================  ==============================  ==============================
Result                          Pass                            Pass                            Pass
Control outputs at start        All 24 unknown                  Not checked (two states)        Not checked
Control outputs after reset     All 24 known in all 32 cycles   Not checked (two states)        Not checked
Simulated                       118 ns (43 cycles)              974 ns (351 cycles)             974 ns (351 cycles)
Compile                         Within the run                  161 s, peak 6.4 GB              Within the run
Run                             128 s wall, peak 7.0 GB         8 s wall, 0.1 GB                390 s wall, peak 7.1 GB
==============================  ==============================  ==============================  ==============================

The same runs had been made before on the same netlist, alone and in an earlier ``make gls`` of the first two, and passed each time. The reset run took 212 s and 163 s, the compile of the traffic test 182 s and 184 s, and the traffic test in four states 385 s. DL_Up rose at cycle 47 in every traffic run. A first four-state traffic run was stopped at 279 ns, after the outbound write and read had passed their checks, because the shared machine was running out of memory.

A copy of the netlist with one data register of the transmit LCRC stage held at a constant (``u_lcrc.s2_data_q[200]``, a deliberate test fault) was built and run by ``make gls-traffic``. The test failed on the testbench's cycle watchdog (40,000 cycles), because the outbound read never completed. This shows that the compiled program simulates the netlist given and that the test catches a fault in it.

The compile of the first attempt stopped after 220 s at 7.0 GB, because the compiled design could not be written within the 14 GiB limit. In that attempt every net of the netlist was made visible to cocotb, as cocotb's own Verilator build does, and the compiler had fallen back to a slower program that needs more address space. A 175,000-cell piece failed the same way with the limit cut to 4.6 GB and built with 7 GB. Only the top ports are now made visible (``syn/gls/frp_gls_public.vlt``), which cuts the compile's memory by about 7 %, and the second attempt built the faster program within the limit.

6.2 Pieces Before the Whole Netlist
-----------------------------------

The flow was first run with units synthesized alone by ``make synth-unit`` in place of their RTL inside the RTL top (``GLS_GATES`` with ``GLS_UNIT_NETLIST=build/syn/%/frp_%.v``). The compiled pieces were built with every net public, before the change of section 6.1. The following table gives these runs, which all passed.

===============================================  ==========  ==========================  ==========================
Units in gates                                   Cells       ``make gls-reset``          ``make gls-traffic``
===============================================  ==========  ==========================  ==========================
Link control, receive data link                  58,636      14 s, 1.0 GB                Compile 10 s, 0.7 GB,
                                                                                         run 4 s
Link control, receive data link, replay,         175,372     43 s, 2.1 GB                Compile 27 s, 1.5 GB,
transmit queues, TLP checks                                                              run 11 s
===============================================  ==========  ==========================  ==========================

The routed netlists of the units were not run in this round.

7 Not Run
=========

The following were not run, or not run to the end, and no figure above stands for them:

- Layout of the whole design, which is far past what the flow takes in one run
- Layout with the pin access settings of section 4.1 of the transmit data link and inbound bridge, which keep the router faults of section 4.5
- Layout of the outbound tracker (about 221,000 cells, 28 macros), which was never laid out
- The end of the layout of the receive buffers (section 4.7), stopped in detailed routing
- ``make pnr`` and ``make equiv`` as single runs. Every unit was run by the unit targets they call
- Equivalence of the units without a routed netlist on this RTL (all but replay)
- Netlist simulation with the routed netlists of the units, and of any netlist after layout
- Netlist simulation with delays. Every run is functional, with the timing of the cell models off
- Traffic on the whole netlist beyond the one write and read each way of section 6, and other seeds
- A second ``make synth`` after the sixth run, because the paths that still fail are in the outbound tracker, whose RTL was not changed here
- Any synthesis, layout or equivalence after the merge of main that brought the discard counts (commit "Merge branch 'main' into wip-impl"). Lint passes on the merged RTL
- Timing at the fast corner before layout, since synthesis times one corner
- Recovery and removal timing of the reset tree, which no report of the layout lists apart
