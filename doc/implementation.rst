==================================
frp_root_port Implementation
==================================

1 Design
========

The root port is synthesized for ASAP7 at the slow corner against one clock of 2.778 ns (360 MHz). Synthesis reads the same file lists as simulation, with the macro define set, so the RAM wrappers map to the platform's SRAM and register-file macros. The whole design is built with each of the eleven units and the reset synchronizer kept as its own module, so that cells, area and paths can be given per unit. Each unit can also be built alone from its own file list and the common files, and each unit layout starts from such a run.

Every netlist is timed at the slow corner as it is written. Synthesis builds its own fan-out trees rather than leaving them to placement, so the netlist timing does not depend on a later repair step. Each unit is then placed and routed alone at the slow and fast corners (section 4), the receive buffers at the reduced sizes of section 4.3, and its routed netlist is proved equal to its RTL (section 5). The whole design is too large to lay out in one run. The netlist of the whole design is simulated with top-level tests (section 6).

1.1 Libraries and Corner
------------------------

The following table lists the libraries read by synthesis. The standard cells come first because the first library sets the units (ps, fF). The macro libraries are in ns and pF.

==========================  ===================================================================
Item                        Setting
==========================  ===================================================================
Standard cells              ASAP7 7.5-track RVT, NLDM, SS corner: AO, INVBUF, OA, SEQ, SIMPLE
Corner                      Slow (SS, 0.63 V, 100 C)
Macros                      ``fakeram7_256x256``, ``fakeregfile_64x64``
Cells not used              ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*``, ``ICG*``
Define                      ``FRP_ASAP7_MACROS``
Registers                   Stored in their source polarity, for the equivalence check
Combinational loops         Refused, the run stops
==========================  ===================================================================

The library list, the cell exclusions and the unit list are kept in ``syn/asap7.mk``.

1.2 Constraints
---------------

The following table gives the constraints of ``syn/frp_root_port.sdc``. The same file constrains the whole design and each unit.

====================================  ============================================================
Constraint                            Value
====================================  ============================================================
Clock ``clk`` on ``clk_i``            2778 ps
Clock uncertainty                     50 ps, for setup and for hold
Port clock ``clk_io``                 Virtual, 2778 ps, source latency 150 ps
Input delay, data and unit reset      max 917 ps (a third of the period), min 20 ps, on ``clk_io``
Output delay                          max 917 ps, min 20 ps, on ``clk_io``
Latency of ``clk`` before the tree    150 ps, ideal
False path                            from ``rst_ni``, in the whole design only
====================================  ============================================================

Every port delay counts from the edge at ``clk_i``. The registers outside the block that launch its inputs and capture its outputs are taken to see that edge 150 ps later, and the virtual clock ``clk_io`` carries this as a source latency, because the timer drops a network latency of a virtual clock once the tree is built. Until then ``clk`` has the same 150 ps as an ideal latency, so synthesis and placement see the plain budgets. After the tree is built each register sees its own propagated latency. A tree longer than 150 ps therefore tightens input hold and output setup by the difference, and a shorter one tightens output hold. The Interface Specification (section 2.9) gives these figures to the integrator.

In the whole design ``rst_ni`` enters only the reset synchronizer and is not timed. In a unit ``rst_ni`` is the synchronized reset, which the whole design drives from a register of the synchronizer. It keeps the delays of every input port, and its release is timed by the recovery and removal checks of the unit's registers. The constraints tell the two cases apart by the synchronizer instance ``u_rst_sync``. Synthesis leaves the reset net unbuffered, so the reset tree is built and met in layout, and the layout check fails on negative recovery or removal slack at either corner (section 4.4).

A unit built alone sees a third of the period outside each of its ports, also on ports that another unit drives straight from a register. Paths that start at such a port (``cfg_i`` is the common case) can fail in the unit run and pass in the whole design. Section 3 marks them.

1.3 RAM Macros
--------------

The following table gives the mapping of the RAM wrappers. ``frp_ram_sp`` takes 256-deep arrays in 256-bit tiles. ``frp_ram_1r1w`` takes arrays whose depth is a multiple of 64, in 64-bit columns and 64-word rows. With more than one row, the read address selects the row's write and read enables, and a register of the read row selects the read data a cycle later.

======================  ==================  =========  ==================================
Wrapper                 Macro               Instances  Units
======================  ==================  =========  ==================================
``frp_ram_sp``          fakeram7_256x256    4          replay
``frp_ram_1r1w``        fakeregfile_64x64   638        dl_tx 34, replay 16, tx_queue 132,
                                                       rx_buf 304, ob_tracker 144,
                                                       ib_bridge 8
======================  ==================  =========  ==================================

The counts are those of ``make synth``, at full size. The reduced build of the receive buffers, which is the one laid out (section 4.3), has 240 register files. The 642 macros of the whole design take 157,316 um2 by the areas of their Liberty files (2,751.9 um2 for the SRAM, 229.3 um2 for the register file).

The 64-word register file is used because its M4 supply rails begin 72 nm behind its pins. The 128-word register file of the platform (``fakeregfile_128x64``) has one address bit more and the same timing in its Liberty file, but its rails begin 24 nm behind the pins, and no unit with it passed the layout check (section 4.8).

The following table gives the parameters of ``frp_ram_1r1w`` that decide the mapping and the write timing.

===============  =========  ===================================================================
Parameter        Default    Meaning
===============  =========  ===================================================================
``WIDTH``        64         Word width, in 64-bit columns of tiles
``DEPTH``        128        Words, a multiple of 64 with the macros
``WRITE_STAGE``  0          1 writes the array a cycle after the write port, from registers of
                            each row of tiles, and bypasses reads of the staged address
===============  =========  ===================================================================

With ``WRITE_STAGE`` set, each row of tiles loads its own write enable, address and data registers on a write to that row, and the tiles are written from them a cycle later. A register of the last write and its address is compared with the read address, and a read of that address returns the staged data, so the wrapper's ports behave as without the stage. A port model in simulation (``a_ram_1r1w_stage_rdata``) writes an array at the port and checks every read against it. Replay's TLP index uses the stage, since its write data is a sum that otherwise drove the write data pins of all 16 index tiles from one cell.

Every write data, write enable, write address and read address pin of a macro is driven by a register, by a buffer or inverter tree, or by a logic cell that synthesis has sized for the load. Synthesis builds these trees itself (Team tools, section 2), and the synthesis step fails if a logic cell of the smallest drive reaches more than four macros. Each run lists every macro input net with its driver, load and pins in ``macro_inputs.txt``.

1.4 Reported Figures
--------------------

Two setup slacks are given for each netlist because they answer different questions. The netlist slack is the static timing of the netlist as written, with an ideal clock and wire loads estimated from fan-out and design area. The layout slack is the estimate of synthesis after a rough placement, with the clock tree and port buffers counted and heavy nets repaired. A path that was slow in the first and not in the second was usually one cell driving too much load, such as an adder output on the write pins of several macros, which placement repair would buffer. Synthesis now builds the trees into register and macro data pins itself, so such a net is buffered or sized in the netlist. Status follows the netlist slack, because that is the figure the netlist holds without repair.

The levels of a path are the cells after the launching register or port, as the summary of each run counts them. Buffers and inverters of the fan-out trees count as levels.

Every run also checks the netlist for latches, for cells that no library defines and for combinational loops. A run that cannot read a report it needs ends with an error. After each run the synthesis step fails if the netlist slack is negative or any endpoint fails, if the tool relaxed the clock because a path was out of reach, if a macro input net breaks the rule of section 1.3, or if a register copy of section 1.5 was merged. ``make synth-unit UNIT=link_ctrl`` passes the slack check with +433.6 ps, and a copy of its run folder outside the repository, given a slack of -8.8 ps and one failing endpoint, fails it. A copy with the slack line missing, or with a failing endpoint count that ``failing.txt`` does not match, cannot be checked, which also fails the step.

1.5 Logic Depth
---------------

Small RTL changes have moved the netlist slack of the whole design by up to 314 ps between runs, on paths the change did not touch (section 2.7). The design is therefore held to a depth rather than to the figures of one run. Every register-to-register path, also one that crosses units, should have about 30 levels or fewer and keep margin at the slow corner, so that the next change does not push another path over. A path above that is split at a register or restructured so that the late signals only select among values worked out from flops, with the cycle behaviour at the unit's ports unchanged. Where a register replaces a value that was computed before, an assertion checks that the two are equal. The clock, its uncertainty, the port budgets and the reset exception of section 1.2 stay as they are.

Synthesis joins registers that hold the same value from reset on. A copy written in the RTL to share out a heavy fan-out is therefore declared with the ``keep`` attribute and listed in ``syn/register_copies.txt``, and the synthesis step fails if any bit of a listed register is merged or if a register (``*_q``) with the attribute is missing from the list. The following table gives the listed registers, all of the outbound tracker.

=============================  ==============================================================
Register                       Purpose
=============================  ==============================================================
``u_wr_req.open_q``            Open-TLP flag for the control terms
``u_wr_req.open_seg_q``        Copy for the segment start vector
``u_wr_req.open_from_q``       Copy for the DWs from the segment start
``u_wr_req.open_stop_q``       Copy for the segment stop terms
``u_wr_req.open_hdr_q``        Copy for the header selects
``u_wr_req.seg_page_q``        Write page, kept beside the open TLP's page
``u_rdata.contain_q``          Containment flag for the choice of a held read
``u_rdata.contain_busy_q``     Copy for the busy IDs
``tick_q``                     Coarse tick, loaded into each request
``tick_scan_q``                Copy of the tick for the table scan
``u_table.scan_tick_q``        Tick of the entry under the scan, read a cycle ahead
=============================  ==============================================================

A sum that a late select should only choose between is kept as a net the same way. Synthesis otherwise folds the select into the carry of one adder, as it did with replay's unacknowledged count.

2 Results
=========

The runs of sections 2 to 10 are those of earlier commits, and each layout among them was judged by the layout check of its own commit. Section 11 gives the current runs.

2.1 Whole Design
----------------

The whole design was synthesized by ``make synth`` on the commit "Add the Max_Payload_Size setting to the package and CTRL, and the outbound payload limit from link control to the tracker and bridge", the RTL at the start of this revision. The following table gives the figures.

=============================  =================================
Figure                         Value
=============================  =================================
Cells                          804,741
Registers                      145,841
Area, cells and macros         188,039 um2
Macros                         229
Netlist slack (WNS)            -98.8 ps
Total negative slack           -5,736.2 ps
Failing endpoints              141
Layout slack                   +31.7 ps
Latches                        0
Cells without a library cell   0
Combinational loops            0
Run time, 3 threads            about 18 minutes on the loaded machine
=============================  =================================

The failing endpoints are in the outbound tracker and the receive buffers. The tracker's read address decode (``u_rd_req.u_decode.high_q``) reaches the ring credit (``u_ring.credit_q``) through 53 levels at -98.8 ps. The early completion check of the receive buffers reaches its header log (``u_cpl_check.log_hdr_q``) from its record write flags (``wr_valid_q``) through 47 levels at -49.6 ps, and the owed DWs (``wr_dws_q``) and granules (``wr_gran_q``) of the same records at -46.2 ps and -23.6 ps. Neither unit's RTL was changed by this document's retiming, and their designers change both in this revision. 360 MHz is therefore not met by synthesis in this run, and the miss is listed among the known issues.

The following table gives cells and area of each kept module in the same run. The area of each module includes its macros.

=================  =========  ==============
Module             Cells      Area (um2)
=================  =========  ==============
frp_link_ctrl      535        81.8
frp_dl_rx          58,915     8,367.4
frp_dl_tx          59,681     13,160.7
frp_replay         42,327     19,132.7
frp_tx_queue       44,698     20,392.7
frp_tlp_check      32,173     4,677.5
frp_rx_buf         266,936    69,540.0
frp_ob_tracker     223,673    40,899.0
frp_ib_bridge      61,455     9,586.9
frp_msg            57         6.7
frp_regs           14,173     2,183.7
frp_rst_sync       4          0.9
Top-level glue     114        8.9
=================  =========  ==============

2.2 Runs With the Retimed Units
-------------------------------

The design was synthesized again by ``make synth`` with the retimed data link units and transmit queues of section 3.2, while the other units were still those of section 2.1. The first run is on the RTL of the commit "Decide the packer's TLP take for each source, so each ready reads only its own source's limits". The receive sequence check and the transmit queue's payload counts were changed after it, because they still had 35 and 33 levels there, and the second run is on the commit "Keep the receive sequence check's accept count one-hot, and select the transmit payload counts from precomputed sums". The credit gate register of section 3.2 came after both runs. The following table gives them.

=============================  ==========================  ==========================
Figure                         First run                   Second run
=============================  ==========================  ==========================
Cells                          810,862                     811,256
Registers                      146,476                     146,476
Area, cells and macros         188,476 um2                 188,446 um2
Netlist slack (WNS)            +6.7 ps                     -76.2 ps
Total negative slack           0 ps                        -9,143.4 ps
Failing endpoints              0                           143
Layout slack                   +13.9 ps                    +32.0 ps
Worst path                     Early completion check,     Early completion check,
                               ``wr_valid_q`` to           ``wr_valid_q`` to
                               ``wr_dws_q``, 46 levels     ``log_hdr_q``, 49 levels
Run time, 3 threads            about 32 minutes            about 29 minutes
=============================  ==========================  ==========================

The first run meets 360 MHz at the slow corner, although the outbound tracker and the receive buffers were not changed from section 2.1. Their worst paths moved from -98.8 ps to +78 ps (55 levels) and from -49.6 ps to +6.7 ps (46 levels). The second run misses 360 MHz by -76.2 ps at 143 endpoints, all in the early completion check of the receive buffers, whose RTL is the same in all three runs. This is the spread of section 1.5 and no fix, so 360 MHz is not met by synthesis in this revision, and the early completion check (49 levels) and the tracker (34 to 55 levels) remain above the depth of section 1.5.

The following table gives the worst path ending in each retimed module, and in link control and messages, in both runs.

