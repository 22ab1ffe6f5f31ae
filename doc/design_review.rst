===================================
frp_root_port Design Review Results
===================================

1 Plan Review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported faults with a failing case each. All ten faults were accepted and the plan was changed before the RTL was written. The following table gives each finding, its fix and the test or run that covers it. Test names are those of the top-level suite run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Posted buffer full with the AXI master stalled, then a duplicate TLP written speculatively over the oldest unread write
     - Critical
     - Speculative writes go only into free space. A TLP that does not fit is dropped, and is a receiver overflow if the data link accepted it.
     - ``test_tl_review.rx_full_duplicates_bad_lcrc``
   * - A bit error in Byte Count, Lower Address or Tag sends completion data over another read's region, and four small completions per beat collide in one bank
     - Critical
     - Completions land in an arrival-order ring, written speculatively and committed on a good end, with space reserved at issue.
     - ``test_tl_review.completion_bit_errors``, ``test_tl_review.one_dw_completions_256_reads``
   * - The checker reads a tracker entry before an earlier completion of the same read has been applied, and a poisoned last completion racing the timeout reaches the entry's next owner
     - Critical
     - Every completion check runs in the tracker's single read-modify-write stage, serialized with the timeout scan.
     - ``test_tl_review.poisoned_completion_at_timeout``, ``test_cpl_design.poisoned_last_meets_timeout`` (the last completion reaches the completion stage in the cycle the scan times its entry out)
   * - Poisoned or rejected TLPs are dropped without returning credits, and a rejected non-posted request gets no completion
     - Critical
     - Every TLP dropped after the data link accepted it returns its credits at once. A rejected non-posted request is queued header-only and answered UR.
     - ``test_tl_review.poisoned_and_unsupported_flood``
   * - A read times out while queued for credits, its index is reused and both requests leave with one tag
     - Critical
     - A timed-out queued request is cancelled before the credit gate. An index is freed only after its TLP left or was discarded and a quarantine passed. Generations are 01, 10 and 11.
     - ``test_tl_review.np_credits_withheld_tag8``, ``test_tl_review.np_credits_withheld_tag10``
   * - A firewall-miss write never gets a B response, so fenced completions and reads wait for ever
     - Major
     - A posted TLP retires on its B response, when dropped, or when consumed without AXI.
     - ``test_tl_review.firewall_miss_ordering``
   * - The block alone is reset, or DL_Init times out, while the partner stays DL_Active behind a LinkUp that never falls
     - Major
     - DL_Init is entered only on a rising LinkUp. Leaving reset with LinkUp high raises link-disable. A DL_Init timeout first requests a retrain and raises link-disable at its second expiry (section 6).
     - ``test_dl_linkdown.block_reset_mid_traffic``, ``test_dl_bringup.initfc2_lost_partner_active``
   * - An MSI overtakes the data it announces on one AXI write ID
     - Major
     - An MSI is issued only after every earlier posted TLP has retired. Same-ID write order to memory is an integration requirement.
     - ``test_tl_review.slow_b_msi_and_read_fence``
   * - 256 reads of 64 bytes owe 4,096 R beats, so the containment flush takes far longer than 512 cycles
     - Major
     - Reads are admitted only while 448 R beats or fewer are owed. The completion ring is 32 KiB.
     - ``test_tl_review.containment_256_reads`` (455 cycles)
   * - The second CRC stage folds the carried state, compares, chains four lanes and selects NEXT_RCV_SEQ, about 17 to 19 gate levels
     - Major
     - Sequence checks move to a third stage, and the inbound write budget becomes 10 to 13 of 16 cycles.
     - ``make synth-unit UNIT=dl_rx`` (setup met at the slow corner), ``test_tl_inbound.inbound_write_latency`` (14 cycles)

2 Second Review
===============

