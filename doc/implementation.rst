==================================
frp_root_port Implementation
==================================

1 Design
========

The root port is synthesized for ASAP7 at the slow corner against one clock of 2.778 ns (360 MHz). Synthesis reads the same file lists as simulation, with the macro define set, so the RAM wrappers map to the platform's SRAM and register-file macros. The whole design is built with each of the eleven units and the reset synchronizer kept as its own module, so that cells, area and paths can be given per unit. Each unit can also be built alone from its own file list and the common files, which is how the unit figures below were measured while the RTL is still changing.

Every netlist is timed at the slow corner as it is written. Synthesis builds its own fan-out trees rather than leaving them to placement, so the netlist timing does not depend on a later repair step. Placement and routing of the whole design is not part of these targets.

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
False path                     from ``rst_ni``
=============================  ==========================================================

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

The layout settings are in ``syn/config.mk``, which takes the unit by ``FRP_UNIT`` and the netlist of ``make synth-unit``, and runs the slow and fast corners. Link control was placed and routed by ``make pnr-unit UNIT=link_ctrl`` in under a minute. The following table gives the result.

==============================  ===================================
Figure                          Value
==============================  ===================================
Die                             70 um x 70 um, sized for 2,577 pins
Routed nets                     All, 0 router DRC violations
Setup slack, slow corner        +902 ps
Hold slack, slow corner         -87 ps (input ``cfg_i`` to ``resend_q``)
Hold slack, fast corner         -1.8 ps (``link_up_q`` to ``link_up_prev_q``)
Hold violations                 4
==============================  ===================================

Hold is not met. The 50 ps clock uncertainty applies to hold as well as setup, and the 20 ps minimum input delay is shorter than the clock tree's latency. Hold repair in the flow left these four endpoints.

5 Not Run
=========

The following were not run, and no figure above stands for them:

- Placement and routing of any unit other than link control, and of the whole design
- The equivalence check of the synthesized and routed netlists against the RTL
- Simulation of a synthesized netlist, from unknown state or with a top-level test
- Timing at the fast corner before layout, since synthesis times one corner
- Recovery timing of the reset tree