==========  ===  ======  ==========  ============================================================
Module      Run  Levels  Slack (ps)  Worst path
==========  ===  ======  ==========  ============================================================
dl_rx       1    35      +360.2      ``u_seq.next_seq_q`` to ``u_seq.next_seq_q``
dl_rx       2    23      +615        ``u_align.held_q`` to ``u_align.open_hdr_q``
dl_tx       1    29      +239.6      ``u_replay/active_q`` to ``u_pack.ring_q``
dl_tx       2    18      +413        ``u_lcrc.s1_sop_q`` to ``u_lcrc.s2_data_q``
replay      1    23      +508        ``active_q`` to ``u_store.pend_q``
replay      2    29      +452        ``active_q`` to ``unacked_q``
tx_queue    1    33      +191.4      ``g_credit[0].u_credit.data_used_q`` to ``cpl_payloads_q``
tx_queue    2    12      +363        ``u_p_data.inflight_q`` to ``u_p_data.ram_count_q``
link_ctrl   1    29      +725        ``u_dl_tx/u_pack.wr_q`` to ``resend_q``
link_ctrl   2    30      +496        ``u_dl_tx/u_pack.wr_q`` to ``resend_q``
msg         1    7       +2219       ``u_regs/u_ctm.clear_q`` to ``intx_q``
msg         2    6       +2192       ``u_regs/u_ctm.clear_q`` to ``intx_q``
==========  ===  ======  ==========  ============================================================

In the second run every path that the report lists for these modules has 30 levels or fewer and at least +363 ps. The path from replay's output valid to link control's ``resend_q``, 36 levels in section 2.1, now starts at the packer's write pointer.

2.3 Runs on the Merged RTL
--------------------------

The design was synthesized twice by ``make synth`` (4 threads, about 16 minutes each) on RTL that holds every change of this revision: the retimed tracker, receive buffers, bridge and data link units, the payload limit, and the 1R1W wrapper on the 64-word register file (section 1.3). The first run is on the commit "Lower the completion and posted credit cases of the InitFC minimum tests to 7 data credits, since 16 are legal for a 256-byte partner". The second is on the commit "Bring the known issues and the README to the measured figures of this revision", whose RTL differs only by a compare that gives an aged stamp to a non-posted request that leaves the receive buffers 1,280 or more behind the posted count (Receive Buffers, section 5.1). The following table gives both.

=============================  ==========================  ==========================
Figure                         First run                   Second run
=============================  ==========================  ==========================
Cells                          847,730                     853,544
Registers                      146,911                     146,911
Area, cells and macros         235,060 um2                 235,550 um2
Macros                         454 (4 SRAM, 450 register   454
                               files)
Netlist slack (WNS)            -766.0 ps                   -545.6 ps
Total negative slack           -22,871.7 ps                -43,616.1 ps
Failing endpoints              45                          258
Layout slack                   +1.4 ps                     +1.0 ps
Latches, unmapped cells,       0, 0, 0                     0, 0, 0
loops
=============================  ==========================  ==========================

The worst path of both runs is in replay. The write data of the TLP index (``u_index``), a sum formed from the store's write pointer (``u_store.write_ptr_q``), is driven by one full-adder cell of the weakest drive to the write data pins of all 16 register files of the index, 87 fF, with no buffer. That one net takes about 2,700 ps, so the path misses although it has 7 or 8 levels. The 64-word register file doubles the rows of the index and so the fan-out of that net. Placement repair buffers it, which the layout slack and the routed replay layout (section 4.7, +524.8 ps at WC) show. The other failing paths move between the runs, as section 1.5 describes. In the first run they are the early completion check of the receive buffers (``u_cpl_check.wr_dws_q`` to ``wr_dws_q``, 35 levels, -48.9 ps), and in the second the ring of the outbound tracker (``u_ring.rel_slot_q`` to ``u_ring.consumed_q``, 23 levels, -178 ps, and ``u_rdata.lane_q`` to ``u_ring.consumed_q``, 33 levels, -164 ps), while the receive buffers meet with +33 ps. 360 MHz is therefore not met by synthesis on the merged RTL, and the miss is listed among the known issues with the best figure of this revision, +6.7 ps in the first run of section 2.2. Section 2.6 gives the runs after the replay index, replay count and register decode fixes.

The following table gives the worst path ending in each kept module in the second run.

==========  ======  ==========  ==================================================================
Module      Levels  Slack (ps)  Worst path
==========  ======  ==========  ==================================================================
replay      7       -545.6      ``u_store.write_ptr_q`` to ``u_index`` register file write data
ob_tracker  23      -178        ``u_ring.rel_slot_q`` to ``u_ring.consumed_q``
rx_buf      35      +33         ``release_q`` to a completion ring register file write enable
regs        15      +140        ``apb_paddr`` to ``cfg_q``
dl_tx       17      +331        ``u_lcrc.s1_sop_q`` to ``u_lcrc.s2_data_q``
ib_bridge   28      +423        ``u_rx_buf/u_npq.rd_ptr_q`` to ``u_rd.a_stamp_q``
tx_queue    20      +459        ``u_ob_tracker/u_wr_req.u_np_out.count_q`` to a head register
tlp_check   23      +553        ``u_ecrc.state_q`` to ``log_hdr_q``
dl_rx       32      +615        ``u_seq.next_seq_q`` to ``u_seq.ack_timer_q``
link_ctrl   29      +793        ``u_dl_tx/u_pack.wr_q`` to ``resend_q``
msg         6       +2,215      ``u_regs/u_ctm.clear_q`` to ``intx_q``
==========  ======  ==========  ==================================================================

2.4 Earlier Runs
----------------

Six earlier runs by ``make synth`` missed 360 MHz, each on other paths. The following table gives them in order. The third run gave the netlist of section 6. The fifth was repeated on the same RTL and gave the same figures to the picosecond, so a run is repeatable on one RTL and the spread comes from small RTL changes.

===  =========  ==============  ========  ============================================
Run  Cells      Netlist slack   Failing   Worst path
                (ps)            ends
===  =========  ==============  ========  ============================================
1    758,989    -415            115       Outbound tracker, chunk end add in the push
2    762,703    -43.6           3         Outbound tracker, write beat address, 56 levels
3    762,374    -114.0          4         Receive buffers, read path output count, 26 levels
4    798,225    -144.3          54        Early completion check, stray count, 41 levels
5    800,615    -272.2          106       Replay, store sequence to read descriptor, 28 levels
6    798,019    -87.7           47        Outbound tracker, write position to byte enables, 35 levels
===  =========  ==============  ========  ============================================

2.5 Units
---------

The data link units, the transmit queues and messages were each built alone by ``make synth-unit UNIT=<unit>`` on the RTL of section 2.1 and again after the retiming of section 3.2. The following table gives both. The other six units were not built alone in this revision, because their designers change them in it.

==========  ========  ===========  ==========  ===========  ===========  ========
Unit        Cells     Area (um2)   Registers   Netlist      Layout       Failing
                                               slack (ps)   slack (ps)   ends
==========  ========  ===========  ==========  ===========  ===========  ========
dl_rx       58,029    8,280.4      9,181       +162.6       +320.5       0
  after     58,028    8,280.4      9,181       +669.6       +493.7       0
dl_tx       60,340    13,187.6     8,768       +128.9       +63.6        0
  after     59,892    13,160.6     8,773       +80.5        +33.0        0
replay      42,228    19,104.8     7,463       +201.0       +2.6         0
  after     42,257    19,126.2     7,487       +137.7       +167.4       0
tx_queue    43,956    20,428.6     11,320      +57.4        +4.8         0
  after     45,160    20,663.6     11,931      +141.1       +45.8        0
msg         69        7.7          8           +1435.8      +1430.5      0
==========  ========  ===========  ==========  ===========  ===========  ========

No unit holds a latch, a loop or a cell without a library cell. The worst netlist slack of replay, the transmit data link and the transmit queues now starts at an input port, which a unit run budgets at a third of the period although a flop of the neighbouring unit drives it in the whole design (section 3.3). The transmit queues gained 611 registers for the three header queue heads. Messages were not changed.

2.6 Runs With Staged Macro Inputs
---------------------------------

The whole design was synthesized five times by ``make synth`` (3 threads, 12 to 17 minutes each) after the replay index write was staged (section 1.3) and synthesis was set to build the trees into register and macro data pins. Each run was checked by the synthesis step's own check, which the tool notes in ``tools/`` describe. The runs are on these commits:

1. "Stage the write of the 1R1W RAM wrapper per row of tiles as an option, and use it for replay's TLP index"
2. "Keep replay's unacknowledged count sums as nets so the late store select stays a select"
3. "Decode register writes from the address taken in the APB setup phase"
4. "Decode the error registers' writes from the setup-phase address as well"
5. "Let the error counter clear select between the saturated sum and the new errors"

The following table gives the five runs.

=============================  ==========  ==========  ==========  ==========  ==========
Figure                         1           2           3           4           5
=============================  ==========  ==========  ==========  ==========  ==========
Cells                          847,097     846,349     848,542     848,374     849,626
Area, cells and macros (um2)   234,859.8   234,783.7   235,082.0   235,095.2   235,158.3
Netlist slack (WNS, ps)        -11.3       -106.7      -184.5      -24.6       +19.2
Total negative slack (ps)      -11.3       -4,720.3    -6,819.5    -98.0       0.0
Failing endpoints              1           122         96          25          0
Layout slack (ps)              +25.8       +16.6       +0.4        +15.0       +7.1
Clock relaxed                  no          no          no          no          no
Check of the synthesis step    passed      passed      passed      passed      passed
=============================  ==========  ==========  ==========  ==========  ==========

The first run was checked afterwards with the check of the second, which passed. Every run has 454 macros, no latch, no cell without a library cell and no loop, and keeps every bit of the register copies of section 1.5. The replay index path of section 2.3 (-545.6 ps) is gone from every run, and replay's worst path has +318 ps or more from the second run on. The worst path of the first run was replay's unacknowledged count (``active_q`` to ``unacked_q``, 32 levels), where synthesis had folded the late select on the stored TLP's last beat into the carry of one adder behind the buffer room. The sums are kept as nets from the second run on. The next runs missed on the register block's write decode, from the APB ports, which carry a third of the period before the block, to the configuration registers (run 2, 18 levels, -106.7 ps) and to the error counts (run 3, 28 levels, -184.5 ps, and run 4, from ``apb_psel``, 31 levels, -24.6 ps). In the first run the first of these had +108 ps, which is the spread of section 1.5. The write decodes now take the address and the hit of the APB setup phase, and the counter clear only selects. Run 4 also missed by -2 ps on the transmit data link's LCRC stage (``u_lcrc.s1_sop_q`` to ``u_lcrc.s2_data_q``, 18 levels), which had +127 ps to +205 ps in the other runs and was not changed.

The fifth run meets 360 MHz at the slow corner with +19.2 ps and no failing endpoint, and the tool did not relax the clock. Its worst path is in the outbound tracker's write path (``u_wr_req.open_seg_q`` to ``u_wr_req.cmd_q``, 27 levels). The clock, its uncertainty, the port budgets and the false path of section 1.2 are those of every earlier run. The margin is smaller than the spread of section 1.5, so a later RTL change can miss again.

The macro input nets of the fifth run are summarized in the following table, from ``macro_inputs.txt`` and ``checks.txt`` of the run.

=====================================  ====================================================
Item                                   Fifth run
=====================================  ====================================================
Macro input nets (clocks aside)        9,419 on 454 macros
Driven by inverters                    3,553
Driven by logic cells                  5,864
Driven by tie cells                    2
Logic nets by macros reached           277 on 1, 4,236 on 2, 31 on 3, 1,207 on 4,
                                       48 on 6, 35 on 8, 18 on 16, 12 on 17
Most macros on one logic net           17 (``AND2x4``, 93.5 fF)
Most macros on one tree net            48 (``INVx11``, 263.1 fF)
Logic cells of drive 1 on >4 macros    0
=====================================  ====================================================

No macro pin is driven straight from a flip-flop, because the flip-flops of the library have an inverted output and registers are kept in their source polarity, so an inverter stands between them. The replay index tiles are written from their own row registers, and the read address of the 16 index tiles runs through inverters of drive 3 (88 fF). The largest load on a logic cell is the write or read enable of a 17-tile row in the transmit data link and the transmit queues (``AND2x4``, 93.5 fF). In the receive buffers, cells of drive 2 (``XOR2x2``, ``OA21x2``) drive the read address of 16 register files at 87.1 fF, and one ``AO21x2`` of the outbound tracker drives a write address of 16. The rule of section 1.3 lets these pass, and only the netlist timing covers them.

The following table gives the worst path ending in each kept module in the fifth run.

==========  ======  ==========  ======================================================================
Module      Levels  Slack (ps)  Worst path
==========  ======  ==========  ======================================================================
link_ctrl   31      +540        ``u_dl_tx/u_pack.wr_q`` to ``u_link_ctrl/resend_q``
dl_rx       34      +496        ``u_dl_rx/u_seq.next_seq_q`` to ``u_dl_rx/u_seq.ack_timer_q``
dl_tx       16      +153        ``u_dl_tx/u_lcrc.s1_sop_q`` to ``u_dl_tx/u_lcrc.s2_data_q``
replay      26      +479        ``u_replay/ackd_seq_q`` to ``u_replay/u_read.out_sop_q``
tx_queue    37      +443        ``u_replay/active_q`` to ``u_tx_queue/np_cancel_q``
tlp_check   20      +882        ``u_tlp_check/u_ecrc.state_q`` to ``u_tlp_check/log_hdr_q``
rx_buf      32      +100        ``u_rx_buf/release_q`` to ``u_rx_buf/u_cq.count_q``
ob_tracker  27      +19         ``u_ob_tracker/u_wr_req.open_seg_q`` to ``u_ob_tracker/u_wr_req.cmd_q``
ib_bridge   15      +736        ``u_ib_bridge/u_wdata.u_desc.rd_ptr_q`` to ``u_ib_bridge/u_wdata.u_w.mem_q``
msg         7       +2,174      ``u_regs/u_ctm.clear_q`` to ``u_msg/intx_q``
regs        12      +300        ``apb_paddr`` to ``u_regs/in_count_q``
==========  ======  ==========  ======================================================================