A second reading of the plan against the requirements found six more cases. The following table gives each and its outcome in the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - A later posted TLP that is dropped or consumed early advances the retired count past an earlier write whose B is still pending, releasing a read of stale data
     - Critical
     - Posted TLPs retire strictly in arrival order through an in-order done list.
     - ``test_tl_review2.write_read_pme_order``
   * - A completion with a stale tag takes ring space promised to admitted reads, so a valid completion later overflows
     - Major
     - Fixed. The receive buffers match every completion to its request (tag, generation, Requester ID, and the DWs and ring granules it still owes) before its data is committed, and sees every earlier completion of the same read, including those in the same beat and the beat before. A stray is discarded without ring space and counted once as an Unexpected Completion, and a completion takes ring space only out of its own read's reservation. The tracker's completion stage still decides every outcome, serialized with the timeout scan.
     - ``test_tl_closure.stray_completion_burst``, ``test_tl_review2.stray_completion_full_ring``, ``test_cpl_design.strays_full_ring``, ``test_cpl_design.split_reads_with_strays_in_beat``, ``test_cpl_design.late_completion_after_timeout``
   * - Link-disable released before LinkUp falls leaves the link down for good
     - Critical
     - Link-disable is held until LinkUp has been sampled low and is released only while LinkUp is low. Containment does not end before that.
     - ``test_tl_review2.link_disable_slow_link_down``, ``test_regs_ctm.ctm_malformed_auto_restart``
   * - REPLAY_TIMER runs while the link retrains, so REPLAY_NUM rolls over and requests retraining without end
     - Major
     - A new LPHY input, ``lphy_recovery_i``, holds the replay timer and REPLAY_NUM while the link retrains.
     - ``test_tl_review2.long_retrain``
   * - The IDO rule compares requester IDs, so a completion passes an older posted write from the root
     - Major
     - A completion is compared by its Completer ID against the Requester ID of older posted TLPs.
     - ``test_tl_review2.ido_completion_order``
   * - A properly nullified TLP is answered with a Nak and logged as a Bad TLP
     - Minor
     - A TLP with the receive-error flag and an inverted LCRC is discarded with no Nak, no error and no sequence change.
     - ``test_tl_review2.nullified_no_error``, ``test_dl_traffic.nullified_tlps``

3 Review of the Payload Limit, Read Order and Containment Changes
=================================================================

The Max_Payload_Size setting with its payload limit, the read order that holds however long a read waits, and the address hold of the AXI slave during containment were reviewed from their specification and the unit documents alone, apart from their design. The review found three minor faults and no case of data corruption or hang. It also worked the CTRL reset value, the limit boundaries of the write split, the completion split, the InitFC checks, the ageing compare and the drain loop of the address hold through without a fault. The following table gives each finding and its outcome.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Reads received back to back carry one stamp, and the fabric holds the read address until the posted count is 1,279 past it. Each later head is popped before the ageing compare reaches it and leaves with its own stamp, up to 1,594 behind the posted count, so ``a_rxb_np_stamp_recent`` fires in a legal case. The order stays correct
     - Minor
     - A head whose own stamp is 1,280 or more behind the posted count as it leaves takes the aged stamp as well, and the assertion bound is 1,280
     - ``test_read_wait.*`` and ``test_tl_inbound.*`` with the assertion on every request that leaves. The case of 64 reads at one stamp is not driven by a test
   * - Four writes of 256 narrow beats are accepted just before LinkUp is lost and have no W beat yet. With W beats offered without gaps, the last W beat cannot be taken before T0 + 1,023, so containment ends after the 1,024 cycles first stated
     - Minor
     - The bound of the Interface Specification (section 9) is 1,024 cycles from T0 plus one cycle for each W beat that writes accepted before T0 still owe, at most 1,024 more
     - ``test_ctm_owed.*``. With 1,021 W beats owed at T0, containment ends 1,026 cycles after T0 (``ctm_owed_narrow_bursts``)
   * - The interface specification lets an AW and an AR be taken in the same open cycle of containment, while the tracker document said the two registers take addresses in turns
     - Minor
     - Both documents say that an AR and an AW can be taken in the same open cycle, as the RTL does
     - ``test_ctm_stream.*`` (addresses on both channels every cycle), assertion ``a_ctm_one_take``

4 Review of the Completion Order, Size Parameter and Timing Changes
===================================================================

