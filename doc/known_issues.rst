==========================
frp_root_port Known Issues
==========================

1 Failing Tests
===============

No test of the suite fails on the current design, so ``dv/tests/known_failures.txt``, which marks a test as an expected failure, lists none. The tests of the Max_Payload_Size setting, of reads held while 6,505 posted writes retire and of containment under an address every cycle failed or hung on the design before this revision and pass now (``make test``).

2 Missed Targets
================

The following targets of the requirements are not met. Each figure names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Setup timing of the whole design at 360 MHz, slow corner
     - 0 ps or more
     - -545.6 ps on 258 endpoints on the RTL that lands: replay's TLP index write data, one full-adder cell driving the write data pins of 16 register files with no buffer (7 levels), and the ring of the outbound tracker (-178 ps, 23 levels). Layout estimate +1.0 ps. The run before the last receive buffer change gave -766.0 ps on 45 endpoints, with the early completion check at -48.9 ps instead of the tracker. The best run of this revision gave +6.7 ps with no failing endpoint, on the RTL with the retimed data link units and the 128-word register file (Implementation, section 2.2)
     - ``make synth``
   * - Layout of every unit, every net routed, no router violation, setup and hold met at both corners
     - 0 violations, no negative slack
     - Link control, receive data link, TLP checks, registers, messages, replay, transmit queues, transmit data link and the outbound tracker pass ``make pnr-check``, each on the RTL of the commit the implementation document names. The inbound bridge routes with no violation but misses hold at the fast corner by -5.5 ps (total -4,686 ps) after two attempts. The receive buffers (240 register files, 496 um die) were not detailed-routed, because the router could not allocate its routing grid under the 10 GiB limit of a shared run
     - ``make pnr-unit``, ``make pnr-check``
   * - Equivalence of every routed netlist with its RTL
     - every unit proved
     - Proved (exit 0) for the nine units that pass the layout check. The inbound bridge and the receive buffers have no netlist that passes, and were not checked
     - ``make equiv-unit``
   * - Unit size for layout
     - units past 40,000 cells at a reduced size set by parameters
     - No unit has a size parameter, so every unit was laid out whole
     - ``make pnr-unit``
   * - Logic depth of about 30 levels on every path
     - margin at the slow corner
     - Paths of 35 to 46 levels remain in the outbound tracker, the receive buffers and the receive data link (Implementation, sections 2.3 and 3)
     - ``make synth``, ``make synth-unit``

3 Weaknesses
============

The following weaknesses were found by tests, proofs, synthesis or reasoning and are not fixed.