The following table gives the five deepest paths among the 2,000 worst endpoints of the fifth run.

======  ==========  ======================================================================
Levels  Slack (ps)  Path
======  ==========  ======================================================================
51      +225        ``u_ob_tracker/cfg_q`` to ``u_ob_tracker/u_wr_req.seg_page_q``
42      +226        ``u_rx_buf/release_q`` to ``u_rx_buf/p_count_q``
41      +253        ``u_rx_buf/release_q`` to ``u_rx_buf/p_count_q``
38      +236        ``u_ob_tracker/u_bresp.u_entries.rd_ptr_q`` to ``u_ob_tracker/u_bresp.u_entries.count_q``
37      +67         ``u_ob_tracker/u_wr_req.open_seg_q`` to ``u_ob_tracker/u_wr_req.u_realign.acc_q``
======  ==========  ======================================================================

2.7 Runs on the Merged RTL
--------------------------

The whole design was synthesized by ``make synth`` (3 threads, about 8 minutes each) on the merged RTL of this revision, with every change of sections 2.6 and 3, the completion order marks, the size parameters at their full defaults and the shortened commit path of the receive buffers. Run A is on the commit "Merge branch 'wip-verif-ring' into integ", before the chunk ring of the outbound tracker grew to one slot per granule. Run B is on the commit "Merge branch 'wip-chunks' into integ", which adds that change. Run C is on the commit "Merge branch 'wip-wrpath' into integ", the final RTL of this revision, in which the tracker's write segment search selects precomputed lengths instead of encoding and subtracting. The following table gives the runs.

=============================  ==============  ==============  ==============
Figure                         Run A           Run B           Run C
=============================  ==============  ==============  ==============
Cells                          794,842         816,687         803,546
Registers                      147,495         149,097         149,097
Area, cells and macros (um2)   228,842.1       242,438.4       240,997.1
Macros                         454             502             502
Netlist slack (WNS, ps)        +72.5           -241.5          -41.8
Total negative slack (ps)      0.0             -3,917.0        -140.0
Failing endpoints              0               26              11
Layout slack (ps)              +9.9            +11.2           +4.1
Clock relaxed                  no              no              no
Check of the synthesis step    passed          passed          failed, 2 nets
=============================  ==============  ==============  ==============

No run relaxed the clock. The check of the synthesis step passed in runs A and B and failed in run C, where two read-address nets of the receive buffers' register files are each driven by one ``OAI21x1`` that reaches six macros (32.7 fF), against the rule of section 1.3. Every register copy of section 1.5 was kept. The worst path of run B is the outbound tracker's write segment search into the posted output queue (``u_wr_req.narrow_q`` to ``u_wr_req.u_p_out.mem_q``, 47 levels). In run A the same path family had 41 levels and +270 ps, and the chunk ring change did not touch it, so synthesis built its prefix ORs and the segment length subtract as longer chains in run B. In run C that path family is gone from the worst paths. Its worst path is ``u_wr_req.open_seg_q`` to ``u_wr_req.cmd_q`` (25 levels, -41.8 ps), where the end of a burst fans out through nets of 66 to 123 loads into the load enable of the wide command register, and the deepest paths are the write position into the ring credit (``u_wr_req.pos_q`` to ``u_ring.credit_q``, 41 to 43 levels, +205 ps to +364 ps). The final RTL therefore misses 360 MHz in synthesis after these two runs, by -41.8 ps at 11 endpoints in the better one.

The following table gives the worst path ending in each kept module in run B.

==========  ======  ==========  ======================================================================
Module      Levels  Slack (ps)  Worst path
==========  ======  ==========  ======================================================================
link_ctrl   34      +175        ``u_dl_tx/u_pack.wr_q`` to ``u_link_ctrl/resend_q``
dl_rx       35      +535        ``u_dl_rx/u_seq.next_seq_q`` to ``u_dl_rx/u_seq.ack_timer_q``
dl_tx       22      +412        ``u_dl_tx/u_pack.wr_q`` to ``u_dl_tx/u_pack.ring_q``
replay      27      +279        ``u_replay/ackd_seq_q`` to ``u_replay/u_read.out_sop_q``
tx_queue    36      +335        ``u_replay/active_q`` to ``u_tx_queue/u_np_hdr.g_head_reg.head_q``
tlp_check   26      +544        ``u_tlp_check/u_ecrc.state_q`` to ``u_tlp_check/err_q``
rx_buf      28      +131        ``u_rx_buf/p_free_ptr_q`` to the write enable of ``u_rx_buf/u_cq`` register files
ob_tracker  47      -242        ``u_ob_tracker/u_wr_req.narrow_q`` to ``u_ob_tracker/u_wr_req.u_p_out.mem_q``
ib_bridge   17      +481        ``m_axi_awready`` to ``u_ib_bridge/u_wr.u_outstanding.count_q``
msg         8       +2,047      ``u_regs/u_ctm.clear_q`` to ``u_msg/intx_q``
regs        13      +437        ``apb_paddr`` to ``u_regs/prdata_q``
==========  ======  ==========  ======================================================================

The five deepest paths among the 2,000 worst endpoints of run B all start at ``u_wr_req.narrow_q`` and end in ``u_wr_req.u_p_out.mem_q``, with 47 levels and -242 ps to -237 ps. In run A they were the same family with 41 levels and +270 ps to +301 ps. The next deepest paths of run A are the early completion check (``u_cpl_check.wr_gran_q`` to ``wr_dws_q``, 39 levels, +187 ps) and the transmit queue's cancel flags (35 levels, +287 ps).

The macro input nets of run B are summarized in the following table, from ``macro_inputs.txt`` and ``checks.txt``. The chunk ring's three RAMs of 32 register files each bring the nets that reach 32 and 64 macros, and synthesis drives them through an inverter of drive 13 or a logic cell of drive 6.

=====================================  ====================================================
Item                                   Run B
=====================================  ====================================================
Macro input nets (clocks aside)        9,507 on 502 macros
Driven by inverters                    3,258
Driven by logic cells                  6,247
Logic nets by macros reached           314 on 1, 4,476 on 2, 31 on 3, 1,324 on 4,
                                       48 on 6, 35 on 8, 4 on 16, 11 on 17, 4 on 32
Most macros on one logic net           32 (``OR2x6``, 174.2 fF)
Most macros on one tree net            64 (``INVx13``, 348.3 fF)
Logic cells of drive 1 on >4 macros    0
=====================================  ====================================================

2.8 Runs of the Release Commit
------------------------------

The whole design was synthesized by ``make synth`` on the release commit a702785 ("Make the build folder before make pnr and make equiv write their unit logs into it, since on a clean clone every unit failed at the redirect") with 5 threads, and meets 360 MHz with a netlist slack of +61.5 ps and no failing endpoint. The clock was not relaxed, every register copy of section 1.5 was kept and the check of the synthesis step passed. Its figures are given in the following table.

=============================  ==========================
Figure                         Release commit
=============================  ==========================
Cells                          806,407
Registers                      149,151
Area, cells and macros (um2)   241,477.9
Macros                         502
Netlist slack (WNS, ps)        +61.5
Total negative slack (ps)      0.0
Failing endpoints              0
Layout slack (ps)              +11.2
Clock relaxed                  no
Check of the synthesis step    passed
Run time, 5 threads            402 s, 2.9 GB
=============================  ==========================

The following table gives the worst path ending in each kept module in the same run.

==========  ======  ==========  ======================================================================
Module      Levels  Slack (ps)  Worst path
==========  ======  ==========  ======================================================================
link_ctrl   27      +723        ``u_dl_tx/u_pack.wr_q`` to ``u_link_ctrl/resend_q``
dl_rx       33      +616        ``u_dl_rx/u_seq.next_seq_q`` to ``u_dl_rx/u_seq.ack_timer_q``
dl_tx       28      +62         ``u_replay/active_q`` to ``u_dl_tx/u_pack.ring_q``
replay      21      +311        ``u_replay/active_q`` to ``u_replay/u_index`` row write address
tx_queue    34      +154        ``u_replay/active_q`` to ``u_tx_queue/np_cancel_q``
tlp_check   22      +664        ``u_tlp_check/u_ecrc.state_q`` to ``u_tlp_check/err_q``
rx_buf      40      +268        ``u_rx_buf/u_np_age.np_aged_q`` into itself
ob_tracker  30      +125        ``u_wr_req.u_seg.beat_start_q`` to ``u_wr_req.bw_q``
ib_bridge   26      +721        ``u_rx_buf/u_npq.rd_ptr_q`` to ``u_ib_bridge/u_rd.a_stamp_q``
msg         6       +2,112      ``u_regs/u_ctm.clear_q`` to ``u_msg/intx_q``
regs        10      +434        ``apb_paddr`` to ``u_regs/out_count_q``
==========  ======  ==========  ======================================================================

The deepest path among the 2,000 worst endpoints has 40 levels (``u_rx_buf/u_np_age.np_aged_q`` into itself, +268 ps).

The first run on the RTL of this revision, before the fourth copy of the tracker's open flag, missed by -80.4 ps at 68 endpoints (total -1,737.3 ps) from ``u_wr_req.open_seg_q`` into ``u_wr_req.bw_q`` and ``beat_addr_q``, 28 levels. The copy of the open flag for the segment vectors then drove 97 loads at the head of the segment search through a tree of two inverters of 154 ps and 308 ps. The same logic had met with +222.0 ps before the write request module was split, since synthesis builds the tracker's write path differently from run to run (known issues, section 3). A fourth copy now serves the segment stop terms, and the second run is the one above.

The RTL of the previous revision reached its release candidate in the following whole-design runs, each by ``make synth`` with 3 or 4 threads on a work tree with no changes. The RTL of each run is named by what it held, because the runs were made on an integration branch whose merge commits are not on the main line.

==================================================  ===========  =========  =====================================================  ===============
RTL                                                 Netlist      Failing    Worst path                                             Check
                                                    slack (ps)   endpoints
==================================================  ===========  =========  =====================================================  ===============
Write command queue with head and tail pointers     -300.6       39         ``u_wr_req.cmd_head_q`` to ``u_wr_req.line_off_q``,    failed, 2 nets
                                                                            44 levels
The same with the receive buffers' write-row        +80.8        0          ``u_wr_req.narrow_q`` to ``u_wr_req.bw_q``, 25 levels  passed
registers and the late select of the discard
count sums
The same with the register map version set to 1.0   -36.8        16         ``u_wr_req.bw_q`` to ``u_wr_req.u_p_out.mem_q``,       passed
(two runs, identical)                                                       28 levels
The candidate RTL: per-entry sums of the command    +222.0       0          ``s_axi_araddr`` to ``u_rd_req.page_start_q``,         passed
queue, the first DW index register and the beat                             26 levels
start flag (two runs, identical)
==================================================  ===========  =========  =====================================================  ===============

The check failed in the first run on two write-address nets of the receive buffers' completion header queue, each driven by an ``OAI21x1`` from the pointer adder and the commit count into the six register files of one bank. Each bank now keeps the row of its next entry in a register that drives those pins (Receive Buffers, section 4). The third run differs from the second only in one constant of the register block, and moved the tracker's worst path by 118 ps, which showed that the write segment search had no margin of its own. The per-entry sums, the first DW index register and the beat start flag took the head select, the shared open TLP length term and the late beat end off those paths (Outbound Tracker, section 2.4). The release RTL gave the same netlist, byte for byte, with 4 threads on the integration branch and with 3 threads on the release commit, and the two runs of the third row gave the same figures.

2.9 Runs Under the Constraints of Section 1.2
---------------------------------------------

The whole design was synthesized by ``make synth SYN_THREADS=3`` on the commit "Cite the port timing of the Interface Specification by its section number", and the outbound tracker alone by ``make synth-unit UNIT=ob_tracker SYN_THREADS=3`` on the commit "Give the layouts of link control, the receive data link and the inbound bridge under the restored constraints, and the test of the synthesis slack check". Both had no change to tracked files. Both miss 360 MHz in the tracker's held read counts, and the synthesis step fails on both. The following table gives the figures.

=============================  ==========================  ==========================
Figure                         ``make synth``              ``make synth-unit``,
                                                           ``ob_tracker``
=============================  ==========================  ==========================
Cells                          1,100,748                   261,025
Registers                      195,471                     56,286
Netlist slack (WNS, ps)        -9.8                        -36.6
Total negative slack (ps)      -25.6                       -247.2
Failing endpoints              5                           13
Layout slack (ps)              +14.6                       +8.0
Worst path                     ``u_rdata.g_held[1]``       ``u_rdata.g_held[0]``
                               read pointer to             read pointer to
                               ``u_rdata.held_count_q``,   ``u_rdata.held_count_q``,
                               41 levels                   50 levels
Clock relaxed                  no                          no
Check of the synthesis step    failed                      failed
Run time, 3 threads            206 s, 3.7 GB               71 s, 1.9 GB
=============================  ==========================  ==========================

The unit run of the same RTL under the constraints of the release commit gave +39.3 ps and no failing endpoint, with the same layout slack (+8.9 ps). The held read counts therefore have no margin of their own, as section 1.5 describes.

3 Paths
=======

3.1 Worst Path of Each Unit
---------------------------

The following table gives the worst path ending in each kept module in the run of section 2.1 (``make synth``, 804,741 cells). A path can start in another unit. Section 11 gives the worst paths of the current run.