The completion order that holds however long a completion waits, the size parameters of the receive buffers and the retimed units were reviewed from their unit documents by a reviewer who had no part in them, and the faults found while building and testing them were added. The following table gives each finding, its fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - 256 reads of 8 bytes across a 64-byte boundary, R255's second completion held while the other reads return and free their tags, and 133 new reads fill the completion ring. Chunks are released in arrival order, so the consumed chunks of the returned reads stay held behind R255's first one, the chunk ring of 1,024 slots reads full, and R255's second completion waits in the completion queue for ever
     - Critical
     - The chunk ring has one slot per granule of the completion ring (2,048), so the granule credit bounds the chunks, and a completion claims its slot as it is taken from the queue, so the ring reads full only while the credit is zero
     - ``test_cpl_ring_hold.split_read_held_while_ring_laps``, assertions ``a_ring_full_no_credit`` and ``a_ring_slots_fit``
   * - At the reduced size, 256 short reads answered back to back with two one-DW completions each. No credit covers the completion header queue, completions arrive at up to 3.6 a cycle against one a cycle taken, and a queue of 256 entries refuses some as Receiver Overflow
     - Critical
     - The completion header queue keeps its full depth of 512 entries at every size, and elaboration refuses a smaller one
     - ``test_reduced_cpl_burst.reduced_completion_burst``
   * - A completion held in the completion queue while 2,048 or more posted TLPs pass it and retire. The tracker's 12-bit stamp compare wraps, and the read waits for posted TLPs received after it, for ever once they stop
     - Major
     - The completion queue takes marks of its count every 512 posted TLPs and ages the completions a mark covers, and the tracker sets the entry's ordered flag as the completion is written
     - ``test_cpl_hold.*`` (the ring's write slot set ahead from the testbench), proof ``tracker_order``, assertions ``a_rxb_cq_stamp_recent`` and ``a_rd_stays_ordered``
   * - A non-posted request or completion waits at a transmit queue head for credits while 2,048 or more outbound posted TLPs are sent. Its order compare wraps and it waits for posted TLPs queued after it
     - Major
     - Order marks in the non-posted and completion queues of the transmit queues
     - ``test_np_wait.*``
   * - The shortened commit path of the receive buffers compares ring room over half the pointer range, which a reduced ring addressed by the low bits of full-width pointers does not fill, so the reduced build was refused at elaboration
     - Major
     - Room is compared over the ring's own width, and an assertion checks that a written segment ends within twice its ring of the oldest unread granule
     - ``test_reduced_size.*``, assertions ``a_rxb_fit_tree`` and ``a_rxb_ring_span``
   * - The tracker document bounded ``p_retired`` by a rise of one a cycle after a jump, but B responses can move it by hundreds in consecutive cycles
     - Minor
     - The bound of 1,281 is stated from the bridge's issued count, which ``p_retired`` never passes
     - Outbound Tracker, section 4.1
   * - An out-of-window request decoded with DL_Up low matched both the SLVERR and the DECERR rows of the response table
     - Minor
     - DL_Up low and containment rank above an address outside every window (Interface Specification, section 5.3)
     - ``test_ctm_owed.*``, ``test_ctm_stream.*``
   * - Four AWs taken while W is held and ``CTRL.mps`` changed, the limit of the third write undefined, and the point at which a received read takes its limit unstated
     - Minor
     - The write taking W beats is not one of the two queued bursts, and a received read samples the limit at its header decode (Interface Specification, sections 5.2 and 6.2)
     - ``test_mps_change.mps_change_queued_writes``, ``mps_change_read_ar_held``
   * - ``CPL_TIMEOUT`` of 0 had no stated meaning
     - Minor
     - 0 turns the completion timeout off (Register Map, section 4)
     - ``test_cpl_design.cpl_timeout_off``
   * - A burst of up to 256 beats taken in an open cycle of containment after T0 is not counted by the containment bound
     - Minor
     - None. The bound is unchanged and the case is listed among the known issues
     - Not driven by a test
   * - Replay's TLP index write data came from one full adder of the smallest drive on the write data pins of 16 register files (-545.6 ps)
     - Major
     - The 1R1W wrapper can register its write per row of tiles, with a bypass for a read of the address just written, and synthesis builds fan-out trees into macro pins. The synthesis step fails on a relaxed clock, on a logic cell of the smallest drive reaching more than four macros and on a merged register copy
     - ``make synth``, assertion ``a_ram_1r1w_stage_rdata``, the replay tests
   * - APB address to the configuration and error count registers, -184.5 ps in the whole design
     - Major
     - Writes decode the address and hit taken in the setup phase, and the count clear only selects
     - ``make synth``, ``test_regs_*``, ``test_err_design``, assertions ``a_regs_waddr_held`` and ``a_regs_hit_held``
   * - Inbound bridge layout, hold repair stopped at the flow's buffer limit with 13,662 ends short at the fast corner
     - Major
     - A second hold repair after the clock tree with a higher buffer limit (``syn/hold_repair.tcl``)
     - ``make pnr-unit UNIT=ib_bridge``, ``make pnr-check``, ``make equiv-unit``

5 Review of the Release Candidate
=================================

The release candidate was reviewed against the requirements, the known issues and the test plan, and its synthesis was run on the whole design before the commit was fixed. Every rule of the requirements was traced to the top-level tests that drive and check it (Verification, section 9). The following table gives the faults found and their fixes.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - The tracker's write command queue with head and tail pointers put the head select in front of the line offset and page sums (-300.6 ps, 44 levels), and a constant change elsewhere moved the shared open TLP length term to -36.8 ps
     - Major
     - Per-entry sums that the head pointer only selects, the first DW index kept as a register, and a beat start flag instead of setting every position bit at a beat end (Outbound Tracker, section 2.4)
     - ``make synth`` (+222.0 ps), assertions ``a_head_sums``, ``a_lo_index``, ``a_cmd_order`` and ``a_cmd_tail``, the outbound top-level tests
   * - A write address bit of the receive buffers' completion header queue came from an ``OAI21x1`` through the pointer adder and the commit count into the six register files of one bank, against the synthesis step's macro input rule
     - Major
     - A register per bank holds the row of its next entry and drives the write address pins (Receive Buffers, section 4)
     - ``make synth`` check, assertion ``a_cplq_row``, the inbound and completion top-level tests
   * - The discard count sums waited for the read decode of the APB address port (-70 ps in one run)
     - Minor
     - Both sums are formed and the read selects one last
     - ``make synth``, ``test_discard_count``
   * - The response to CRS and reserved completion statuses was given only in the tracker's document, and the model answered SLVERR for every status but SC and UR
     - Minor
     - Interface Specification 5.3 gives each status, a reserved status is handled as UR as the PCI Express base specification requires, all ones included, and the model follows it
     - ``test_crs`` (four tests)
   * - The register block had no mutant row since its rows' lines were gone, and an enabled unit without a row passed the mutant run
     - Minor
     - Rows m45 to m48 chosen by hand, and the mutant run fails on an enabled unit without a row
     - ``make mutants``
   * - A write-one-to-clear of ``ERR_STATUS`` that ignores the byte strobes survived every test
     - Minor
     - New test that clears one byte lane at a time with status bits set in three lanes
     - ``test_regs_ctm.err_status_clear_strobes``, row m48
   * - No test held a completion for credits while more than 2,048 outbound writes passed it
     - Minor
     - New tests with completion header or data credits withheld; on the transmit queues before the order marks they hung
     - ``test_np_wait.cpl_wait_posted_wrap`` and its two variants
   * - The transmit DLLP order of Interface Specification 4.4 had no top-level test, and the new tests find UpdateFCs ahead of Acks and DLLPs after TLP starts within a beat
     - Decided
     - The specification takes the packer's rule and bounds the wait of each DLLP (section 6)
     - ``test_dllp_order.*``

6 Review of the Decided Rules and the Weak Tests
=================================================

Five rules of the block were decided in this revision: the AXI slave width, the transmit DLLP order, the DL_Init timeout, the clock uncertainty for hold and the header log of a completion status. The changed sections of the interface specification (3.3, 4.1, 4.4 and 9) were then reviewed by a reviewer who had no part in them and had the requirements and the changed text. The following table gives the decisions, the faults found in the weak tests of the earlier revision and in that review, and the test or run that covers each.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - The AXI slave is 1024 bits wide, while the requirements ask for 256
     - Decided
     - The width is the block's architecture, because a 256-bit slave at 360 MHz carries less than half of the outbound posted-write rate that the throughput target needs (Architecture, section 10)
     - ``test_tl_perf.throughput_both_ways``
   * - The DLLP order sentence of Interface Specification 4.4 was stricter than the packer's rule
     - Decided
     - The order applies among the packets that can be taken at one packet boundary, a flow control DLLP passed over once goes ahead of the next Ack or Nak, DLLP positions within a beat carry no order, and section 4.4 bounds each DLLP's wait in ready cycles
     - ``test_dllp_order.dllp_order_full_rate``, ``dllp_order_backpressure``, ``dllp_order_tlp_stream``, probes p01 to p04
   * - The DL_Init timeout raised link-disable at its expiry, while the requirements ask it to request a retrain
     - Decided
     - The first expiry of a DL_Init period pulses ``lphy_retrain_o`` and reloads the timer, a second expiry raises link-disable, and a LinkUp loss between them starts over (Interface Specification, section 3.3)
     - ``test_init_timeout`` (seven tests), ``test_regs_ctm.timer_init_timeout``, ``test_dl_bringup.initfc2_lost_partner_active``
   * - The 50 ps clock uncertainty applied to hold as well as setup
     - Decided
     - 50 ps for hold as for setup, as a margin for variation at the fast corner, with the port delays counted from the ``clk_i`` edge and a stated clock tree latency (Interface Specification, section 2.9)
     - ``make pnr``
   * - ``test_cpl_hold`` set the tracker's chunk ring to full from the testbench, which the ring of 2,048 slots refuses, and checked delivery only
     - Minor
     - The tests force the completion queue's handshake with the tracker low between clock edges and check each read's R data behind the writes received ahead of its completion. ``cpl_held_later_writes_held`` releases the queue with the B of later writes held, so that the ageing taken out is seen at the ports
     - ``test_cpl_hold`` (three tests), probes p05, p06, p17 and p18
   * - ``containment_256_reads`` took the 256-request figure with at least 200 reads outstanding, and the held-completion tests of ``test_np_wait`` checked delivery only
     - Minor
     - The first asserts all 256 reads outstanding at the LinkUp loss, and the second checks each outbound completion on the link behind the posted writes queued before it
     - ``test_tl_review.containment_256_reads``, ``test_np_wait`` (three tests)
   * - Mutant row m44 survived under a waiver argued by reasoning alone
     - Minor
     - A proof by induction that the packer with the row applied equals the packer in every reachable state
     - ``make formal`` (job ``pack_m44``)
   * - A burst of up to 256 beats taken in an open cycle after T0 could end containment after the stated bound
     - Minor
     - The bound has a term for the requests taken in the last open cycle, 10 cycles plus their longer burst (Interface Specification, section 9)
     - ``test_ctm_late.ctm_late_burst_after_t0``
   * - ``frp_rx_buf.sv`` and ``frp_ob_tracker_wr_req.sv`` were past the length rule
     - Minor
     - Split into modules along their own boundaries, with no behaviour change
     - the unit and top-level tests, ``make equiv-rtl`` (known issues, section 3)
   * - An InitFC2 set still open when the timer expires blocks the entry to DL_Active, so the block retrains or takes down a link that the partner has finished initialising
     - Major
     - The timer holds at its last count while the entry is pending, and section 4.1 gives the entry condition in port terms
     - ``test_init_timeout.init_held_first_expiry``, ``init_held_second_expiry``, ``init_held_linkup_lost``, assertions ``a_init_pending_no_expiry`` and ``a_init_timer_holds_last``
   * - T0 left out inbound reads issued on the AXI master, so R data held by the fabric ended containment after the bound
     - Major
     - T0 is the latest of the LinkUp loss, the last inbound B and the last R beat of the last inbound read issued
     - ``test_ctm_read_held.ctm_read_held_r``
   * - "Positions within one beat carry no order" also freed the order of TLPs, which must leave in sequence order
     - Major
     - Section 4.4 frees only the position of DLLPs within a beat, and TLPs leave in sequence order
     - ``test_dl_traffic``, the partner's sequence check
   * - The DLLP waits of section 4.4 could not be recomputed from its own breakdown, the interval bound was false at an ``UPDFC_INTERVAL`` of 0, the credit return is not seen at the ports, and the register map gave another queue depth
     - Minor
     - The slot and packer waits are counted from the cycle of the offer, the interval bound applies from 1, the UpdateFC bound also holds from the AXI write that ends a posted TLP, and the register map points to section 4.4
     - ``test_dllp_order`` (three tests)
   * - The requirements ask for Ack and Nak first, and the aged flow control rule puts an UpdateFC ahead of an owed Ack
     - Minor
     - Stated among the departures (Architecture, section 10)
     - ``test_dl_tx_dllp_priority``, ``test_dllp_order``
   * - Containment in DL_Init, a write of ``INIT_TIMEOUT`` at a load edge, a retrain longer than the timeout and the edge at which link-disable falls were not decided
     - Minor
     - Section 3.3 states each, and the register map says that a load of 0 never expires
     - ``test_init_timeout``, by reading the RTL for the rest
   * - The bound held only with ``AUTO_RESTART`` set and did not name a release that meets a trigger, nor when the first W beat must come
     - Minor
     - The conditions of section 9 list both, with W beats owed in every cycle from T0 or from three cycles after an open-cycle handshake
     - ``test_ctm_stream``, ``test_ctm_owed``, ``test_ctm_late``
   * - The whole design on the split RTL missed 360 MHz by -80.4 ps at 68 endpoints, from the copy of the tracker's open flag that drove 97 loads at the head of the segment search
     - Major
     - A fourth copy of the open flag serves the segment stop terms (Implementation, section 2.8)
     - ``make synth`` (+61.5 ps), assertion ``a_open_copies``
   * - ``make pnr`` as the single target stopped every unit in the layout flow, because its ``-k`` reached the flow's make
     - Minor
     - The flow's make gets none of the flags of the make above it
     - ``make pnr``
   * - The register map did not say whether a completion that raises CPL_UR_CA loads the first-error header log, nor what the error field reads after a re-arm
     - Decided
     - Only MALFORMED, ECRC, POISONED, UR and UNEXP_CPL load the log, because the completer has reported the error of its request, and the error field keeps its value after a re-arm as the DWs do (Register Map, section 6.4)
     - ``test_crs`` (six tests)
   * - The LPHY model could record a link-disable or retrain from the block's random outputs before the reset took effect, so two reset tests could pass on that event alone
     - Minor
     - The model takes link events only from a block out of reset, and both tests require the rise of link-disable within three cycles of the reset release
     - ``test_dl_linkdown.link_up_at_reset_release``, ``first_cycle_tlp_after_reset``, probes p07 and p08
   * - The data link unit tests started from zero initial values, so a register that the reset leaves out went unseen
     - Minor
     - Every unit test starts from random initial values on a seed of its own name
     - ``test_unit_dl``
   * - No test reached the write stage bypass of the RAM wrapper in replay's TLP index, and no DLLP order test replayed
     - Minor
     - Replay timing tests Nak the block's TLPs 0 to 20 cycles after each one ends, and a DLLP order test replays 122 times under load
     - ``test_replay_timing`` (three tests), ``test_dllp_order.dllp_order_replay``, probes p03, p13 and p14
   * - Eleven mutant rows were killed only by RTL assertions, and no test was shown to see their faults at the ports
     - Minor
     - The rows were run on copies with the assertions off, and row m31, which no test saw, has a unit test that holds beats on the LPHY port
     - ``dv/mutants/run.py --no-assert`` (Verification, section 7.5), ``test_dl_tx_ready_held_over_beats``
   * - The credit restart tests had not been run against a planted fault, and no test advertised one credit field of a type infinite and the other finite
     - Minor
     - Probes p09 to p12 were planted, and three restart tests advertise mixed fields for P, NP and Cpl. Probe p12 is still seen by no test (known issues, section 3)
     - ``test_credit_design.restart_mixed_infinite`` (three tests), ``restart_during_partial_write``, probes p09 to p12, p15 and p16

7 Review of the Second Virtual Channel
======================================

The addendum for the second virtual channel was reviewed once before design work by a reviewer who had the requirements, the architecture and the addendum. Five serious and three minor faults were reported. All eight were accepted and the addendum was fixed. The following table gives each finding, its fix and the test that covers it. The tests were written from the specification before the VC1 design and pass on it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1. The fabric holds the B of 64 VC0 inbound writes, and a VC0 completion behind them waits at the oldest end of a single completion ring. After 32 KiB of VC1 completions no read of either VC is admitted
     - Serious
     - A completion ring per VC (8 KiB for VC1, in its own tiles), each read reserving space in the ring of its VC (Interface Specification, section 12.5)
     - ``test_vc_targets.vc1_reads_past_held_vc0_b``
   * - V2. The partner withholds VC0 credits while 64 VC0 reads of 512 bytes, or 256 small ones, are queued. They hold the ring, the 448 owed R beats or every tracker entry, and a VC1 read waits at the AR intake until they time out
     - Serious
     - A programmable share of tracker entries and owed R beats is kept for VC1 while it is enabled, reset 32 and 64 (``VC1_SHARE``, Interface Specification, section 12.6)
     - ``test_vc_targets.vc1_isolated_from_vc0_credits``
   * - V3. This side is in VC1 FC_INIT1 when the partner, having recorded this side's VC1 InitFC1, sends a VC1 write. Refusing it Naks every later TLP of both VCs, and acknowledging and dropping it loses it
     - Serious
     - The VC1 receive side is open from the first cycle of VC1 FC_INIT1, and only VC1 transmission waits for the end of negotiation (Interface Specification, section 12.2, and rule 20 of the model checking document)
     - ``test_vc_negotiation.vc1_tlps_in_fc_init1``, ``make model`` (``vc1_negotiation``)
   * - V4. A VC0 and a VC1 completion end in one beat with both queue tails in one bank of a shared banked header store with one write port, and the receive path cannot stall. VC1 posted data in a region of the VC0 store fails the same way
     - Serious
     - One shared completion header queue, because completions wait for order in the tracker and not in that queue, and VC1 posted data in its own tiles
     - ``test_vc_rules.vc_same_beat_four_per_beat``
   * - V5. A VC0 read is outstanding on an AXI ID when a read on that ID with a TC whose VC is still negotiating gets DECERR at once. The first load receives the DECERR and the second the first one's data
     - Serious
     - The DECERR takes its place in the response order of its AXI ID (Interface Specification, section 12.4)
     - ``test_vc_rules.vc_unnegotiated_tc_in_id_order``, ``test_vc_negotiation.vc1_partner_never``
   * - V6. A TC is moved between VCs while its TLPs are in flight. A TLP that the partner sent on VC0 is filed under VC1 here and its credit returned on VC1, so the partner sees space that VC1 lacks
     - Minor
     - The maps can change only while VC1 is disabled, and a write that would change them while VC1 is enabled gets PSLVERR and changes no field (Register Map, section 8.1)
     - ``test_vc_modes.vc_map_write_enabled``
   * - V7. A VC1 3-DW read issued behind queued VC1 posted writes must wait for them, so a read latency of 4 cycles above idle cannot hold while VC1 writes flow
     - Minor
     - The isolation target measures the read with no VC1 write queued ahead of it
     - ``test_vc_targets.vc1_isolated_from_vc0_credits``
   * - V8. The addendum gave outbound payload stores of 16 KiB, against 8 KiB in the RAM table of the architecture
     - Minor
     - The stores are 16 KiB each as the Transmit Queues document gives, and the addendum says so
     - None needed