- Posted TLPs that containment drops between the data link and the posted header queue of the receive buffers, if there are any, are not counted in ``DISCARD_COUNT``. Found by reasoning. The outbound tracker counts the TLPs that a write would still have made at a DL_Up fall by repeating the rules of its segment search, and no assertion ties the two.
- Replay's purge and replay request follow only the last Ack or Nak of a beat. An earlier valid Ack in a beat whose last Ack is invalid purges nothing until the next valid one. Every invalid one is counted as DLPE. The credit gate and replay proofs drive one DLLP a cycle into the first slot, so the per-slot checks of a beat are shown only by ``test_rxerr_design`` and ``test_tl_gaps``.
- A completion that passes the early completion check but breaks the tracker's rules ends its read at once with SLVERR and closes its tag. Such completions sent to many open reads at once, before the tracker has handled the first of each, can still fill the 512-entry completion header queue, and a completion refused then is a fatal Receiver Overflow, counted and logged. Found by reasoning, no test drives it.
- The early completion check keeps its 256 records (5,888 bits) in flops, because seven records are read and eight written each cycle, and it relies on the TLP checker taking exactly two cycles (assertions ``a_ccheck_aligned`` and ``a_ccheck_ok_matches``).
- A TLP that the LPHY has partly taken when DL_Up falls is cut off and never ended, because the transmit interface has no nullify flag. The interface specification (Transmit when DL_Up falls) requires the LPHY to discard it.
- With ``ERR_FCPE`` masked after an initial data value from 1 to 7, a posted TLP or completion that needs more data credits than were advertised waits until containment or a reset. Only ``STARVE_LIMIT`` reports it.
- The transmit queue's IDO cover point cannot be hit at the top level, because every outbound TLP carries the root's ID, so nothing passes by IDO there (``dv/tests/cover_waivers.txt``).
- Coverage merges the instances of a generate loop, so the 16 per-window and 23 per-error cover points each count as one. The per-window hits are shown by ``test_err_design.firewall_every_window``.
- ``s_axi_arready`` waits on the read decode. The layout estimate of ``make synth`` gave -1.2 ps on ``u_rd_req.u_decode.high_q`` to ``s_axi_arready`` in one run, with a netlist slack of +214 ps.
- The inbound firewall needs a request to fit inside one window. Two adjacent windows do not combine.
- The IDO rule of the transmit arbiter looks at every queued posted TLP, younger ones included. This is safe but stricter than the ordering rules require.
- A read split into several TLPs can return OKAY beats followed by error beats in one burst. AXI allows per-beat responses.
- ``MEM_OFFSET`` bits [11:0] are ignored.
- With 8-bit tags a stale completion after its index has been reused cannot be told from a valid one. This is a limit of 8-bit tags.
- The posted payload reader holds four jobs, which must be at least the inbound bridge's write descriptor depth (four). Both unit documents state this, and no assertion checks it.
- Port delays count from the first flip-flop of the block by name. Where that register's clock arrives later than the capturing register's, the input hold check is optimistic by the difference (receive data link: 211.8 ps against 186.6 ps at the slow corner).
- Several source files exceed the guideline of about 600 lines (``frp_ob_tracker_wr_req.sv``, ``frp_ob_tracker_rdata.sv``, ``frp_tx_queue.sv``, ``frp_rx_buf_cpl_check.sv``), though their logic is close to it.
- The unit testbenches of the data link start their functional tests from zero initial values. Only their random-initial-state tests start from random values.
- The QUARANTINE and STARVE_LIMIT checks allow one tick either side, because the tick counter runs free.
- ``UPDFC_INTERVAL`` bounds the UpdateFC gap only on a quiet link, at the larger of the register and 2 cycles (Register Map, section 4), because UpdateFC-P and UpdateFC-NP share one DLLP a cycle. Under traffic an UpdateFC can also wait for an Ack or Nak, for the TLP being sent and for up to 20 queued beats.
- The upper half of ``DISCARD_COUNT`` is not driven to saturation, because containment discards at most the 64 advertised posted headers, so 0xFFFF needs over 1,000 containments. The lower half is (``test_discard_count.discard_count_saturation``).
- The strobe check of the default scoreboard passes over inbound TLPs that containment discarded, so by itself it does not find a dropped write. The byte order check finds it where a test calls ``check_inbound_writes``.
- Ten mutant rows (m07, m17, m18, m19, m23, m30, m31, m32, m39 and m40) are killed only by RTL assertions. No testbench check is shown to see those faults at the ports. Four rows (m09, m13, m22 and m36) are killed only when ``traffic_both_ways`` hangs until its 300,000-cycle watchdog, and they set the length of the mutant step.
- The shared mutant build's control runs only the most used test with no plusarg. The other row tests rely on ``make test`` showing that they pass on the unmutated design.
- Decision S7 of the message rules does not settle Vendor-Defined Type 1 messages routed by address or by ID. The model treats them as unsupported, and no test sends one.
- The credit restart tests (``test_credit_design.restart_*``) were not run against a planted credit fault.
- The interface specification does not say that a TLP refused at the commit of the receive buffers (a Receiver Overflow) stops the TLPs behind it in the same beat. Only the receive buffer document gives that rule. A valid completion refused this way is counted and logged as a Receiver Overflow, and its read ends at the completion timeout with SLVERR (``test_rx_refused.refused_completion_behind_overflow``).
- The replay tail, tracker entry and inbound posted order proofs run at narrowed sizes (1 KiB replay buffer with 16 index entries, 4 tags, 4 outstanding writes, 6-bit stamps), read from a copy of the shared package that the formal target makes, because those units have no size parameters. The replay tail is checked to 12 cycles from reset, which passes the end of the narrowed buffer but not a wrap of the whole pointer range. The posted order proof leaves the firewall, the MSI window and the read split free.
- A completion held in the completion queue of the receive buffers while 2,048 or more posted TLPs pass it and retire is not covered by the ageing of non-posted stamps, and its stamp compare in the tracker would wrap and wait for more posted traffic. Found by reasoning. Whether the completion queue can be held that long was not shown.
- The second term of the containment bound of the Interface Specification (section 9), one cycle for each W beat that writes accepted before containment still owe at T0, is not tested. The writes of ``test_ctm_stream`` are of 64 bytes, one W beat each.
- Read latency (AXI AR to the first DW on the LPHY) is 10 cycles, at the target, since the tracker cuts each read piece a cycle ahead of its issue (``test_tl_outbound.read_latency``). The next change to the read path has no margin.
- The rules that ``CTRL.mps`` changes only with nothing in flight, and that the payload limit is taken once per write or read, are not tested. Every MPS test writes the setting before the link comes up.
- The containment address stream of ``test_ctm_stream`` uses 64-byte memory requests only. I/O, configuration and out-of-window addresses are not in it, and its figures from T0 can be off by a cycle or two.
- The unbounded read order is shown by test at one point only, five reads passed by 6,505 posted writes (``test_read_wait``). Beyond that it rests on the posted order proof, which takes the ageing of the receive buffers as given (``a_rxb_np_stamp_recent`` checks it in simulation).
- The ECRC residue lookup of the TLP checker was moved into stage 1 across a register. It is covered by the ECRC and error count tests and no RTL-to-RTL equivalence run was made.
- Synthesis rebuilds some adders that the RTL writes as parallel-prefix logic as ripple chains where it finds slack. On the tracker's RTL with the B-side head registers, one unit run built the write side's line offset subtract (``u_wr_req.cmd_q`` to ``u_wr_req.line_off_q``) with 55 levels and missed by 18.6 ps, while the runs before and after gave 25 to 44 levels and met (``make synth-unit``). The level count of an adder path therefore depends on the run.
- Synthesis merges registers that hold equal values, so register copies written in the RTL to split a fan-out, such as the three open-TLP flags of the tracker's write path, do not survive. Found by a probe outside the project.
- A synthesis report lists only the five worst paths of each module, so no check covers the level count of every path. Paths above about 30 levels remain in the outbound tracker (write segment search into the posted header queue, the open TLP length and the realigner fill, 34 to 41 levels, the ring credit behind the read admission and behind its own sum, 37 levels, and the timeout scan into the free list, 41 levels, Outbound Tracker, section 10), the receive buffers (commit path into the posted and non-posted queue counts, 35 to 36 levels) and the inbound bridge (``make synth-unit``).
- In unit runs only, paths that start at ports budgeted at a third of the period are short: the registers miss by -23.9 ps at 15 endpoints (``apb_paddr`` to ``u_err.count_q``), the tracker by -17.3 ps at 3 endpoints (``ctm_i`` to ``u_rdata.slot_q``), the transmit data link ``replay_beat_i`` to ``replay_ready_o`` has +80.5 ps and replay's store-beat input, which drives 16 register-file write data pins without a buffer, -1,064 ps. Each meets after layout or in the whole design (``make synth-unit``, ``make pnr-unit``).
- The tracker's chunk ring now has 2,048 slots, and its three RAMs use 32 register files each, 48 more than before. Synthesis does not buffer the nets that drive their address pins, so the unit run misses by -721.0 ps at 384 endpoints (``ctm_i`` to the address pins of the 64 register files of the record and link RAMs, 3 levels), while its layout estimate meets at +30.3 ps (Outbound Tracker, section 10). The layout of the tracker was not run on this RTL (``make synth-unit``).
- No test fills the 2,048 chunk slots of the tracker's ring. The full flag and the claim it counts are checked only by the assertions ``a_ring_full_reg``, ``a_ring_slots_fit`` and ``a_ring_full_no_credit`` in runs that never raise it. Found by reasoning, the slots need 2,048 chunks of one granule held at once, which the 256 tags and the 64-byte split rule appear to exclude, but this was not shown.
- ``tx_tlp_ready_o`` of the transmit data link still depends, through the LCRC stages, on the packer's new-TLP take in the same cycle. Found by reasoning and measured only in the unit run.
- The 1R1W RAM wrapper maps onto ``fakeregfile_64x64``, which doubles the register-file count (225 to 450) and adds about 41,279 um2 by Liberty area against the 128-word register file. ``syn/macro_tracks.tcl`` holds the global router's gcell size (0.57 um) as a constant, so a different router tile size needs it changed.
- Hold at the fast corner ends below the 20 ps repair margin in every unit without macros (lowest +6.3 ps, receive data link) and in the outbound tracker (+0.9 ps, after repair stopped at the flow's buffer limit once), which pass but leave little margin (``make pnr-unit``).
- ``make pnr-check`` does not read the faults that the router leaves out of its count. On the outbound tracker these are 8 contacts between M5 supply straps and the M5 routing blockages over the macro pin edges, which draw no mask shape and are not faults of the layout.
- The compiled netlist build of ``make gls`` fits in a 14 GiB address space only with the top ports alone public, so cocotb cannot read internal nets of the netlist. Netlist simulation is functional only, with cell timing off, and its traffic is one write and read each way on one seed. Each four-state run needs about 7.4 GB.
- Mutant rows m11, m13, m15, m16, m28, m32 and m33 give line numbers their text has moved from. The runner applies each where its text now stands once.

4 Not Built or Not Run
======================

The following parts of the requirements are not built or were not run.

- The data link feature exchange and scaled flow control are not implemented. The advertised credits fit the unscaled fields.
- The whole design was not laid out in one run. ``make pnr`` and ``make equiv`` were not run as single targets, because they would take hours; every unit was run through the unit targets that they call, from the one config and SDC. The layouts and equivalence runs name the commit of their RTL, and several predate the last RTL changes of this revision (Implementation, sections 4 and 5).
- ``make gls`` runs the whole synthesized netlist: from unknown values in four states through reset and through the traffic test, and compiled with random start values through the traffic test. It was run on the netlist of the start of this revision and on that of the merged RTL before its last receive buffer change, and passed on both (Implementation, section 6). Netlists after layout were not simulated.
- ``.ci/run`` took 33 minutes on a clean clone of this revision on 8 cores, with the suite (13 minutes on 6 workers), the mutants (1,654 s on 2 jobs) and the proofs (311 s) side by side. It was not run on a 2-core machine. Its parallel steps took about 145 core-minutes, and the mutant rows that end at the cycle watchdog take about 12 minutes each, so a 2-core run is estimated at about 90 minutes, which is an estimate and not a measurement.
- The top-level tests run in CI on Verilator only. The simulator named in ``tools/`` runs the data link tests through ``make sim-top`` and the formal harnesses through ``make formal-sim-tool``, outside CI.
- No release is declared, because synthesis misses 360 MHz and the inbound bridge and receive buffers do not close layout (section 2).