============  ==========  ======  ====================================================  ============================================
Module        Slack (ps)  Levels  Start                                                 End
============  ==========  ======  ====================================================  ============================================
ob_tracker    -98.8       53      ``u_rd_req.u_decode.high_q``                          ``u_ring.credit_q``
rx_buf        -49.6       47      ``u_cpl_check.wr_valid_q``                            ``u_cpl_check.log_hdr_q``
ib_bridge     +166.9      38      ``u_wr.a_hdr_q``                                      ``u_wr.b_desc_q``
regs          +178.6      19      ``apb_paddr``                                         ``cfg_q``
dl_rx         +292.8      38      ``u_seq.next_seq_q``                                  ``u_seq.next_seq_q``
tx_queue      +307.5      38      ``u_cpl_hdr.buf_rd_q``                                ``p_foreign_q``
dl_tx         +346.3      19      ``u_lcrc.s1_sop_q``                                   ``u_lcrc.s2_data_q``
replay        +390.7      37      ``u_read.u_desc.rd_ptr_q``                            ``u_read.u_desc.count_q``
link_ctrl     +410.7      36      ``u_replay/u_read.out_valid_q``, through the          ``resend_q``
                                  packer and the DLLP sent flags of ``u_dl_tx``
tlp_check     +547.5      24      ``u_ecrc.state_q``                                    ``err_q``
msg           +2230.5     6       ``u_regs/u_ctm.clear_q``                              ``intx_q``
rst_sync      +2585.7     1       ``sync_q[0]``                                         ``sync_q[1]``
Outputs       +198.6      23      ``u_ob_tracker/u_wr_req.open_q``                      ``s_axi_wready``
============  ==========  ======  ====================================================  ============================================

Seven modules had a worst path above 30 levels in that run. A run lists the five worst paths of each module, so deeper paths with more slack are not shown by it.

3.2 Retimed Paths
-----------------

The following table gives the paths of the data link units and the transmit queues that were changed, with their levels and slack before and after, from ``make synth-unit UNIT=<unit>``. "Layout" marks the layout slack, the other rows give the netlist slack. A slack written as "over" is that of the last path the run lists for the module, when the changed path is no longer among them, and "none" marks a path that no longer exists.

==========  ====================================================  ======  ==========  ======  ==========
Unit        Path                                                  Levels  Slack (ps)  Levels  Slack (ps)
                                                                  before  before      after   after
==========  ====================================================  ======  ==========  ======  ==========
dl_rx       ``u_seq.next_seq_q`` to ``u_seq.next_seq_q``          43      +162.6      --      over +687
dl_rx       ``u_seq.next_seq_q`` to ``u_seq.ack_timer_q``         32      +316        30      +669.6
tx_queue    ``u_np_hdr.buf_rd_q`` to ``p_foreign_q``              48      +57.4       none    none
tx_queue    ``u_np_hdr.buf_rd_q`` to ``u_fmt.sel_data_dw_q``      40      +368        none    none
tx_queue    Layout, ``u_np_hdr.buf_rd_q`` to ``p_foreign_q``      48      +4.8        none    none
tx_queue    Deepest path from a flop after the change,                                14      +746.3
            ``u_p_data.inflight_q`` to ``u_p_data.rd_ptr_q``
replay      ``u_read.read_ptr_q`` to ``u_read.out_pos_q``         34      +201.0      --      over +185
replay      ``u_read.read_ptr_q`` to ``u_read.u_desc.rd_ptr_q``   33      +212        --      over +185
replay      Layout, ``u_store.write_ptr_q`` to ``unacked_q``      30      +2.6        27      +167.4
replay      Layout, ``u_read.read_ptr_q`` to                      --      +140.6      --      over +186
            ``u_read.out_data_q``
dl_tx       ``replay_valid_i`` to ``u_pack.eop_pos_q``            31      +157        --      over +284
==========  ====================================================  ======  ==========  ======  ==========

The changes are these:

- Receive data link. The sequence check compares each lane with NEXT_RCV_SEQ plus each possible count of earlier accepts. The new NEXT_RCV_SEQ was the 12-bit sum of NEXT_RCV_SEQ and the accept count at the end of the lane chain. It is now selected from the same sums (plus 0 to 4), which the compare already needs, and the count is carried one-hot along the chain, so neither a counter nor an adder follows it. The assertions ``a_next_seq_sum`` and ``a_accepted_onehot`` check the select against the sum.
- Transmit queues. The read pointer of each header queue's three-entry head buffer fanned out into every bit of the head select, and the credit, order and cancel checks, the round robin, the pop and the posted counts followed it in one cycle. Each header queue now keeps its head in a register loaded with the entry that the read pointer will select next, and the pop only chooses between two prepared values (``a_txq_fifo_head_reg``). The pop and the payload claim also select the next posted sent, foreign and payload counts from sums taken beforehand. Each credit gate keeps the limit less the consumed count in a register of its own (``a_txq_credit_avail``), so the gate subtracts the need from one flop instead of adding it to the consumed count and subtracting the sum from the limit. Before, the paths from the heads to the formatter and the queue pointers had 37 to 40 levels. After, all the worst paths that the run lists for the unit's modules start at ports but one, of 14 levels.
- Replay reader. The realign stage subtracted its 14-bit read pointer from the end pointer, compared the rest with a beat and added the take to the offset before the hand-over decision. The length of each TLP is now taken at its index read and queued with the end pointer, and the rest is counted down in ``remain_q`` with a flag for the last beat (``a_remain_same``, ``a_last_beat_same``). The output data register loads whenever the output is free, so the hand-over decision no longer drives the enable of its 1,024 flops.
- Replay count. The stored TLP end comes late, behind the buffer room and the write pointer's fan-out into the store's rotate. The four possible next counts of unacknowledged TLPs are summed beforehand, and the stored end and the purge only select (``a_unacked_count``).
- Transmit data link. A DLLP and a TLP that fit a region together also fit as the DLLP alone, so the packer takes a DLLP whenever it fits, without the fragment (``a_both_fits_dllp``). The region limits, the end position, the next write pointer and the fill are worked out for the new and the replayed fragment in parallel, and the source choice and the append decision only select (``a_wr_step``, ``a_fill_step``, ``a_tlp_end_sum``). The TLP take is decided for each source, so each ready reads only its own source's limits.

In the run of section 2.1 the path from replay's output valid (``u_replay/u_read.out_valid_q``) through the packer and the DLLP sent flags to link control's ``resend_q`` had 36 levels. The DLLP take no longer reads the TLP sources, and in both runs of section 2.2 the worst path into ``resend_q`` starts at the packer's write pointer, with 29 and 30 levels. Section 2.2 gives the whole-design figures with the retimed units, except the credit gate register, which is measured by the unit run alone. The run on the merged RTL of this revision gives the final figures.

The unit figures move between runs on small changes. In the transmit data link the path from ``tx_tlp_i`` to the LCRC stage (``u_lcrc.s1_x_q``), which no change touched, read +128.9 ps, +51.2 ps, +117.0 ps and +107.1 ps in four runs that differed only in the packer.

3.3 Paths Left
--------------

The following paths of the run of section 2.1 exceeded about 30 levels or missed 360 MHz (``make synth``, figures of section 3.1).

============  ==========  ======  ===============================================================
Module        Slack (ps)  Levels  Path
============  ==========  ======  ===============================================================
ob_tracker    -98.8       53      ``u_rd_req.u_decode.high_q`` to ``u_ring.credit_q``
rx_buf        -49.6       47      ``u_cpl_check.wr_valid_q`` to ``u_cpl_check.log_hdr_q``
ib_bridge     +166.9      38      ``u_wr.a_hdr_q`` to ``u_wr.b_desc_q``
============  ==========  ======  ===============================================================

The following paths of the retimed units start at a unit port and are worst only in the unit run, which budgets a third of the period outside each port. In the whole design each of these ports is driven from a flop of the neighbouring unit, or close to one. The figures are from ``make synth-unit UNIT=<unit>`` after the retiming.

==========  ======================================================  ======  ==========  ==========
Unit        Path                                                    Levels  Slack (ps)  Layout
                                                                                        slack (ps)
==========  ======================================================  ======  ==========  ==========
dl_tx       ``replay_beat_i`` to ``replay_ready_o``                 15      +80.5       +33.0
dl_tx       ``tx_tlp_i`` to ``u_lcrc.s1_x_q``                       16      +107.1      +34.8
replay      ``rx_acknak_i`` to ``u_read.desc_seq_q``                25      +137.7      --
tx_queue    ``rx_fc_i`` to ``g_credit[1].u_credit.data_avail_q``    25      +141.1      --
tx_queue    ``ctm_i`` to ``u_p_data.buf_q``                         --      --          +45.8
==========  ======================================================  ======  ==========  ==========

The run lists only the worst paths of each module, so a deeper path with more slack can still be above 30 levels in the whole design, in particular one that crosses from one data link unit into another. The run on the merged RTL gives the levels of the paths that remain.

4 Placement and Routing
=======================

4.1 Flow
--------

Each unit is placed and routed alone by the stock OpenROAD flow for ASAP7, from the netlist of ``make synth-unit`` and the constraints of section 1.2. All settings are in ``syn/config.mk``, which takes the unit from ``FRP_UNIT``. ``make pnr-unit UNIT=<unit>`` runs synthesis of the unit, the layout and the check of section 4.4. ``make pnr-layout`` and ``make pnr-check`` run the last two steps alone. ``make pnr`` calls ``make pnr-unit`` for every unit of the unit list in ``syn/asap7.mk``, two at a time on four cores each, and ``make equiv`` calls ``make equiv-unit`` (section 5) for the same list in turn. Both single targets therefore take every unit from ``syn/config.mk`` and ``syn/frp_root_port.sdc`` alone, and each fails when any unit fails, after the other units have run. The following table gives the settings.

==============================  ==================================================================
Setting                         Value
==============================  ==================================================================
Corners                         WC (SS cells) and BC (FF cells), with the macro libraries in both
Die                             40 % utilization, 30 % for the receive data link and the receive
                                buffers, 35 % for the transmit queues, square
Placement density               0.60, 0.50 for the receive buffers and the transmit queues
Die, link control and messages  76 um x 76 um with a 72 um x 72 um core, sized for up to 2,927
                                port bits
Pin slots                       Every track for the TLP checks, inbound bridge and registers
Macro halo                      6 um at the pin edges, 2 um above and below
Rows and power grid at macros   Kept 6 um from the pin edges (``syn/pdn.tcl``), rows 6.5 um and
                                2.6 um in the receive buffers
Macro position                  Moved after placement so that the pins lie on M4 and M5 tracks,
                                with the pin edge 0.15 um or more from a gcell border
                                (``syn/macro_tracks.tcl``)
Macro pin edges                 M5 blocked from 0.2 um outside to 0.1 um inside each macro's pin
                                edge, M4 behind the pins (``syn/macro_pin_blockage.tcl``)
Clock non-default rule          Upper half of the tree only (``-apply_ndr half``)
Clock tree of three units       12x and 16x buffers under a 24x root, with the router's skew
                                bound of 50 ps and looser slew aim from the tools include, in
                                the transmit queues, tracker and receive buffers
Hold repair                     40 ps over the constraint (``HOLD_SLACK_MARGIN``)
Hold repair after the tree      Repeated with a cap of half the instances in added buffers,
                                80 % in the transmit queues, tracker and receive buffers
                                (``syn/hold_repair.tcl``)
Early wires on global routes    Early data wire delays of the tracker taken at 0.6 for the repair
                                after global routing, the derate taken off after it
                                (``EARLY_WIRE_DERATE`` 0.6, ``syn/early_wire_derate.tcl`` as
                                ``PRE_GLOBAL_ROUTE_TCL`` and ``POST_GLOBAL_ROUTE_TCL``)
Parasitics, receive buffers     The platform's extraction rules read in before the clock tree and
                                before global routing (``FRP_ESTIMATE_TCL`` from the tools include,
                                as ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL``), the layer RC
                                values in placement and in every other unit (section 4.2)
Setup repair                    Every failing endpoint (``TNS_END_PERCENT`` 100)
Final figures                   ``syn/layout_report.tcl``, after the flow's final report
==============================  ==================================================================

The register-file macro (``fakeregfile_64x64``, section 1.3) has its 208 signal pins on M4 along one 28 um edge, 24 nm squares 0.096 um apart. Its own M4 supply rails are 96 nm wide and begin 72 nm behind the pins, and its M4 obstruction begins 0.1 um from the edge. The platform asks 72 nm of spacing next to metal wider than 24 nm, which is exactly the distance from a pin end to a rail and from one pin to the next. Any M4 metal past the end of a pin is therefore a spacing fault against a rail, and so is a wire wider than the pin. A V4 via dropped from M5 straight onto a pin has an M4 enclosure that reaches 11 nm past the pin. The SRAM macro has the same kind of pins but an M4 obstruction over its whole outline, which rules out such vias. Three settings follow from this, and no rule of the platform is changed.

- Each macro is moved, by less than a micron, so that its pins lie on M4 tracks across the edge and on M5 tracks along it, and so that its pin edge lies at least 0.15 um from a border of the global router's gcells on the macro side. The placer puts macros on the manufacturing grid only, and section 4.7 gives the fault behind the gcell rule.
- M5 is blocked over a strip from 0.2 um outside the pin edge to the M4 obstruction, and M4 is blocked behind the pins, so the pins are reached on M4 from outside the macro.
- The clock tree gives its non-default rule to the upper half of its levels. Where macros cover over a quarter of the core the tree otherwise rules every level, the nets into the macro clock pins too, and a wider wire at a pin breaks the spacing to the next pin.

The rows, neighbouring macros and power grid are also kept 6 um from the pin edges, which costs little area. The track move, the blocks and the clock rule were found on the 128-word register file used before (section 4.8), whose rails begin 24 nm behind the pins. With them the router still left faults at every read clock pin of that macro. The 64-word register file took its place, and the gcell rule was added on it (section 4.7).

4.2 Port Delays and Hold
------------------------

The port delays count from the edge at ``clk_i`` through ``clk_io`` (section 1.2). After the tree is built, an input is timed against the propagated clock of the register that captures it, and an output against that of the register that launches it. Every hold check carries the 50 ps uncertainty, at both corners. Hold repair aims 40 ps over the constraint (``HOLD_SLACK_MARGIN``), because the detailed placement and routing that follow the last repair move short paths by up to about 20 ps at the fast corner (section 4.13).

Three kinds of path make up most of the repair. An input port that goes straight to a register needs padding where the unit's tree is longer than the 150 ps of ``clk_io``, and an output driven straight from a register needs it where the tree is shorter, as at the fast corner in link control (section 4.13). An enabled register holds its value through a select from its own output, a path of one clock-to-output and one select that misses by about 5 ps to 16 ps with the same clock at both ends. The stock repair after the clock tree stops at a fifth of the instances in added buffers, which the inbound bridge and the outbound tracker reached. ``syn/hold_repair.tcl`` therefore runs the same repair again, to the same margin, with a cap of half the instances, and adds nothing where the first repair met the margin.

In the outbound tracker the hold slack of the paths from the chunk rings' address registers through one inverter into the register-file address pins fell by about 47 ps at the fast corner between the global routes and the routed wires. The wire from the inverter to the pin took 69.9 ps on the global routes and 41.0 ps routed, and the register-file clock arrived about 19 ps later against the launching register. One such path ended at -7.6 ps on commit 2ab2f23 (section 9). On the global routes such a path shows enough hold slack, so the repair after global routing leaves it alone. For the repair after global routing the early delays of data wires are therefore taken at six tenths (``EARLY_WIRE_DERATE``), about the share that routing kept of that wire, and ``syn/early_wire_derate.tcl`` takes the derate off again before the constraints are written. The derate applies to early paths only, so setup is timed as before. Section 10 gives the layout with the derate.

The repairs before routing time the design with estimated parasitics. From the platform's layer RC values alone these put the clock at the registers of the receive buffers, whose tree is deep, later than the routed tree does, and hold repair then pads the input ports for that late clock at the cost of setup at the slow corner. The layout of the receive buffers therefore reads the platform's extraction rules into the estimated parasitics before the clock tree and before global routing, so that the repairs of those steps aim at a clock close to the routed one. Their placement steps keep the layer RC values. The other units keep the layer RC values in every step (known issues, section 3).

The following table gives the median clock latency at the clock pins of the registers and register files of the receive buffers after the clock tree and after global routing, from the layer RC values alone and with the extraction rules, and after routing and extraction. The figure in parentheses is the median of the difference at each pin to its routed latency. All figures come from the layout that ``make pnr`` wrote on commit 217c5b6, whose flow did not read the rules. Both columns were timed on the saved steps of that layout outside the make targets, since no make target reports these medians, and none of the figures was measured again on a later commit.

========================  ======  ===============================  ==========================
Step                      Corner  Median latency, without rules    Median latency, with rules
========================  ======  ===============================  ==========================
After the clock tree      WC      655.5 ps (+67 ps)                585.4 ps (-4 ps)
After the clock tree      BC      430.2 ps (+49 ps)                376.3 ps (-3 ps)
After global routing      WC      723.5 ps (+138 ps)               587.1 ps (-1 ps)
After global routing      BC      485.2 ps (+108 ps)               377.3 ps (-1 ps)
Routed and extracted      WC      588.6 ps                         588.6 ps
Routed and extracted      BC      378.3 ps                         378.3 ps
========================  ======  ===============================  ==========================

In the same analysis the difference to the routed latency with the rules lies between -14 ps and +3 ps from the 5th to the 95th percentile of the pins, and the hold slack of the input paths after global routing differs from the routed value by a median of +3 ps, against -92 ps without the rules. Section 11 gives the current layout of the receive buffers, which reads the rules. A hold chain behind a port and one before a register can still both lie on one path, because each is sized for the shortest path through its net.

The layouts of sections 4.5 to 4.12 and 8 were made under earlier constraints, with every port delay counted from the clock pin of one register of the block, and section 8 with 20 ps of hold uncertainty. Section 4.13 gives layouts under the constraints of section 1.2.

4.3 Unit Size
-------------

The receive buffers take the sizes of their queues and rings as parameters of ``frp_root_port`` (Receive Buffers, section 4.1). ``make synth`` builds the whole design at full size, and ``make pnr`` lays the receive buffers out in the reduced build of ``rtl/top/sizes.mk``, which ``make pnr-unit UNIT=rx_buf`` selects. The other units keep their sizes as constants of ``frp_pkg`` and of their own packages, and each of them is laid out at its full size, also the six others past 40,000 cells (receive and transmit data link, replay, transmit queues, outbound tracker, inbound bridge).

The following table gives the size parameters at both sizes. The completion header queue keeps its full size in the reduced build because no credit covers it.

===================  ===========  ===========
Parameter            Full size    Reduced
===================  ===========  ===========
``PQ_HDRS``          64           16
``PQ_BYTES``         16384        16384
``NPQ_HDRS``         64           16
``CPLQ_HDRS``        512          512
``CPL_RING_BYTES``   32768        16384
``PQ1_HDRS``         32           16
``PQ1_BYTES``        8192         8192
``NPQ1_HDRS``        32           16
``CPL_RING1_BYTES``  8192         8192
===================  ===========  ===========

The following table gives the receive buffers at both sizes. The full size is the module ``frp_rx_buf`` in the run of ``make synth``, and the reduced build is the unit run of ``make synth-unit`` and the layout that ``make pnr`` made of it (section 11).

=============================  ====================  ====================
Figure                         Full size             Reduced
=============================  ====================  ====================
Cells, synthesis               396,846               293,702
Area, cells and macros         124,161.8 um2         94,750.0 um2
Register files                 304                   240
Die                            Not laid out          569.37 um x 569.37 um
=============================  ====================  ====================

In the reduced build the receive buffers have fewer cells than the outbound tracker, but the largest die of the units.

4.4 Layout Check
----------------

``syn/check_layout.py`` passes or fails one routed unit from the flow's files. ``make pnr`` runs it for every unit, and ``make pnr-check UNIT=<unit>`` runs it alone. It fails a unit on any finding of the following table.

==========================  ======================================================================
Check                       Fails when
==========================  ======================================================================
Reports                     A file, section or key is missing or cannot be read, a line cannot be
                            parsed, a key is given twice or does not belong to its section, a
                            count is not a whole number, the die or core size is not two numbers,
                            or the ``unrouted_net`` lines do not agree with the count
Routing                     A net other than a supply has two or more pins and no wire
Routed metal                The router's wiring check finds an open, a dead end, a ring or a joint
Router violations           The route DRC report holds any entry, or the last count of the route
                            log differs from the report
Slack                       Worst setup, hold, recovery or removal slack is negative at either
                            corner (``-0.00`` included), a corner has no such path timed, or the
                            total setup or hold slack is negative
Parasitics                  ``6_final.spef`` is missing, is not SPEF or holds no net
Run                         The flow or the unit synthesis did not end with exit code 0, or the
                            layout or its synthesis started on a changed or unknown tree, wrote
                            no end record, or ended on another commit or a changed tree
Netlist                     The flow read a netlist other than the unit synthesis netlist of the
                            same commit, or the checks of that synthesis did not pass
Constraints read            The flow did not read ``syn/frp_root_port.sdc`` as committed
Routed constraints          ``6_final.sdc`` differs from ``1_synth.sdc`` other than by the built
                            tree of ``clk``, ``clk`` is not propagated or lacks the committed
                            period, a committed clock line is missing, or a line is neither a
                            committed clock line with its committed value (the periods of both
                            clocks, the uncertainty, the source latency of ``clk_io``) nor a port
                            delay from ``clk_io`` with the committed minimum or maximum
Final report constraints    ``6_1_fill.sdc``, which the final report times, differs from
                            ``6_final.sdc``
Ports                       A port lacks a minimum or a maximum delay, a delay counts from a
                            register pin, a port is ``inout``, or the module header and the
                            declarations differ
==========================  ======================================================================

The faults of the routed metal are those that the router's wiring check finds when it follows the metal of every net, counted by a hook of the tools include. Recovery and removal are the worst of the checks at the asynchronous pins of the registers. The slacks come from the flow's timing with the parasitics extracted from the routed wires. A unit whose router leaves shorts or opens that make the extraction refuse has no ``6_layout_checks.rpt``, and fails on that.

The following table gives the files that the check reads.

===================================  ==================================================================
File                                 Figures
===================================  ==================================================================
``6_layout_checks.rpt``              Die, cells, routed and unrouted nets, faults of the routed metal,
                                     per corner the worst and total setup and hold slack and the worst
                                     recovery and removal slack
``5_route_drc.rpt``                  Router violations, one entry each
``5_2_route.log``                    Last violation count of the router, which must match the report
``6_final.spef``                     Parasitics extracted from the routed wires
``6_final.v``, ``6_final.sdc``       Ports of the unit, the port delays and the routed constraints
``6_1_fill.sdc``                     The constraints that the final report times
``1_2_yosys.sdc``, ``1_synth.sdc``   The constraints that the flow read, and the router's rendering of
                                     them before the layout
``1_2_yosys.v``                      The netlist that the flow read, against the synthesis netlist
``commit.txt``                       Commit and tree state of the layout and of its synthesis
                                     (section 4.12)
``time.txt``, ``checks.txt``         The end of the flow and of the unit synthesis, and the verdict of
                                     the synthesis checks
===================================  ==================================================================

The last line of the check, the only one that ``make pnr`` shows for each unit, gives the verdict with the commit and the tree state of the layout.

The check has these limits:

- A constraint that a hook of the final report step changes in memory is not seen, and neither are annotated delays or the timer's settings, which are not written with the constraints.
- Only the committed clock lines and port delays are accepted in the routed constraints, so the reset false path of the committed file would fail a layout that held the reset synchronizer. No unit holds it.
- The router's violation count leaves out violations among cell shapes and between supply shapes and blockages, and no design rule check of the written layout is run. In the receive buffers such a check by the router (``drt::check_drc``) found 46 contacts on M5 (32 shorts and 14 spacing faults) between the VDD and VSS straps and the routing blockages at the register-file pin edges (``syn/macro_pin_blockage.tcl``). It was run outside the make targets on a trial layout of commit 217c5b6, made by ``make pnr-layout`` on a tree changed to read the extraction rules, and was not run on a later layout. The blockages are removed before the DEF and GDS are written, so no mask shape is involved.

4.5 Results
-----------

The units without RAM macros were run by ``make pnr-unit UNIT=<unit> PNR_CORES=3``, at the commit "Add the Max_Payload_Size setting to the package and CTRL, and the outbound payload limit from link control to the tracker and bridge". The RAM wrapper change merged after it does not touch these units. Link control, the TLP checks and the registers were run again on later RTL (section 4.6). Run times are the wall time of the flow on three cores, with the machine shared and loaded at about 30 jobs. The following table gives the results.

==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========
Unit        Cells,       Cells,       Die (um)          Routed  DRC   Setup WC  Hold WC   Setup BC  Hold BC   Run time
            synthesis    layout                         nets          (ps)      (ps)      (ps)      (ps)      (s)
==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========
link_ctrl   607          1,280        70.00 x 70.00     1,496   0     +782.1    +59.0     +843.0    +19.2     146
dl_rx       58,029       81,615       170.14 x 170.14   82,831  0     +1333.8   +50.6     +1581.8   +6.3      1,016
tlp_check   30,552       50,412       109.17 x 109.17   52,231  0     +705.9    +60.8     +1272.7   +13.6     586
msg         69           108          70.00 x 70.00     124     0     +1425.6   +67.8     +1629.7   +17.1     154
regs        13,479       21,986       77.09 x 77.09     23,151  0     +586.1    +65.0     +835.2    +14.9     242
==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========

Every one of these units passed ``make pnr-check`` of that commit, with every net routed, no router violation and positive setup and hold slack at both corners. The cell count after layout includes the clock tree, port buffers and hold buffers (1.4 to 2.1 times the synthesized count). Hold at the fast corner ends below the 20 ps repair margin in every unit, at +6.3 ps in the receive data link.

The macro units below were measured on the RTL of the commit "Build the Verilator model through the compiler cache when it is installed". Each was synthesized by ``make synth-units``, laid out by ``make pnr-layout UNIT=<unit>`` and checked by ``make pnr-check UNIT=<unit>``, on four cores with the machine loaded at 20 to 30 jobs.

The units with RAM macros are given in section 4.7, and their earlier runs on the 128-word register file in section 4.8.

4.6 Link Control, TLP Checks and Registers on Later RTL
-------------------------------------------------------

Link control, the TLP checks and the registers were run again by ``make pnr-unit UNIT=<unit> PNR_CORES=3`` and ``make equiv-unit UNIT=<unit> EQ_CORES=2`` after their RTL changed for the Max_Payload_Size checks. The following table gives, for each unit, the last commit that changed its RTL.

==========  ==========================================================================================
Unit        RTL of the commit
==========  ==========================================================================================
link_ctrl   "Shorten the name of the payload limit cover point"
tlp_check   "Look up the ECRC residue of each end position in stage 1, taking the table off the stage 2
            compare and the header log path"
regs        "Check TLP Length against the MPS setting, lower the InitFC data minimum to one 128-byte
            payload, and assert the outbound payload limit"
==========  ==========================================================================================

The following table gives the results. These figures replace those of section 4.5 for the three units.

==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========  ===========
Unit        Cells,       Cells,       Die (um)          Routed  DRC   Setup WC  Hold WC   Setup BC  Hold BC   Run time  Equivalence
            synthesis    layout                         nets          (ps)      (ps)      (ps)      (ps)      (s)
==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========  ===========
link_ctrl   605          1,279        70.00 x 70.00     1,495   0     +648.3    +77.4     +782.3    +16.8     101       Exit 0, 3 s
tlp_check   30,646       49,311       109.62 x 109.62   51,132  0     +646.9    +52.0     +1258.6   +16.4     220       Exit 0, 54 s
regs        13,535       22,202       77.21 x 77.21     23,367  0     +536.0    +59.9     +837.8    +15.8     175       Exit 0, 40 s
==========  ===========  ===========  ================  ======  ====  ========  ========  ========  ========  ========  ===========

Each passed ``make pnr-check`` of that commit and was proved equivalent to its RTL. The synthesized netlist of the registers misses setup by -23.9 ps at 15 endpoints, from ``apb_paddr`` through 21 levels to ``u_err.count_q`` (``make synth-unit UNIT=regs``, run by ``make pnr-unit``), with a layout estimate of +34.3 ps. The path starts at a port, where the unit run places a third of the period outside the unit (section 1.2), and it meets with +536.0 ps after layout. On the RTL of section 4.5 the same netlist slack was +9.1 ps.

4.7 Units With RAM Macros
-------------------------

The units below were laid out with the 64-word register file and the settings of section 4.1, on the RTL of the commit "Map the one-read one-write RAM wrapper onto the 64-word register file, on which replay routes with no router violation and passes the layout check". That RTL is main at "Add the Max_Payload_Size setting to the package and CTRL, and the outbound payload limit from link control to the tracker and bridge" with the new wrapper. Every run used three cores, with the machine shared at a load of 6 to 34, and its run time is the wall time of the flow. The following table gives the results, and the list after it names the make targets behind each row.

==========  ==========  ==========  ======  ===============  ======  ====  ========  =======  ========  =======  ========
Unit        Cells,      Cells,      Macros  Die (um)         Routed  DRC   Setup WC  Hold WC  Setup BC  Hold BC  Run time
            synthesis   layout                               nets          (ps)      (ps)     (ps)      (ps)     (s)
==========  ==========  ==========  ======  ===============  ======  ====  ========  =======  ========  =======  ========
replay      42,094      63,987      20      232.22 x 232.22  66,459  0     +494.8    +15.6    +1171.1   +14.2    1,353
replay (2)  42,094      64,043      20      232.22 x 232.22  66,518  0     +524.8    +20.1    +1170.8   +14.2    441
tx_queue    44,162      88,987      100     278.87 x 278.87  97,731  0     +495.9    +15.7    +743.9    +15.8    2,255
dl_tx       60,426      95,602      34      207.25 x 207.25  99,925  0     +131.9    +22.5    +507.9    +8.9     953
==========  ==========  ==========  ======  ===============  ======  ====  ========  =======  ========  =======  ========

The targets behind each row were these:

- replay: ``make pnr-unit UNIT=replay``, before the gcell rule of ``syn/macro_tracks.tcl`` was added (settings of the commit "State the pin geometry of the 64-word register file in the macro hooks"). None of its macros met the fault that the rule answers.
- replay (2): ``make pnr-layout UNIT=replay`` and ``make pnr-check UNIT=replay`` on the same netlist, with the gcell rule and the settings of ``syn/config.mk`` as committed.
- tx_queue: ``make pnr-unit UNIT=tx_queue`` (synthesis and a first layout, stopped), then ``make pnr-layout UNIT=tx_queue`` and ``make pnr-check UNIT=tx_queue`` on the same netlist with the gcell rule.
- dl_tx: ``make synth-unit UNIT=dl_tx``, then ``make pnr-layout UNIT=dl_tx`` and ``make pnr-check UNIT=dl_tx``, with the gcell rule.

Every unit in the table passed ``make pnr-check`` of that commit, with every net routed, no router violation and positive setup and hold slack at both corners. The hold slack of +8.9 ps to +22.5 ps is what the routed wires left of the 20 ps aim of ``HOLD_SLACK_MARGIN``.

The first layout of the transmit queues, without the gcell rule, stood at 1,756 router violations after the fourth iteration, when it was stopped (6,972, 2,145, 1,494, 1,763 and 1,756 after iterations 0 to 4). Of the last report, 1,470 lay at the pin edges of six of the 100 macros, 208 to 274 each. There the router had dropped a V4 via from M5 onto every pin, through the M5 block, so that M5 met the block there and the via's M4 enclosure met the M4 block behind the pins. The pin edges of those six macros lay 24 nm to 30 nm past a border of the global router's 0.57 um gcells, and the guides of their nets reached the pin gcell only from above. Two macros at 36 nm and 42 nm had 34 and 19 faults, and the others at most 14 (one, 6 nm past a border, had none). The rule moves every macro, along with the track alignment, so that its pin edge lies at least 0.15 um from a gcell border on the macro side, and with it the same netlist routed with no violation.

The first layout of the inbound bridge (``make synth-unit UNIT=ib_bridge``, ``make pnr-layout UNIT=ib_bridge``, ``make pnr-check UNIT=ib_bridge``) routed with no violation but failed the check on hold at the fast corner. The following table gives it.

==============================  ==================================================================
Figure                          Value
==============================  ==================================================================
Die, cells, macros              161.60 um x 161.60 um, 103,884 cells, 4 macros
Routed nets, router violations  108,334, none unrouted, 0
Setup, WC and BC                +378.4 ps, +769.5 ps
Hold, WC                        +12.0 ps
Hold, BC                        -5.5 ps, total -4,686.1 ps
Run time                        1,300 s
==============================  ==================================================================

The failing paths are short register-to-register paths (``u_cpl.beats_left_q``, ``u_rd.araddr_o``, ``u_wr.b_hdr_q``) whose capture clock arrives 10 ps to 17 ps after the launch clock in the routed tree. Hold repair after global routing aimed at 20 ps over the constraint. Either detailed routing moved these paths by up to 26 ps, or the repair left them short of its aim, and the kept files do not tell which. The second layout (``make pnr-layout UNIT=ib_bridge`` and ``make pnr-check UNIT=ib_bridge`` on the same netlist) repaired hold in the inbound bridge alone to 50 ps over the constraint (``HOLD_SLACK_MARGIN``). It found 16,362 endpoints short of that aim, and the repair stopped at its buffer limit after 14,906 hold buffers, so it ended worse: hold -23.6 ps at the slow corner (total -1,943.0 ps) and -24.7 ps at the fast corner (total -60,938.8 ps), with setup +359.6 ps and +766.2 ps, no router violation and a run time of 560 s. The setting was taken back. Both layouts end with the same 103,884 cells and 108,334 routed nets, so the first very likely reached the same buffer limit, but its logs were not kept. The inbound bridge therefore fails ``make pnr-check`` after two attempts, with the first as its best figure. Hold repair with a higher buffer limit, which the stock flow has no variable for, was not tried in these two runs. Section 4.10 gives the layout with it, which passes.

The receive buffers (``make pnr-unit UNIT=rx_buf``, with the gcell rule) were placed on a die of 496.02 um x 496.02 um with their 240 macros and routed globally, with +433.9 ps of setup slack at the slow corner after global routing and hold repair (8,588 hold buffers). The detailed router then stopped at its start, after 4,613 s of the flow, because it could not allocate its routing grid within the 10 GiB address-space limit under which every layout here was run. No figure of detailed routing, and no slack after routing, stands for this unit.

4.8 The 128-Word Register File
------------------------------

Until the revision of section 4.7 the register files were ``fakeregfile_128x64``. Its 210 signal pins are 24 nm squares 0.144 um apart on M4, with its M4 supply rails 24 nm behind them, its M4 obstruction 76 nm behind them and its M1 to M3 obstructions over them. No unit with these macros passed ``make pnr-check``. The first runs, made with the macro and power grid halos but none of the pin access settings, ended each unit with router violations at the M4 pin edges of the macros, where the router reports the pins as hemmed in by the macro's obstruction. Setup after global routing was met, as the table shows, and hold was not read from these runs. The following table gives these runs.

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

Moving rows and macros 6 um away raised the transmit data link's count from 1,475 to 1,600, and the power grid halo left it at 1,600 (replay stayed at 321), so the faults sit at the pins themselves and not in the space around them.

Replay was then used to find the pin access settings of section 4.1, because it is the smallest unit with both macros. Each run below is ``make pnr-layout UNIT=replay`` and ``make pnr-check UNIT=replay`` (the first also ran ``make synth-unit``), on four cores with the machine loaded at 25 to 37 jobs. The first two runs laid out the netlist of the commit "Share one event spreader between link control and the transmit queue for their FCPE events", the others that of the retimed RTL of "Select the early completion check's close reservation a cycle later from the pass flops" (``make pnr-unit UNIT=replay``). The following table gives the router violations left at the end of each run.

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

Both fail ``make pnr-check``. The transmit data link and inbound bridge were not run with these settings on the 128-word register file. Section 4.9 gives the outbound tracker, laid out on the 64-word register file.

4.9 Outbound Tracker
--------------------

The outbound tracker was laid out by ``make pnr-unit UNIT=ob_tracker PNR_CORES=4`` at the commit "State the pin geometry of the 64-word register file in the macro hooks". Its RTL is that of "Map the one-read one-write RAM wrapper onto the 64-word register file, on which replay routes with no router violation and passes the layout check", so its 28 arrays of 128 words take 56 macros of ``fakeregfile_64x64``. The unit needed no settings of its own in ``syn/config.mk``. The following table gives the result.

==============================  ==================================================================
Figure                          Value
==============================  ==================================================================
Cells, synthesis                224,259 and 56 macros
Netlist slack, synthesis        -17.3 ps at 3 endpoints, ``ctm_i`` to ``u_rdata.slot_q``
                                (layout estimate +40.1 ps)
Die                             344.76 um x 344.76 um, 40% utilization
Cells, layout                   345,806
Routed nets                     353,239, none unrouted
Router violations               0
Setup, WC and BC                +393.4 ps, +645.0 ps
Hold, WC and BC                 +37.0 ps, +0.9 ps
Run time, peak memory           2,510 s on four cores, 4.6 GB
``make pnr-check``              Passes
==============================  ==================================================================

Hold repair added 92,555 buffers, which is most of the growth from the synthesized cell count. The repair after the clock tree found 48,783 endpoints under the 20 ps margin and stopped at the flow's limit on inserted buffers, after 52,604. The repair after global routing added 39,951 more and met the margin. After detailed routing the fast corner keeps +0.9 ps of it, which passes but leaves little for a change of the RTL.

The three endpoints that miss in the netlist start at the port ``ctm_i``, where the unit run places a third of the period outside the unit (section 1.2). They meet after layout, but the netlist figure of ``make synth-unit`` is the one that section 1.4 takes for status.

The router does not count 8 faults between the M5 supply straps and the M5 routing blockages over the macro pin edges (``syn/macro_pin_blockage.tcl``), and a design rule check of the final layout by the router (``drt::check_drc``), run outside the make targets, lists the same 8 (3 spacing, 5 shorts). A routing blockage draws no shape on a mask, so these are not faults of the layout, but ``make pnr-check`` does not read them.

4.10 Inbound Bridge Hold
------------------------

The inbound bridge was laid out twice more on the RTL of the commit "Share the drop, release and recovery steps of the two FC_INIT link loss tests in one helper". The first run, by ``make pnr-unit UNIT=ib_bridge PNR_CORES=4`` with the settings of that commit and ``CTS_SNAPSHOTS=1``, repeated the earlier miss and kept its logs. The second, by ``make pnr-layout UNIT=ib_bridge PNR_CORES=4`` and ``make pnr-check UNIT=ib_bridge`` on the same netlist, added ``syn/hold_repair.tcl`` (commit "Repair hold again after the clock tree with a higher buffer cap, since the stock repair stops at a fifth of the instances with the inbound bridge's port and enable-loop ends still short"). Both ran on four cores under a 10 GiB address-space limit. Synthesis gave 65,066 cells and 4 macros with a netlist slack of +363.5 ps. The following table gives the two layouts.

==============================  ==============================  ==============================
Figure                          Stock hold repair               With ``syn/hold_repair.tcl``
==============================  ==============================  ==============================
Die                             164.32 um x 164.32 um           164.32 um x 164.32 um
Cells, layout                   110,194                         117,891
Routed nets, router violations  114,653, none unrouted, 0       122,350, none unrouted, 0
Setup, WC and BC                +716.0 ps, +794.6 ps            +672.9 ps, +774.3 ps
Hold, WC                        +19.2 ps                        +57.1 ps
Hold, BC                        -7.2 ps, total -10,999.1 ps     +16.3 ps
Hold buffers, after the tree    15,757, stopped at the cap      15,757 and 24,142, margin met
Hold buffers, global routes     18,908, stopped at the cap      2,463, margin met
Run time, peak memory           340 s, 1.5 GB                   447 s, 1.5 GB
``make pnr-check``              Fails on hold at BC             Passes
==============================  ==============================  ==============================

The short ends were counted on the placement saved before the first hold repair, at the fast corner with the placement's wire estimate. Of the 13,662 ends below the 20 ps margin, 7,241 start at input ports that go straight to a register, 5,631 are registers whose own output returns to their input through the enable select, and about 790 lie between two registers with little logic. The following table gives the largest groups. The shortfall is measured against the margin.

=================================  ==================================  ==========  ===================
Start                              End                                 Ends        Mean shortfall (ps)
=================================  ==================================  ==========  ===================
``m_axi_rdata``                    ``u_cpl.buf_data_q``                4,096       46.2
``u_wdata.u_w.mem_q``              The same register                   2,306       26.6
``cfg_i``                          ``cfg_q``                           1,856       72.0
``u_wr.u_outstanding.mem_q``       The same register                   1,536       25.6
``pqd_i``                          ``u_wdata.prev_q``                  1,019       52.5
``u_cpl.cd_o``                     The same register, mostly           1,017       18.5
``pq_i``, ``npq_i``                Header registers                    270         55.4
=================================  ==================================  ==========  ===================

The tree reports a skew of 225.7 ps, but that is between the macro clock pins and the registers. The registers' clocks arrive between 357.2 ps and 364.2 ps at the slow corner, so skew across the die is not the cause. The ends miss because the 50 ps uncertainty applies to hold (section 4.2). The second run repaired the ends that the stock repair left at its cap, and the repair after global routing only topped up ends that the routes had moved.

4.11 Receive Buffers at the Reduced Size
----------------------------------------

The layouts of this section are of earlier RTL and of the reduced sizes of that RTL, and section 4.3 gives the current reduced build. The receive buffers were laid out with ``PQ_HDRS=16``, ``PQ_BYTES=16384``, ``NPQ_HDRS=16``, ``CPLQ_HDRS=256`` and ``CPL_RING_BYTES=16384``, on the RTL of the commit "Describe the parameter overrides of elab, synthesis and layout in the tools notes" with the layout settings of section 4.10. ``make pnr-unit UNIT=rx_buf PNR_CORES=4`` synthesized the unit at that size and ran the flow under a 10 GiB address-space limit. Detailed routing stopped in its fourth pass (401 violations left) when an allocation of 94 MB failed, with 5.6 GB resident, 1,519 s into the flow. The flow's own steps from detailed routing on (``do-5_2_route`` to ``do-finish`` of the stock Makefile) were then run again on the same global routes, with the resident memory of the router held under 10 GiB instead of its address space, and ``make pnr-check UNIT=rx_buf`` read the result. The following table gives it.

==============================  ==================================================================
Figure                          Value
==============================  ==================================================================
Cells, synthesis                202,392 and 176 macros
Netlist slack, synthesis        +126.2 ps (layout estimate +49.9 ps)
Die                             417.58 um x 417.58 um, 40% utilization
Cells, layout                   301,551
Routed nets                     311,957, none unrouted
Router violations               0
Setup, WC and BC                +603.0 ps, +752.0 ps
Hold, WC and BC                 +43.2 ps, +8.4 ps
Hold buffers                    35,612 after the tree, 7,887 after global routing, margin met
Run time                        1,188 s to global routing, 557 s of detailed routing, 659 s from
                                detailed routing to the end, on four cores
Peak memory                     5.6 GB resident in detailed routing, over 10 GiB of address space
``make pnr-check``              Passes
==============================  ==================================================================

The repair of ``syn/hold_repair.tcl`` found no end short of the margin, because the stock repair met it before its cap.

The full size was laid out before this revision on a die of 496.02 um with 240 macros and 295,431 cells (section 4.7), and stopped where detailed routing allocates its grid, under the same 10 GiB address-space limit. The reduced run shows that the router reserves about twice its resident memory as address space, so that limit, and not the memory in use, stopped both runs. Detailed routing needed 1.5 GB resident on the 25,661 um2 core of the inbound bridge and 5.6 GB on the 170,919 um2 core of the reduced receive buffers, which in proportion to the core gave an estimate of 7.6 GB for the full size.

The full size was then laid out by ``make pnr-unit UNIT=rx_buf PNR_CORES=4`` on the RTL of the commit "Share the drop, release and recovery steps of the two FC_INIT link loss tests in one helper", which has no size parameters, with the settings of section 4.10. The router's resident memory was held under 10 GiB and its address space was not limited. The following table gives the result.

==============================  ==================================================================
Figure                          Value
==============================  ==================================================================
Cells, synthesis                301,971 and 240 macros
Netlist slack, synthesis        -58.2 ps at 3 endpoints, ``release_q`` to the write enables of
                                three register files, 31 levels (layout estimate +3.5 ps)
Die                             496.55 um x 496.55 um, 40% utilization
Cells, layout                   429,532
Routed nets                     441,991, none unrouted
Router violations               0
Setup, WC and BC                +590.8 ps, +750.2 ps
Hold, WC and BC                 +21.4 ps, +11.3 ps
Hold buffers                    49,657 after the tree, 5,225 after global routing, margin met
Run time                        1,108 s of flow, 1,256 s with synthesis, on four cores
Peak memory                     7.3 GB resident (7.1 GB in detailed routing), 12.1 GB of address
                                space at the start of detailed routing
``make pnr-check``              Passes
==============================  ==================================================================

The full size therefore needs about 7.3 GB of memory and 21 minutes on a quiet machine, and fails only under a limit on address space. ``make equiv-unit UNIT=rx_buf EQ_CORES=4`` proved its routed netlist equivalent to the full-size RTL (exit 0) in 349 s, with its 240 macros compared at their pins and the reference's ``x`` of an array read and of a constant free to take any value, at a peak of 8.8 GB resident. Its netlist misses setup by 58.2 ps on three paths, which meet after layout, and status follows the netlist slack (section 1.4).

4.12 Run Records and Release Tables
-----------------------------------

Every run of ``make synth``, ``make synth-unit``, ``make pnr-layout``, ``make equiv-unit`` and the three netlist simulations writes ``commit.txt`` into its run folder before the tool starts. The following table gives its lines.

===========  ==================================================================
Line         Content
===========  ==================================================================
``commit``   ``git rev-parse HEAD`` of the work tree
``tree``     ``clean``, ``changed`` or ``unknown``, from
             ``git status --porcelain --untracked-files=no``
``time``     Start of the run, UTC
``changed``  One line for each tracked file that differed from the commit
``end_*``    Commit and tree state when the tool has ended (``end_commit``,
             ``end_tree``)
===========  ==================================================================

A run on a changed tree prints a warning when it starts. The layout check fails a layout when the layout or its unit synthesis was run on a changed tree (section 4.4), and the netlist simulation results repeat the commit and the tree state. The same runs except the netlist simulations also write ``time.txt``, with the wall time and the peak resident memory of the largest process of the run.

``syn/release_tables.py`` writes the result tables of one commit in RST from the run folders ``build/syn/full``, ``build/syn/<unit>``, ``build/pnr/<unit>``, ``build/eq/<unit>`` and ``build/gls/*``. By default it takes every unit of ``syn/asap7.mk``, all five tables and the commit checked out. ``--units``, ``--flows`` and ``--commit`` narrow or change these, and ``--output`` names the file to write. The text it writes says that it was generated and by which script. It exits with code 1, lists every reason and writes nothing when any of the following holds:

- A run folder, a file or a figure is missing, or a figure is not a finite number
- A run names another commit, or was made on a changed tree or one whose state could not be read
- The commit or the tree changed before a run ended, or a run wrote no end record
- A file it reads is older than the start of its run
- A layout started before the synthesis of its unit, an equivalence run before the layout, or a netlist simulation before ``make synth``
- The layout check of a unit could not run to its verdict

The script runs the layout check again for its column. A layout check that ran to its verdict and failed, a difference found by the equivalence checker or a failed simulation is given in the table as a result and does not stop the script. ``syn/test_release_tables.py`` tests the script and the layout check on made-up run folders of one unit, and its 43 cases pass (``python3 -m pytest syn/test_release_tables.py``). No make target and no CI step runs them.

The chain was tried on link control and messages by ``make pnr-unit UNIT=<unit> PNR_CORES=2`` and ``make equiv-unit UNIT=<unit> EQ_CORES=2``, on the commit "Print the commit and tree state of a routed unit in the layout check, and fail when the run names no commit". Both units pass ``make pnr-check`` and are equivalent (exit 0), and hold at the fast corner ends at +16.8 ps and +17.1 ps, below the 20 ps repair margin although ``syn/hold_repair.tcl`` met the margin after the clock tree. Run with ``--units link_ctrl msg --flows synth-unit layout equiv``, the script wrote the three unit tables. Replay was run the same way on the commit "Say that the last line of the layout check names the commit and tree state", with ``syn/hold_repair.tcl`` in the flow. After the clock tree the stock repair inserted 11,499 hold buffers and met the margin (+20.0 ps), and the second repair inserted 68 more, because the detailed placement between them had moved short paths under it. The routed layout passes ``make pnr-check`` with no router violation, setup of +403.7 ps and +1,137.5 ps and hold of +24.7 ps and +11.1 ps at WC and BC, in 282 s on two cores at a peak of 1.3 GB, and it is equivalent (exit 0) in 48 s. The receive data link was run the same way on the commit "Give the commit and tree state of each unit in the summary of make equiv". The stock repair after the clock tree stopped at its cap of 13,789 buffers with hold at -3.2 ps, the second repair inserted 1,697 buffers and met the margin (+20.0 ps), and the repair after global routing met it again with 674 more. The routed layout passes ``make pnr-check`` with no router violation, setup of +1,274.6 ps and +1,549.5 ps and hold of +54.6 ps and +4.3 ps at WC and BC, in 245 s on two cores at a peak of 1.3 GB, and it is equivalent (exit 0) in 44 s. Its fast-corner hold is 2 ps lower than the +6.3 ps of section 4.5, on earlier RTL without the second repair, and about 16 ps of the margin is lost between the repair after global routing and the routed wires. A layout of link control on the commit "Refuse in the release tables a run whose tree or commit changed before it ended, or that wrote no end record, and say so in the layout check", during which a document was edited, ended with ``end_tree changed``, and the layout check stated it. Run with its defaults after the script was committed, it failed, named the whole design, the netlist simulations and the nine other units as missing, and refused the runs of the two units as those of an earlier commit.

4.13 Layouts Under the Constraints of Section 1.2
-------------------------------------------------

Link control, the receive data link and the inbound bridge were laid out by ``make pnr-unit UNIT=<unit> PNR_CORES=3``, one at a time, on the commit "Give the 40 ps hold repair margin in the implementation document" with no change to tracked files. All three passed ``make pnr-check`` of that commit. The following table gives the results, with slacks in ps. The clock latencies are those of the registers on the paths that the report lists.

==============================  ====================  ====================  ====================
Figure                          link_ctrl             dl_rx                 ib_bridge
==============================  ====================  ====================  ====================
Cells, synthesis                889                   58,488                112,995
Netlist slack, synthesis        +433.6                +510.9                +260.8
Die (um)                        76.00 x 76.00         170.77 x 170.77       213.37 x 213.37
Cells, layout                   2,875                 95,995                246,667
Routed nets                     3,167                 97,211                252,720
Unrouted nets, router faults    0, 0                  0, 0                  0, 0
Setup, WC and BC                +488.4, +696.0        +1,189.9, +1,453.3    +365.6, +670.7
Hold, WC and BC                 +59.1, +31.0          +83.4, +19.8          +79.7, +29.6
Recovery, WC and BC             +1,540.3, +1,607.3    +1,223.4, +1,472.6    +997.6, +1,362.8
Removal, WC and BC              +86.2, +102.6         +156.8, +114.8        +210.6, +136.0
Clock latency, WC               125 to 135            213 to 237            218 to 369
Clock latency, BC               65 to 69              122 to 137            143 to 221
Hold buffers: stock repair,     432 (cap), 1,044, 8   13,896 (cap),         26,719 (cap),
``hold_repair.tcl``, after                            14,509, 1,187         72,514, 18,821
global routing
Flow run time, peak memory      57 s, 0.4 GB          226 s, 1.4 GB         603 s, 3.0 GB
==============================  ====================  ====================  ====================

In every unit the stock hold repair after the tree stopped at its cap and ``syn/hold_repair.tcl`` met the 40 ps margin. The fast-corner hold of link control and the receive data link ends at a register that drives an output port (``partner_fc_o``, ``rx_tlp_o``), because their trees are shorter than 150 ps there. The inbound bridge's tree reaches 369 ps at the slow corner, far past 150 ps, and its hold buffers make up about half of its layout cells. Its slow-corner setup slack of +365.6 ps, on a path from the input ``ib_cpl_ready_i``, is about half that of section 4.10. An earlier run of the receive data link with a 20 ps repair margin, on the commit "Fail make synth and make synth-unit on negative setup slack or any failing endpoint" with two document commits made during the run, ended at +0.1 ps of hold at the fast corner on ``rx_tlp_o[1169]``, and the margin was raised to 40 ps after it.

5 Equivalence
=============

Each routed netlist is proved equal to the RTL of its unit at the size it was laid out at, the reduced build for the receive buffers, by ``make equiv-unit UNIT=<unit>`` (``make equiv`` for all). The reference is the RTL as written by synthesis in the same ``make synth-unit`` run that gave the netlist, with the RAM macros as black boxes compared at their pins. The inner stages of that synthesis run guide the proof. The routed netlist holds the cells that placement, the clock tree and hold repair added. Only exit code 0 of the checker counts as a pass. A difference, a run out of time (``EQ_WALL``, 3600 s) or a refused input fails the target.

The proof compares the outputs and the next state of the netlist against the reference, with registers free to be merged or moved, from any power-up state of the netlist that the reference can also take. Where the reference reads past the end of an array or leaves a constant open (an ``x`` in its findings), the netlist may take any value there. That applies to the units marked in the table below. The clock-crossing and glitch guards of the checker are not a sign-off, but the design has one clock.

A deliberately altered copy of the link control netlist, with one AND2 cell changed to an OR2, was reported not equivalent (exit code 1), so the check can fail.

The following table gives the result of each unit that has a routed netlist, by ``make equiv-unit UNIT=<unit>`` on the netlists of sections 4.5 and 4.8. Replay, the transmit queue and the receive buffers are included because their router finished and wrote the netlist, although the layout has the faults of section 4.8. The macros are not counted among the cells.

==========  ============  ===================================  ====================  ========
Unit        Cells,        Reference x may take any value       Result                Run time
            netlist                                                                  (s)
==========  ============  ===================================  ====================  ========
link_ctrl   1,280         No                                   Equivalent, exit 0    6
dl_rx       81,615        Yes, a read past an array end        Equivalent, exit 0    302
tlp_check   50,412        No                                   Equivalent, exit 0    113
msg         108           No                                   Equivalent, exit 0    6
regs        21,986        Yes, two ``parallel_case`` choices   Equivalent, exit 0    105
replay      62,986        No                                   Equivalent, exit 0    204
tx_queue    79,286        No                                   Equivalent, exit 0    41
rx_buf      334,520       Yes, an array read and a constant    Equivalent, exit 0    249
==========  ============  ===================================  ====================  ========

Link control, the receive data link, the TLP checks, messages and registers were checked with ``EQ_CORES=2`` on the netlists of the commit named in section 4.5.

The routed netlist of replay run 6 (section 4.8), on the RTL of the commit "Select the early completion check's close reservation a cycle later from the pass flops", was checked again by ``make equiv-unit UNIT=replay``. The following table gives the result. The layout still has the 22 router faults of section 4.8, which do not touch the netlist.

==========  ============  ===================================  ====================  ========
Unit        Cells,        Reference x may take any value       Result                Run time
            netlist                                                                  (s)
==========  ============  ===================================  ====================  ========
replay      62,012        No                                   Equivalent, exit 0    165
==========  ============  ===================================  ====================  ========

The routed netlists of the units that pass ``make pnr-check`` in sections 4.7 and 4.9, on the 64-word register file, were checked by ``make equiv-unit UNIT=<unit>`` right after their layouts, with ``EQ_CORES=2`` (``EQ_CORES=3 EQ_WALL=2400`` for the outbound tracker, whose 56 macros are compared at their pins). The inbound bridge and the receive buffers have no netlist that passes and were not checked. The following table gives the results, and the run times vary with the load of the shared machine.

==========  ============  ===================================  ====================  ========
Unit        Cells,        Reference x may take any value       Result                Run time
            netlist                                                                  (s)
==========  ============  ===================================  ====================  ========
replay      63,987        No                                   Equivalent, exit 0    352
tx_queue    88,987        No                                   Equivalent, exit 0    254
dl_tx       95,602        Yes, a constant                      Equivalent, exit 0    218
replay (2)  64,043        No                                   Equivalent, exit 0    42
ob_tracker  345,806       Yes, a constant left open            Equivalent, exit 0    1,307
==========  ============  ===================================  ====================  ========

The routed netlist of the second inbound bridge layout of section 4.10 was checked by ``make equiv-unit UNIT=ib_bridge EQ_CORES=4``. The following table gives the result.

==========  ============  ===================================  ====================  ========
Unit        Cells,        Reference x may take any value       Result                Run time
            netlist                                                                  (s)
==========  ============  ===================================  ====================  ========
ib_bridge   117,891       Yes, a constant                      Equivalent, exit 0    92
==========  ============  ===================================  ====================  ========

The routed netlist of the reduced receive buffers of section 4.11 was checked by ``make equiv-unit UNIT=rx_buf EQ_CORES=4`` against the reference of the same reduced synthesis, with its 176 macros compared at their pins. It is equivalent (exit 0) in 236 s, with 301,551 cells and the reference's ``x`` of an array read and of a constant free to take any value. The checker's peak was 6.3 GB resident. The full size is given in section 4.11.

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

``make gls`` was run again on the netlist of the first run of section 2.3 (847,730 cells, 454 macros), from the merged RTL of this revision before its last receive buffer change, and passed. The following table gives the result.

==============================  ==================================================================
Run                             Result
==============================  ==================================================================
Reset, four states              Pass, all 24 control outputs known after reset, 65 s, 7.2 GB
Traffic, compiled               Pass, built in 96 s in 7.1 GB, run 4.8 s
Traffic, four states            Pass, 250 s, 7.1 GB
==============================  ==================================================================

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

The following were not run, or not run to the end, on the current commit, and no figure of this document stands for them:

- Layout of the whole design in one run, which is far past what the flow takes. The 141 cells of the top level between the units and the 4 cells of the reset synchronizer (``make synth``) are in no layout, and their timing is that of synthesis
- Layout of the receive buffers at full size. ``make pnr`` lays out the reduced build (section 4.3), and the full size is synthesized by ``make synth`` only
- Layout of the ten other units with the extraction rules in the estimated parasitics (section 4.2)
- A design rule check of the written layouts (section 4.4)
- Plain ``make gls``, with its default address-space limit of 14 GiB (``GLS_MEMORY_KB``). The current runs used 20 GiB (section 11)
- ``.ci/run`` on two cores. From the core-seconds of the eight-core run on commit 87c1ad9 it is estimated at 2.3 to 2.8 hours, past the 120-minute limit. The eight-core run also takes longer than the half hour aimed at
- The tests of ``syn/test_release_tables.py`` in any make target or in CI (section 4.12)
- Netlist simulation with the routed netlists of the units, and of any netlist after layout
- Netlist simulation with delays. Every run is functional, with the timing of the cell models off
- Traffic on the whole netlist beyond the one write and read each way of section 6, and other seeds
- Timing at the fast corner before layout, since synthesis times one corner
- Recovery and removal of the reset tree from the synchronizer to the units, which no layout builds. Each unit layout times its ``rst_ni`` from the port

8 Runs of the Release Commit
============================

Every unit was synthesized, laid out, checked and proved equal to its RTL, and the whole design was synthesized and simulated as a netlist, on the release commit a702785, from one clean clone with no change to tracked files. The units ran by the single targets ``make pnr PNR_JOBS=2 PNR_CORES=3`` (two units at a time, every unit from one config and one SDC, the receive buffers at the reduced size of ``rtl/top/sizes.mk``) and then ``make equiv EQ_CORES=4``, and the whole design by ``make synth SYN_THREADS=5`` and then ``make gls``. Every unit passes ``make pnr-check``: every net routed, no router violation, and setup and hold slack at or above 0 ps at the slow and fast corners, with 50 ps of clock uncertainty for setup and 20 ps for hold. The lowest hold slack is +9.9 ps, in the outbound tracker at the slow corner, and the lowest setup slack +175.7 ps, in the transmit data link at the slow corner. Every routed netlist is equivalent to its RTL (exit 0), and all three netlist simulation runs pass. ``.ci/run`` passed on a clean clone of the same commit with an empty HOME in 1,565 s on eight cores shared with the layouts. The RTL, the constraints and the layout settings of this commit are those of the earlier release candidate dfcb855, whose runs gave the same cells, slacks, routed nets and results.

The tables of this section are written by ``syn/release_tables.py`` (section 4.12) into ``doc/release_runs.rst``, which is included here.

.. include:: release_runs.rst

9 Runs of the Commit With the Mended Faults
===========================================

The sign-off runs were made on commit 2ab2f23, which holds the second virtual channel, the mended faults of the receive buffers, the read admission, the R side, the transmit arbiter, the packer, the credit gate, the UpdateFC timer, the window decode and the register block, the reworked input paths of the tracker and the receive buffers, and the constraints of section 1.2. They ran from one checkout with no change to tracked files: ``make synth SYN_THREADS=3`` and ``make pnr PNR_JOBS=2 PNR_CORES=3`` side by side, then ``make gls GLS_JOBS=1 GLS_MEMORY_KB=20971520``, and ``make equiv-unit UNIT=<unit> EQ_CORES=3`` for every unit in the order of ``make equiv``. The whole design meets 360 MHz with +1.5 ps and no failing endpoint, with the layout estimate at +7.4 ps (1,166,557 cells). Every routed netlist is equivalent to its RTL, and all three netlist simulation runs pass.

Nine units pass ``make pnr-check`` at both corners, and every unit routes every net with no router violation, with recovery and removal met everywhere. The transmit queues are laid out at 35 % utilization and a placement density of 0.50 (layout configuration), because at 40 % and 0.60 global routing overflowed between the completion payload register files, and pass with WC setup +36.3 ps and hold +82.7 ps at WC and +26.7 ps at BC. The receive buffers miss setup at the slow corner by -16.0 ps, from a ``rx_chk_i`` input port into a start field register of the front, a path of three logic cells and 47 hold buffers that hold repair added for the unit's long clock tree. The outbound tracker misses setup at the slow corner by -2.4 ps, from a ``cq_i`` input port into the completion end check (``u_table.c_end_la_q``), and hold at the fast corner by -7.6 ps, from the end slot register of a chunk ring through one inverter into the write address of one of its register files, whose hold time is 50 ps. Each is one endpoint. Paths into the register-file address pins lose about 47 ps of hold between the global routes and the routed wires (section 4.2). The unit netlists of all three changed units meet the clock (``make synth-unit``): the tracker with +7.5 ps into the ECAM window's last byte register (``u_wr_req.u_decode.ecam_last_q``), the transmit queues with +178.1 ps from ``rx_fc_i`` into a credit gate's available count, and the receive buffers with +166.9 ps.

The following table gives the worst path ending in each unit whose RTL changed since commit e64247b, from the whole-design run.

==========  ==========  ======  =================================================================================
Unit        Slack (ps)  Levels  Worst path
==========  ==========  ======  =================================================================================
ob_tracker  +1.5        34      ``u_rd_req.u_decode.span_len_q`` to the ``s_axi_arready`` output
tx_queue    +74         38      ``u_replay.active_q`` to ``g_vc[0].u_np_mark.count_q``
==========  ==========  ======  =================================================================================

The tables of this section are written by ``syn/release_tables.py`` (section 4.12) into ``doc/signoff_runs.rst``, which is included here.

.. include:: signoff_runs.rst

10 Runs of the Commit With the R Side Line Check
================================================

The outbound tracker was changed after commit 2ab2f23 in three ways: the R side checks every entry of a line of an I/O or configuration read before it walks any of them (Outbound Tracker, section 6.1), the completion stage forms its end offset for both outcomes of its final compare, and the ECAM window decode forms its last byte for either borrow. The layout of the tracker takes its early data wires at six tenths of their delay for the hold repair after global routing (section 4.2). No other unit changed, so the other units keep their results of section 9. The tracker and the whole design were run again on commit e48f365 from one checkout with no change to tracked files: ``make synth-unit UNIT=ob_tracker SYN_THREADS=3``, ``make pnr-layout UNIT=ob_tracker PNR_CORES=3`` and ``make pnr-check UNIT=ob_tracker``, then ``make synth SYN_THREADS=2`` and ``make equiv-unit UNIT=ob_tracker EQ_CORES=3`` side by side, then ``make gls GLS_JOBS=1 GLS_MEMORY_KB=20971520``.

The whole design meets 360 MHz with +28.2 ps and no failing endpoint, with the layout estimate at +10.3 ps (1,159,325 cells), and passes the checks of the synthesis step. Its worst path runs in the R side's pick of a held read, from the picked ID into the slot of the next pick (``u_rdata.pick_id_q`` to ``u_rdata.pick_slot_q``, 40 levels). The tracker passes ``make pnr-check`` at both corners: every net routed with no router violation, setup +72.3 ps and hold +90.2 ps at WC, setup +519.0 ps and hold +30.2 ps at BC, and recovery and removal met. Its worst setup path runs from the ``dl_up_i`` input into the read decode's ID register, and its worst hold path lies between two stages of the R side's ring read. The routed netlist is equivalent to the RTL (exit 0).

The RTL of the completion stage and the ECAM decode was proved equal to that of commit 23e5171 by ``make equiv-rtl UNIT=ob_tracker BASE=23e5171`` on a branch that also restructured two read request paths, which were not taken, so the proof covers the whole unit with those two further changes. The R side change is a change of behaviour and has no such proof.

Synthesis of exactly equal or nearly equal versions of this RTL gave whole-design slacks from -144.5 ps to +28.2 ps (known issues, section 2).

The tables of this section are written by ``syn/release_tables.py`` (section 4.12) into ``doc/tracker_runs.rst``, which is included here.

.. include:: tracker_runs.rst

11 Current Runs
===============

The current runs are those of commit 9a79855, made from one clean clone with no change to tracked files by these targets in turn: ``make synth``, ``make pnr``, ``make equiv`` and ``make gls GLS_MEMORY_KB=20971520``. The RTL and the constraints are those of commit e48f365. The layout of the receive buffers reads the extraction rules into the estimated parasitics before the clock tree and before global routing (section 4.2), and every unit was laid out on this commit and judged by the layout check of section 4.4.

The whole design meets 360 MHz with no failing endpoint and passes the checks of the synthesis step. Every unit netlist meets the clock in its unit run, replay with the least margin, on a path from ``rx_acknak_i`` into the bypass flag of its TLP index. All eleven units pass the layout check at both corners, every routed netlist is equivalent to its RTL (exit 0), and all three netlist simulation runs pass. ``make pnr`` took 2,229 s (37 minutes) on eight cores and wrote 42 GB into ``build/pnr``, 13 GB of it for the receive buffers.

The netlist simulations ran with 20 GiB of address space. Plain ``make gls``, with its default of 14 GiB, was not run, and neither were a two-core ``.ci/run``, a layout of the receive buffers at full size, layouts of the ten other units with the extraction rules, or a design rule check of the written layouts (section 7).

The following table gives the worst path ending in each kept module in the run of ``make synth`` on this commit. A path can start in another unit.

============  ==========  ======  ====================================================  ============================================
Module        Slack (ps)  Levels  Start                                                 End
============  ==========  ======  ====================================================  ============================================
ob_tracker    +28.2       40      ``u_rdata.pick_id_q``                                 ``u_rdata.pick_slot_q``
ib_bridge     +114.7      38      ``u_tx_queue/u_cpl_data.list_rd_q``                   ``g_np[1].u_descq.ram_count_q``
tx_queue      +127.9      41      ``u_dl_rx/u_seq.fc_slot_q``                           ``g_vc[0].cpl_payloads_q``
rx_buf        +182.8      34      ``g_vc[0].p_free_ptr_q``                              ``discard_q``
dl_tx         +199.5      20      ``u_lcrc.s1_sop_q``                                   ``u_lcrc.s2_data_q``
link_ctrl     +228.7      40      ``u_dl_tx/u_pack.wr_q``                               ``resend_q``
regs          +300.1      21      ``apb_paddr``                                         ``prdata_q``
tlp_check     +467.8      21      ``u_ecrc.state_q``                                    ``log_hdr_q``
replay        +485.6      27      ``ackd_seq_q``                                        ``u_read.remain_short_q``
dl_rx         +731.7      31      ``u_seq.next_seq_q``                                  ``u_seq.ack_timer_q``
msg           +2,120.9    6       ``u_regs/u_ctm.clear_q``                              ``intx_q``
rst_sync      +2,585.7    1       ``sync_q[0]``                                         ``sync_q[1]``
Outputs       +59.5       29      ``u_ob_tracker/u_rd_req.check_granule_base_q``        ``s_axi_arready``
============  ==========  ======  ====================================================  ============================================

The deepest path among the 2,000 worst endpoints has 51 levels, from ``u_ob_tracker/u_wr_req.u_decode.span_len_q`` into ``u_ob_tracker/unmapped_q`` (+205 ps). Six modules have a worst path above the depth of section 1.5, and the known issues (section 3) list the deep paths.

The other tables of this section are written by ``syn/release_tables.py`` (section 4.12) into ``doc/estimate_runs.rst``, which is included here.

.. include:: estimate_runs.rst
