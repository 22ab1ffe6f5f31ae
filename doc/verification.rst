======================================
frp_root_port Verification Datasheet
======================================

1 Environment
=============

The top level ``frp_root_port`` is tested in cocotb against a Python link partner, a Python LPHY model and a transaction-level reference model that were written from the Interface Specification and the Architecture specification, without reading the RTL. Every expected value comes from the reference model, from the partner's own data link state, or from memory models that are independent of the design.

The following table lists the parts of the testbench. The Python packages ``frp_env`` and ``frp_model`` are found with ``dv/env`` and ``dv/model`` on the Python path.

=========================  ===============================================================================  ==========================================================
Part                       Source                                                                           Connects to
=========================  ===============================================================================  ==========================================================
LPHY model                 ``frp_env.lphy``                                                                 ``lphy_*`` ports, LinkUp, recovery, link-disable, retrain
Link partner               ``frp_env.partner``                                                              the LPHY model, above it the endpoint
CRC functions              ``frp_env.crc``                                                                  zlib for the LCRC, cocotbext-pcie's CRC16 for DLLPs
Endpoint                   cocotbext-pcie MemoryEndpoint the partner's transaction layer (bus 1, device 0)
AXI master on ``s_axi``    cocotbext-axi AxiMaster                                                          outbound memory, I/O and ECAM accesses
AXI memory on ``m_axi``    cocotbext-axi AxiRam (16 MiB) inbound writes and reads, random backpressure
APB master                 cocotbext-apb ApbMaster                                                          ``apb_*``
Harness and scoreboard     ``frp_env.tb``                                                                   clock, reset, monitors, cycle watchdog
Reference model            ``frp_model``                                                                    expected TLPs, AXI traffic and figures
=========================  ===============================================================================  ==========================================================

The clock is 2778 ps (360 MHz). Every test derives its random streams from its own fixed seed.

2 Models
========

2.1 LPHY Model
--------------

The model packs the partner's packets back to back into 32-DW beats, with at most four starts and four ends per beat, sorted by position and packed from slot 0. It delivers a beat on at most 0.684 of the cycles (an accumulator at the link rate) and drives ``lphy_tx_ready_i`` high on a seeded random 0.684 of the cycles. Transmit beats are unpacked into packets. A framing fault by the block (unsorted or unpacked markers, an end with no start, a DLLP that is not two DWs) is recorded and fails the test. A test can attach port monitors to the model. Each is called with every receive beat at the clock edge that samples it and with every transmit edge, whether ``lphy_tx_ready_i`` was high in it and the beat taken, if any.

LinkUp rises when a test starts the link. When ``lphy_link_disable_o`` rises, LinkUp falls 20 to 200 cycles later and stays low while link-disable is high. LinkUp returns 20 to 200 cycles after link-disable falls. A test can drop LinkUp at any cycle for a given time. A pulse on ``lphy_retrain_o`` raises ``lphy_recovery_i`` for a programmable time (64 cycles by default), during which no beat moves in either direction and LinkUp stays high. The model records every cycle in which ``lphy_retrain_o`` is high and tells the partner when a retrain begins.

The model takes ``lphy_link_disable_o`` and ``lphy_retrain_o`` only in cycles in which ``rst_ni`` is sampled high and the testbench has ended its reset, because until the reset takes effect the outputs hold the random initial values of the simulator. Over a reset the level of link-disable taken last holds. The model records the cycle of every link-disable rise and fall and of every retrain pulse, and the first cycle out of reset after each reset.

2.2 Link Partner
----------------

The partner is a data link layer of its own, with NEXT_TRANSMIT_SEQ, ACKD_SEQ, a replay buffer, REPLAY_NUM, a replay timer (1500 cycles), NEXT_RCV_SEQ, NAK_SCHEDULED, an Ack latency timer (100 cycles) and the DL_Inactive, FC_INIT1, FC_INIT2 and DL_Active states. It advertises P (64, 512), NP (32, 32) and infinite completion credits, or P (1, 32) and NP (1, 1) when tiny credits are asked for. It returns credits 8 cycles after delivery by default and sends UpdateFC on every return, on entering DL_Active and every 2000 cycles.

The partner counts its link-up periods. With ``flush_on_link_down`` set, it drops its queued transaction layer TLPs when LinkUp falls and refuses new ones while LinkUp is low, as the Link Down reset of an upstream port does, so no request or completion of one period is sent in the next.

The partner reports a fault of the block when it sees any of the following:

* a TLP or DLLP with a bad CRC that the partner did not corrupt itself,
* a sequence gap with no bad TLP before it,
* an Ack or Nak naming a sequence number that was never sent,
* a TLP beyond the partner's advertised header or data credits,
* a TLP whose payload is above the partner's MPS, when a test gives the partner one,
* an InitFC value other than P (64, 1024), NP (64, 64) and Cpl (0, 0) on VC0, or P (32, 512), NP (32, 32) and Cpl (0, 0) on VC1, or a scale field set,
* a TLP, or an UpdateFC, before the block has sent any InitFC2 or InitFC1,
* an UpdateFC that moves a limit back or is nonzero for infinite credits,
* nonzero bytes in the sequence DW or after the DLLP CRC.

The following table lists the fault injection hooks.

============================  ============================================================
Hook                          Effect
============================  ============================================================
``tlp_error_rate``            one bit flipped in a TLP sent to the block (bad LCRC)
``dllp_error_rate``           one bit flipped in a DLLP sent to the block (bad CRC)
``dllp_drop_rate``            DLLP dropped
``dllp_repeat_rate``          DLLP sent twice
``rx_tlp_error_rate``         TLP from the block corrupted before the partner checks it
``rx_dllp_error_rate``        DLLP from the block corrupted before the partner checks it
``ack_extra_delay``           Acks held for extra cycles (late Acks)
``nak_storm(n)``              n Naks sent at once
``nullify_count``             next TLPs first sent nullified (inverted LCRC, error flag)
``corrupt_next_tlps``         next TLPs sent with a bad LCRC
``tx_filter``, ``rx_filter``  any drop, repeat or change of a packet in either direction
``send_raw*``                 any packet in any state, ahead of all others
``send_acknak_at``            an Ack or Nak naming a given sequence number, sent at a given
                              cycle ahead of all others
``drop_link`` (LPHY)          LinkUp low at the next cycle
``init_silence``              no InitFC sent in DL_Init, either always or until the first
                              retrain, after which the partner starts again in FC_INIT1
``inject_fc_faults``          next flow control DLLPs of one VC and kind dropped, corrupted
                              or repeated
``send_fc_dllp``              an InitFC1, InitFC2 or UpdateFC of any VC ID, ahead of all
                              others
``hold_credits``              no credit return of one VC until released
                              (``hold_vc1_credits`` for VC1 alone)
``ignore_vc1_credits``        VC1 TLPs sent whatever the block's VC1 credits
============================  ============================================================

The partner and the LPHY packer and unpacker are also run back to back in Python (``dv/tests/test_env_loopback.py``), with errors injected both ways, to show exactly-once delivery across the sequence wrap and that the fault checks do fire. The same file drops LinkUp under traffic in six link-up periods, where each period must deliver a prefix of what was sent, and shows that the link-down rule of ``frp_model.linkdown`` fails on a repeat, a reorder, a cut burst, a write answered OKAY that does not arrive and a TLP sent after its period.

2.3 Reference Model
-------------------

The reference model holds the reset configuration of the block (the windows, root ID 0x0000, 10-bit tags, an MPS setting and MRRS of 512 bytes, RCB of 64 bytes, the data link timers and the advertised credits), the register map with its reset values and access rules, and the targets of the requirements. It reads the partner's initial advertisement from the harness and gives the outbound payload limit of each kind from it and the MPS setting. Its TLP encoder and decoder are independent of cocotbext-pcie and were checked against it. For outbound memory writes it checks that the TLPs carry exactly the enabled AXI bytes in order, each write no larger than the posted payload limit, no TLP crossing 4 KiB, the 3-DW header below 4 GiB and 4-DW above, requester ID, the TC of the AXI request, EP and TD clear and the byte-enable rules. For reads it checks the requested bytes against MRRS and 4 KiB and the 10-bit tag rules. For inbound memory writes it gives the bytes that must reach the AXI master, in arrival order, and the outcome of each write (Malformed above the MPS setting). It also holds the InitFC minimum (8 posted or completion data credits) and the bound on the end of containment (1,024 + W + L cycles from T0, at most 2,316, with T0 the latest of the first cycle with LinkUp sampled low, the last inbound B and the last inbound R beat of the containment). Its DL_Init timeout model (``frp_model.link_control``) follows the edges of the Interface Specification (3.3). It is run on the LinkUp and DL_Up changes seen at the ports and gives the cycle of every retrain request and link-disable rise of the timeout, and the ERR_INIT_TO count, which counts every expiry.

The DLLP schedule model (``frp_model.dl_transmit``) gives the Acks, Naks and UpdateFCs that the block owes on the LPHY transmit interface, from what the ports show. It applies the receive rules of the Interface Specification (4.3) to every TLP at the receive beat that carries its end, with NEXT_RCV_SEQ and NAK_SCHEDULED, and counts the waits of section 4.4 in cycles with ``lphy_tx_ready_i`` high. The following table gives what it owes and checks.

=====================================================  ==========================================================================
Owed or seen                                           Check
=====================================================  ==========================================================================
Accepted TLP                                           Ack or Nak naming it or a later TLP within the larger of ``ACK_LATENCY``
                                                       + 58 and 104 ready cycles
Ack of accepted TLPs only                              not taken before ``ACK_LATENCY`` + 7 cycles from the end of the first TLP
                                                       it covers (sequence check at 4 cycles, offer ``ACK_LATENCY`` + 3 later)
Bad LCRC or sequence number ahead, NAK_SCHEDULED       Nak within 104 ready cycles, not before the offer 6 cycles after the end,
clear                                                  and no other Nak
Every Ack or Nak                                       names a value that NEXT_RCV_SEQ - 1 held before its beat, never behind
                                                       the previous one
UpdateFC-P or -NP taken                                next of the same type within ``UPDFC_INTERVAL`` + 145 ready cycles
Posted TLP whose last byte is written on the AXI       UpdateFC-P carrying its credits within 147 ready cycles of that write,
master                                                 which comes after the return
Every UpdateFC                                         never above the initial credits plus those of the TLPs received, never
                                                       back, none for completions
TLP start after an Ack or Nak is late                  a fault for a new TLP, and any TLP start after a late UpdateFC
=====================================================  ==========================================================================

The credit return itself is internal (Receive Buffers, section 6), so the model counts the UpdateFC wait from the AXI write that ends the TLP. That write follows the last payload read, so the check can only be looser than the bound, never stricter.

2.4 Scoreboard
--------------

The scoreboard records every TLP the partner sends and delivers, and every AXI master write burst (address, length, size, data and strobes). Inbound writes are compared byte by byte, in order, with what the partner sent, so a lost, repeated, reordered or changed byte fails the test. Outbound writes are checked by the reference model, and the endpoint memory and AXI read data are compared with a mirror of the written bytes. At the end of every test the scoreboard also fails on any partner fault, LPHY framing fault, unknown value on a control output after reset, or DL_Up fault, and fails when it ran no check.

A test that runs past its cycle budget fails through the watchdog, and every wait in a test has its own cycle limit.

2.5 Second Virtual Channel
--------------------------

The partner has a VC1 of its own beside VC0 (``enable_vc1(vc_map, credits, at)``), with its own TC/VC map, its own VC1 credits (P (64, 512), NP (32, 32) and infinite completions by default) and receive space, and its own transmit queue. At reset its VC0 map holds every TC and VC1 is disabled, as in a device whose software has set up no VC. A test enables VC1 at a chosen cycle or never. VC1 FC_INIT1 starts once VC1 is enabled and VC0 is DL_Active, with InitFC1 sets of VC ID 1 every 200 cycles. It ends when the block's VC1 InitFC1 or InitFC2 of all three types has been recorded and one set has been sent. VC1 FC_INIT2 ends once FI2 of VC1 is set and one InitFC2 set has been sent, as at the block. LinkUp loss tears VC1 down, and it negotiates again after the next DL_Active while it stays enabled. The partner returns VC1 credits and sends VC1 UpdateFCs on the same rules as on VC0. Its transmit arbiter takes TLPs from the VC0 and VC1 queues by weighted round robin (1 and 1 by default), and a VC with nothing it may send gives its turn away. A TLP is queued on the VC that the partner's map gives for its TC, and a TLP whose TC the map leaves unmapped goes on VC0, so that a test can send what the partner's software never would. By default the partner sends VC1 TLPs only once its VC1 is negotiated. With ``vc1_send_in_init2`` set it sends them from VC1 FC_INIT2 on, as soon as it has recorded the block's VC1 InitFC1.

The partner files every accepted TLP from the block under the VC that its own map gives, and reports a fault of the block when it sees any of the following:

* a TLP whose TC the partner's map leaves unmapped, or a message with a TC other than 0,
* a VC1 TLP before the partner has sent its VC1 InitFC1, or before it has sent a VC1 InitFC2, UpdateFC or TLP that could set the block's FI2 of VC1, or before the block has sent a VC1 InitFC2,
* a VC1 TLP beyond the partner's VC1 header or data credits,
* a VC1 UpdateFC before the block could have negotiated VC1, or one that moves a limit back or is nonzero for infinite credits,
* a flow control DLLP of VC 2 to 7.

Flow control DLLPs of VC1 that arrive while the partner's VC1 is disabled are counted and dropped, because a block with VC1 enabled may send them to a partner that has not enabled it. The rate faults of the fault injection table reach VC1 DLLPs as well.

The reference model (``frp_model.vc``) holds the TC/VC map rule of the Register Map (section 8), the ``VC_CTRL`` write rule, the VC1 state of the Interface Specification (section 12.2) through every mode change of section 12.3, the TC rules of section 12.4 at each port, the VC1 advertisement, the tracker shares of section 12.6, the weighted round robin of section 12.7, the ``VC_DISCARD`` counter, and the per-ID response order of the AXI slave, in which a DECERR takes its request's place. The payload limit of each kind is given per VC from that VC's partner initial data credits. Ordering models are kept per VC, so an inbound read, MSI, INTx change or outbound read's R data waits only for the posted writes of its own VC. The register map model holds ``VC_CTRL`` to ``VC_DISCARD``, errors 23 and 24 and version 0x00010001.

The scoreboard keeps one inbound write order per VC and one outbound write order per TC. Each inbound TLP is filed under the VC that the block's map gives for its TC, and a TLP whose TC is unmapped there is expected nowhere. Every AXI master AW and AR is checked for its ID (0 for VC0 and 1 for VC1, by the block's map of its user field) and its user field, which must be the TC of the TLP whose bytes the write burst starts with, or of an inbound read of that VC covering the read address. cocotbext-axi's RAM model does not record the user fields, so the harness samples them at the ports.

The following table lists the harness calls for VC1 tests. The calls that write registers keep the model map in step with the block.

=======================================================  ===============================================================================
Call                                                     Effect
=======================================================  ===============================================================================
``set_vc_maps(vc0_map, vc1_map)``                        both maps written with VC1 disabled
``enable_vc1(vc0_map, vc1_map, one_write)``              maps and ``vc1_en`` in one APB write, or the maps first
``disable_vc1()``                                        ``vc1_en`` cleared with the maps kept
``set_vc_weights(vc0, vc1)``, ``set_vc1_share(e, b)``    ``VC_ARB`` and ``VC1_SHARE``
``partner_enable_vc1(at, vc0_map, vc1_map)``             partner maps, and its VC1 enabled now or at a cycle
``wait_vc1_negotiated(limit)``                           ``VC_STATUS`` polled until ``vc1_ready``, then the partner's VC1 awaited
``bring_up_vc1(vc0_map, vc1_map)``                       both sides enabled with the same maps, then negotiation awaited
``vc_status()``, ``vc_discard()``, ``error_counts()``    ``VC_STATUS`` fields, ``VC_DISCARD`` and the 25 error counters
``expected_vc_discard(first, last)``                     the model's ``VC_DISCARD`` count of the flow control DLLPs sampled
``axi_write(address, data, tc, awid)``                   outbound write with its TC in ``awuser``, expected on the link
``axi_read(address, length, tc, arid)``                  outbound read with its TC in ``aruser``
``partner_write``, ``partner_read``                      inbound write or read on a TC, on the partner's VC for it
``expect_response(kind, axi_id, allowed)``               every later B and last R beat checked against the order of its ID, after
                                                         ``track_responses()``
``vc_counts()``, ``measure_vc_rates(tlps, flows)``       TLP counts per VC and direction, and their rates over a window
``measure_read_latency(address, tc)``                    AR handshake to the read TLP's first DW on the LPHY, as ``read_latency``
``measure_write_latency(address, data, tc)``             last DW of the write on the LPHY to AWVALID on its VC's ID, as
                                                         ``inbound_write_latency``
=======================================================  ===============================================================================

The expected ``VC_DISCARD`` count is taken from every flow control DLLP with a good CRC that the block samples, against the ``vc1_en`` level that the harness wrote, so a test must keep such DLLPs a few cycles away from its enable writes. The rates count outbound memory write TLPs at the partner and AXI master AWs, over the window in which the slowest flow moves the given number of TLPs, as ``throughput_both_ways`` does. Both latencies are measured with the request alone in flight.

Two partners are also run back to back for VC1 (``dv/tests/test_env_loopback.py``). They negotiate VC1 with InitFC1 and InitFC2 sets dropped, corrupted and repeated, with one side enabled late or never, and again after every LinkUp loss. A random run over eight seeds enables each side at any time in each link-up period under lossy DLLPs and LinkUp loss, and requires that no VC1 TLP crosses without the other side's credits and that both sides are negotiated once both have enabled VC1. The same file checks both VCs exactly once and in order per VC, the weighted shares at 3:1, VC1 traffic while every VC0 credit is withheld, and that each VC1 fault check fires. The model checks of ``dv/tests/test_model_checks.py`` cover the map and ``VC_CTRL`` rules, every mode change, the TC rules at each port, the shares, the arbiter and the response order.

A harness built with ``link_loss`` applies the link-down rule of the Interface Specification (4.4) and the Architecture specification (section 9) on both sides instead, from ``frp_model.linkdown``. The expected traffic is divided into the partner's link-up periods.

* Inbound, every memory write and MSI the partner sent in a period reaches the AXI master exactly once, intact and in order while the period lasts. Once LinkUp has fallen, the writes of that period seen on AXI must form a prefix of what was sent, because a TLP still in the partner's replay buffer, or still queued in the block, may be lost. The prefix must end on an AXI burst boundary, so a burst is never cut short, and a TLP whose first burst was written without its second is counted as torn.
* Outbound, AXI slave writes are issued in order on one VC, and every AXI burst is judged on its own, as the block answers it (Interface Specification, section 5.3). The testbench's AXI master splits a write at 4 KiB boundaries and at 256 beats. The harness's ``follow_bursts()`` reports every AW and B handshake on the AXI slave to the scoreboard, and each AW is taken as the next burst of the oldest write that the bursts before it do not cover, so writes may wait queued in the testbench's AXI master. The memory write TLPs of a burst reach the partner only in the period of its AW handshake, in order, intact and at most once, and form a prefix of the burst's enabled bytes. A burst may be cut short only when its period ended or when it was answered SLVERR, and none of its TLPs may arrive after that SLVERR. A TLP that would pass over a burst with no B response yet is judged once that response has come. Every burst answered OKAY in the period that is still open at the end of the test must arrive whole.
* At the end of a link loss test the bursts of each write must carry exactly its bytes, each burst must have had a B response, and the response that the testbench's AXI master gave for the write must be the last of them that is not OKAY, or OKAY if there is none.

Every link loss harness that the outbound rule judges calls ``follow_bursts()`` before its first write, because a write taken as one burst of the period in which it was issued would be judged wrongly when its bursts fall on both sides of a DL_Up change or of containment. These harnesses are ``test_dl_linkloss``, the link loss tests of ``test_vc_negotiation``, ``vc1_disable_busy``, ``vc1_disable_after_tlp``, ``restart_during_partial_write`` and ``rx_pack_mix_overflow_fatal``. The last three issue no outbound write, so any AW handshake they see is an error. ``vc1_linkloss_negotiated`` and ``vc1_disable_busy`` queue their writes in the testbench's AXI master before the AW handshakes and end with the outbound check. The stream tests of ``test_ctm_stream`` replace the outbound rule with their own check of each write TLP against the bytes written, and report no bursts.

Only ``test_dl_linkloss`` issues writes that the testbench's AXI master splits. The other harnesses write at most 256 bytes inside one 4 KiB page, so for them the burst reports add the pairing of AW and B handshakes and the end checks, not a new case. A split write whose bursts got different responses is reached only by the model checks, because ``test_dl_linkloss`` does not aim its drops at the AW handshakes of a split write and its four tests log none.

The model checks of ``dv/tests/test_model_checks.py`` pass the outbound rule a 1 KiB write split at 4 KiB whose first burst got SLVERR and whose second burst sent its TLPs in the same or the next period, also with the first B response after those TLPs. They show that it fails on a TLP of a burst after that burst's SLVERR, on a split short of a 4 KiB boundary, on a burst that was never seen and on a write response that its bursts do not give. ``dv/tests/test_env_loopback.py`` runs its outbound fault cases with and without burst reports, and passes three writes queued before their AW handshakes.

3 Running the Tests
===================

``make test`` runs ``python -m pytest dv/tests -q -p no:cacheprovider -n JOBS`` with coverage counters on. The pytest entry builds the top once with Verilator into ``build/coverage/verilator`` (``--assert -Wno-fatal --x-assign unique --x-initial unique --output-split 5000 --output-split-cfuncs 2000 --coverage-line --coverage-user``, file list ``rtl/frp_root_port.f``), under a lock so that the workers share one build, and rebuilds only when a source, header or option has changed. Run without the make target, pytest builds into ``build/dv/verilator`` without the counters. Each cocotb test then runs in its own simulator process with ``+verilator+rand+reset+2`` and a seed taken from the CRC-32 of its name, so every test starts from a fixed random state. The result of each test is read from cocotb's results file. A missing results file, a missing test, an error or a skip fails the pytest item, as does a simulator that stops on an RTL assertion.

The data link unit testbenches (``dv/tests/test_unit_dl.py``) build each unit alone with the same Verilator options, without the configuration of forceable nets. Their tests, functional and random-initial-state alike, run with ``+verilator+rand+reset+2`` and the seed of their own name. The reset must therefore bring every register that a check depends on to a known value before the test drives its first input, and the testbench sets no state of the unit itself.

Tests that fail on the current RTL are listed in ``dv/tests/known_failures.txt`` with a one-line reason each. They stay in the suite and are marked as expected failures that are not strict, so a listed test that starts to pass is reported as XPASS without failing the run, and can leave the list. Seven tests are listed on the current design (Known Issues, section 1), and the limits of the marking are given in Known Issues, section 3.

In continuous integration ``.ci/run`` starts ``make test``, ``make mutants`` and ``make formal`` side by side after lint and elaboration. The mutants get a quarter of the cores (``MUTANT_JOBS``, at least one job) and the suite the other cores (``JOBS``, at least one worker). The proofs run two jobs beside them, so while they run the machine carries two jobs more than it has cores. The split is fixed when the run starts.

The same cocotb modules also run on the team's simulator through ``make sim-top`` (Team Tools, section 2), which reads each results file in the same way.

4 Data Link Tests
=================

The following table lists the data link tests at the top level and what each one checks.

================================  ==================================================================================================================================================================
Test                              Checks
================================  ==================================================================================================================================================================
bringup_initfc_exchange           InitFC1 and InitFC2 from the block, its advertised credits, DL_Up only after the partner's FI2 trigger, no Ack or Nak before DL_Active, then a write and read back
lost_initfc                       the first six InitFC DLLPs lost each way, the block resends within ``FC_RESEND`` and comes up
repeated_initfc                   every DLLP from the partner arrives twice, link comes up and carries traffic
partner_ahead_in_fc_init1         UpdateFC and a TLP reach the block in FC_INIT1 and are ignored (the TLP never reaches AXI), credits recorded from InitFC2
linkup_lost_in_fc_init2           LinkUp lost while the block waits in FC_INIT2: DL_Up never rises, and the next bring-up works
linkup_lost_in_partner_fc_init1   LinkUp lost while the partner, hearing no DLLP of the block, waits in FC_INIT1 and the block in FC_INIT2: DL_Up never rises, and the next bring-up works
initfc2_lost_partner_active       partner DL_Active but its InitFC2 and UpdateFC lost: a retrain request at the first expiry of ``INIT_TIMEOUT`` (65,536 cycles) and link-disable at the second, at the cycles of the model, LinkUp high until the link-disable, then both restart
dl_up_fall_latency                LinkUp dropped at six random points, idle and under traffic, DL_Up falls within 4 cycles each time
block_reset_mid_traffic           reset of the block alone with LinkUp held high in mid-traffic: link-disable, LinkUp cycle, both restart, traffic both ways
access_first_cycle_after_reset    AXI read and write and APB read in the first cycle after reset: SLVERR at once while DL_Up is low, no TLP sent
link_up_at_reset_release          LinkUp high as reset ends: link-disable read high 1 to 3 cycles after the first cycle with ``rst_ni`` sampled high (Interface Specification, 1 and 3.3), then the block comes up again
first_cycle_tlp_after_reset       a TLP starting on the first cycle after reset is never written to memory, and link-disable rises within the bound of ``link_up_at_reset_release``
traffic_both_ways                 AXI writes and reads to the endpoint (32-bit and 64-bit BARs, unaligned, 4 B to 1 KiB), 200 DMA writes of 256 B, no replay, Acks purge
sequence_wrap_replay              4200 TLPs each way, bad LCRC on TLP 4094 towards the block and on 4095 from it, replays across the wrap, exactly once
bad_lcrc_and_bad_dllp             2 % bad LCRC and 2 % bad DLLP each way, 1 % dropped and 1 % repeated DLLPs, exactly once, the block Naks
nak_mid_replay                    a second Nak reaches the block while it replays after the first, exactly once
nullified_tlps                    eight nullified TLPs: no Nak, no delivery, the real copies delivered once
nak_storm_and_late_acks           30 Naks at once and Acks held for three replay timeouts, exactly once, replays seen
tiny_partner_credits              partner credits P (1, 32), NP (1, 1), returned after 40 cycles: never exceeded
bad_dllp_crc_from_partner         three Acks with bad CRC: the block replays on its timer until a good Ack
linkloss_seed_1 to _3              24 LinkUp drops each (seeds 7101 to 7103) under AXI writes and reads, DMA writes, DMA reads and MSIs: link-down rule on both sides, one AXI response per request, OKAY or SLVERR by the cycle of the last W beat, no new AXI master burst and no TLP beat on the LPHY with DL_Up low, DL_Up fall within 4 cycles, traffic both ways after every return, and every drop state hit
linkloss_by_traffic               four drops under each kind of traffic alone (outbound writes, outbound reads, DMA writes, DMA reads, MSIs) and under writes both ways, with the checks of the seeded tests, to show which traffic keeps containment from ending
replay_num_rollover_retrain       Acks held on an up link: no retrain request before the fourth timer replay, exactly one with it, REPLAY_ROLL status and REPLAY_TO and REPLAY_ROLL counts from the error model
recovery_holds_replay_num         two timer replays, recovery held for twelve replay timeouts: no replay, retrain request or count change during it, the next replay within one timeout after it, the rollover on the fourth replay in all
partner_replay_num_rollover       the block's Acks lost until the partner's REPLAY_NUM rolls over: inbound writes delivered once, DUP_TLP equal to the copies the partner replayed
replay_buffer_full                Acks held while 512-byte writes fill the replay buffer, then a timer replay of all of it and a bad copy in that replay, so that the partner's Nak purges during the replay: writes delivered once, every copy equal to the first
nak_mid_partner_replay            the block's Acks lost until the partner replays on its timer, a bad copy in that replay: the block's Nak reaches the partner during its replay, BAD_TLP counts one, writes delivered once
replay_row_filled_after_replay     a 3-DW read replayed by the timer, then a write that fills its replay buffer row exactly (and, from a fresh row, one that runs past it): the write sent once before the next replay, every copy of every TLP equal to the first
dllp_order_full_rate              ``ACK_LATENCY`` 4, ``UPDFC_INTERVAL`` 1, 600 inbound writes with one in twelve given a bad LCRC and 150 outbound writes issued one at a time, the LPHY taking every beat: every owed Ack, Nak and UpdateFC within its bound and every Ack and Nak value against the DLLP schedule model (section 2.3), scoreboard both ways
dllp_order_backpressure           the same under random LPHY back-pressure (ready on 0.684 of the cycles)
dllp_order_tlp_stream             the same with the LPHY taking every beat and 800 outbound writes of 512 bytes, 16 in flight, so that a new TLP can start at every packet boundary
dllp_order_replay                 1,200 inbound writes and 1,200 outbound writes (two in three of 512 bytes, 16 in flight), the LPHY taking every beat, the partner giving one in ten of the block's TLPs a bad LCRC and acknowledging after 400 cycles, so that the block replays several TLPs at a time: the checks of the tests above, replays counted at the partner and DLLPs owed over replay beats
replay_timing_one_outstanding     16-byte outbound writes every 6 to 36 cycles, one TLP outstanding, the LPHY taking every beat, 42 Naks 0 to 20 cycles after the end of a TLP naming it or the one before: each replay resends exactly the TLPs due, every copy equal to the first, every TLP delivered once, writes checked by the model
replay_timing_few_outstanding     the same with four TLPs outstanding, writes of 16 to 512 bytes every 2 to 29 cycles, and a third Nak naming the last TLP acknowledged (63 Naks)
replay_timing_backpressure        the same with two TLPs outstanding under LPHY back-pressure (ready on 0.684 of the cycles)
================================  ==================================================================================================================================================================

The replay timing tests start replays at set delays after the block's TLPs, so that a replay can begin just as the newest TLP is stored. The partner's own Acks and Naks are held back, and the test acknowledges each new TLP at the cycle of its end, up to the TLP that lies the set number of TLPs behind it. A trial then sends a Nak at a delay after the end of a new TLP while the outbound writes go on, and is followed by acknowledged TLPs that restore the outstanding count before the next trial. The TLPs resent after the Nak must be those after the named one, in order, up to the newest TLP seen before the first resend, and they must arrive within 400 cycles of the Nak. A Nak that names the newest TLP seen may start no replay. A resend with no Nak owed, a copy that differs from the first one sent, a TLP not delivered and a retrain request fail the test, as do the scoreboard's checks. Each test also counts the reads of replay's TLP index (``u_replay.u_index``) whose address was written in the cycle before, and fails when there is none, since those reads are served from the write stage's bypass.

The following table gives the outcome of the LinkUp loss and replay tests on the current design (``make test``). The first three failed on earlier designs as their last column gives, and pass now.

================================  ========  ==========================================================================================
Test                              Result    Seen
================================  ========  ==========================================================================================
linkloss_seed_1 to _3             pass      earlier: containment never ends after 12 to 14 of the 24 drops of each seed, TLP beats on the LPHY up to 7 cycles after DL_Up fell, AXI master bursts begun before the drop written with some or all strobes low, SLVERR for writes whose last W beat came 1 to 3 cycles before DL_Up fell, AWVALID or ARVALID rising 0 or 1 cycles after DL_Up fell
linkloss_by_traffic               pass      earlier: containment never ends in 2 of 4 drops under DMA writes, DMA reads or MSIs alone, and in none under outbound writes or reads alone
replay_buffer_full                pass      earlier: the replay unit's assertion ``a_room_kept`` stops the simulation as the held TLPs reach the size of the replay buffer
replay_num_rollover_retrain       pass
recovery_holds_replay_num         pass
replay_row_filled_after_replay    pass
partner_replay_num_rollover       pass
nak_mid_partner_replay            pass
================================  ========  ==========================================================================================

The DL_Init timeout tests compare the cycle of every ``lphy_retrain_o`` pulse and every link-disable rise with the DL_Init timeout model, so a pulse of two cycles, a missing or extra expiry or an expiry one cycle early or late fails. They check ``ERR_STATUS`` and ``ERR_COUNT7`` (INIT_TO) against the error model with one event for each expiry, and end with a write and read back and an inbound write after the link has come up. The following table lists them. The first four and the three ``init_held_`` tests are in ``dv/tests/top/test_init_timeout.py`` and use an ``INIT_TIMEOUT`` of 3,000 cycles unless stated.

====================================  ==============================================================================================================================================
Test                                  Checks
====================================  ==============================================================================================================================================
init_timeout_retrain_then_disable     partner silent in DL_Init: one retrain pulse at the first expiry with LinkUp kept high and ``LINK_STATUS.dl_state`` still FC_INIT1, link-disable at the second, two INIT_TO events
init_timeout_retrain_recovers         partner silent until the retrain, then InitFC from FC_INIT1: DL_Active before the second expiry, no link-disable over two more timeouts, one INIT_TO event
init_timeout_linkup_loss_restarts     LinkUp dropped for 300 cycles halfway between the expiries: the next DL_Init gets a retrain at its first expiry and link-disable at its second, three INIT_TO events
init_timeout_zero_never               ``INIT_TIMEOUT`` 0 and a silent partner for 140,000 cycles, more than twice the reset value: no retrain, no link-disable, InitFC1 sets throughout, no INIT_TO event
timer_init_timeout                    all partner DLLPs lost: retrain at the first expiry and link-disable at the second (``test_regs_ctm``)
initfc2_lost_partner_active           the case of the data link table above, at the reset value of ``INIT_TIMEOUT``
init_held_first_expiry                entry to DL_Active pending over the first expiry, with an InitFC2 set held open by ``lphy_tx_ready_i`` low: no retrain, no link-disable, FC_INIT2 during the hold, DL_Up within the window below, no INIT_TO event
init_held_second_expiry               the same over the second expiry after a retrain at the first: one retrain, no link-disable, DL_Up within the window, DL_Up and LinkUp still high two timeouts later, one INIT_TO event
init_held_linkup_lost                 the first expiry held as above, then LinkUp dropped 200 cycles after it: the retrain pulse at the edge at which LinkUp is sampled low, DL_Inactive, no DL_Up, one INIT_TO event
====================================  ==============================================================================================================================================

The ``init_held_`` tests set ``FC_RESEND`` to 16 and hold back the partner's InitFC2 and UpdateFC DLLPs until 300 cycles before the expiry, when an InitFC2 set of the partner is sent. ``lphy_tx_ready_i`` is held low from 1,500 cycles before the expiry to 400 cycles after it. The transmit path holds at most 22 beats of four DLLPs (Interface Specification, 4.4), so it is full well before the partner's InitFC2 arrives, and the InitFC2 set requested next stays open until ready returns. The model is given the entry as pending from 100 cycles after the partner's InitFC2, which allows that long for the receive path to set FI2. The set ends at the earliest in the cycle before the first edge R at which ready is sampled high again, and the entry is never later than the edge at which the LPHY takes the Cpl DLLP of the last InitFC2 set (edge C). DL_Up must therefore be read high in the window from R + 1 to C + 1, and never while ready is low.

The following table gives the outcome of these tests on the design with the DL_Init timeout escalation. Each was run on its suite seed through the pytest entry of ``make test`` with ``-k`` only. The cycles are counted from the cycle after which the LPHY model drove LinkUp high, so an expiry at edge T + 1 of the Interface Specification (3.3) is read T + 3 cycles after it.

====================================  ======  ============================================================================================
Test                                  Result  Seen
====================================  ======  ============================================================================================
init_timeout_retrain_then_disable     pass    retrain 3,003 and link-disable 6,003 cycles after LinkUp, INIT_TO counted twice
init_timeout_retrain_recovers         pass    retrain 3,003 cycles after LinkUp, DL_Up 88 cycles after the retrain, INIT_TO counted once
init_timeout_linkup_loss_restarts     pass    retrain 3,003 cycles after each LinkUp rise, link-disable 6,003 cycles after the second, INIT_TO counted three times
init_timeout_zero_never               pass    no retrain and no link-disable in 140,000 cycles, FC_INIT1 at the end, no INIT_TO count
timer_init_timeout                    pass    retrain 3,003 and link-disable 6,003 cycles after LinkUp
initfc2_lost_partner_active           pass    retrain 65,539 and link-disable 131,075 cycles after LinkUp
init_held_first_expiry                pass    no retrain or link-disable, ready back at edge 3,404, DL_Up read 3,407 cycles after LinkUp, last InitFC2-Cpl at edge 3,425, no INIT_TO count
init_held_second_expiry               pass    retrain 3,003 cycles after LinkUp, ready back at edge 6,404, DL_Up read 6,411 cycles after LinkUp, last InitFC2-Cpl at edge 6,425, INIT_TO counted once
init_held_linkup_lost                 pass    LinkUp dropped 3,203 cycles after LinkUp, retrain read 2 cycles after the drop, DL_Inactive, no DL_Up, INIT_TO counted once
====================================  ======  ============================================================================================

The ``init_held_`` rows come from a run of ``-k test_init_timeout`` on two workers with the build of ``make test``, which has coverage counters. In that run the link control cover point ``cov_init_entry_held`` was hit in all three ``init_held_`` tests and in no other DL_Init timeout test, and ``cov_active_after_hold`` in ``init_held_first_expiry`` and ``init_held_second_expiry`` only. ``make coverage`` was not run on it.

The DLLP order tests check the rule of the Interface Specification (4.4) at the ports. The ports do not show when a DLLP falls due, so an order broken at a packet boundary shows only as a wait beyond its bound, and the positions within a beat are not checked. A test fails on an owed Ack, Nak or UpdateFC taken later than its bound, a new TLP taken after an owed Ack or Nak was due beyond its bound, a TLP taken after an owed UpdateFC was due beyond its bound, an Ack or Nak naming a value that the DLLP schedule model does not allow, a Nak that is not owed and an Ack taken before its latency timer could expire. Once the stimulus has been sent, a late DLLP ends the test without waiting for the traffic to drain. To show that the rule was exercised, each test also asserts at least 50 beats with an Ack or Nak and an UpdateFC (or an Ack or Nak between two UpdateFC beats), at least 20 beats with a DLLP and a TLP start, at least 10 corrupted TLPs with a Nak sent, a wait measured for every kind of owed DLLP and UpdateFCs of both types.

A TLP that reaches the partner with a sequence number not later than the newest one seen is counted as a resend, and a run of resends as one replay. ``dllp_order_replay`` also asserts at least 20 replays, 10 of them of two TLPs or more, 20 resent TLPs of 512 bytes, a replayed TLP start at the LPHY for every resend, and at least 50 replay beats (beats that carry part of a replayed TLP) after which an Ack or Nak is still owed, one with a Nak owed and 20 with a credit return owed. The largest wait of the DLLPs owed over a replay beat is reported apart. The other three tests never make the block replay.

The following table gives the outcome and the largest wait of each kind, in ready cycles, with the bound of the Interface Specification (4.4) in the heading. The figures were measured on the current design by the top-level runner of ``make test`` with the tests selected by name.

===========================  ======  =========  =========  ===============  =================  ================
Test                         Result  Ack (104)  Nak (104)  UpdateFC after   UpdateFC after a   Naks for
                                                           the last of its  return (147, from  corrupted TLPs
                                                           type (146)       the AXI write)
===========================  ======  =========  =========  ===============  =================  ================
``dllp_order_full_rate``     pass    15         9          5                6                  37 for 43
``dllp_order_backpressure``  pass    13         9          5                5                  39 for 46
``dllp_order_tlp_stream``    pass    18         13         21               21                 42 for 47
``dllp_order_replay``        pass    18         14         18               17                 80 for 92
===========================  ======  =========  =========  ===============  =================  ================

In ``dllp_order_replay`` the partner counted 122 replays and 743 resent TLPs, 507 of them of 512 bytes, in runs of 2 to 35 TLPs (94 runs of four). Of the 2,494 replay beats, 642 left an Ack owed, 100 a Nak and 471 a credit return. The largest waits of the DLLPs owed over a replay beat were Ack 18, Nak 12, UpdateFC 14 and UpdateFC after a return 17 ready cycles. The LPHY was ready with no beat inside an open TLP in 591 cycles of replayed TLPs and 890 of new ones, and never more than two cycles within one TLP. The test took 37 s to 85 s of wall time on one core of the shared machine.

The probes p01 to p04 of ``dv/mutants/probes.csv`` are deliberate test bugs of the transmit data link, applied to copies of the RTL by ``dv/mutants/run.py``. The following table gives their outcome on the tests that the table names, and that of the faults of p01 and p03 on ``dllp_order_tlp_stream`` and of p03 on ``dllp_order_replay``, each run from a copy of the table that names that test.

=====  ===========================================  ===========================  ========  ==================================================
Probe  Fault                                        Test                         Outcome   Seen
=====  ===========================================  ===========================  ========  ==================================================
p01    New TLPs taken ahead of an owed Ack or Nak   ``dllp_order_full_rate``     survived  largest waits Ack 15, Nak 10, UpdateFC 7
p02    The same                                     ``dllp_order_backpressure``  survived  largest waits Ack 13, Nak 9, UpdateFC 5
p03    An UpdateFC always taken ahead of an Ack     ``dllp_order_full_rate``     killed    Acks of the first TLPs beyond 104 ready cycles
       or Nak
p04    The same                                     ``dllp_order_backpressure``  killed    Acks of the first TLPs beyond 104 ready cycles
p01    New TLPs taken ahead of an owed Ack or Nak   ``dllp_order_tlp_stream``    killed    UpdateFCs after credit returns beyond 147 and an
                                                                                           Ack beyond 104 ready cycles
p03    An UpdateFC always taken ahead of an Ack     ``dllp_order_tlp_stream``    killed    Acks of the first TLPs beyond 104 ready cycles
       or Nak
p03    The same                                     ``dllp_order_replay``        killed    the first Nak, owed at edge 59, beyond 104 ready
                                                                                           cycles at edge 164
=====  ===========================================  ===========================  ========  ==================================================

The first two tests issue their outbound writes one at a time, 30 cycles apart, so a new TLP is ready at a packet boundary only now and then. The fault of p01 and p02 then holds a DLLP back for the first fragment of one TLP, and every wait stays far inside its bound, which by the Interface Specification (4.4) is no violation. ``dllp_order_tlp_stream`` keeps a new TLP ready at every boundary and fails on that fault. The unmutated build passes ``dllp_order_full_rate``, ``dllp_order_tlp_stream`` and ``dllp_order_replay`` with no plusarg in their runs.

The following table gives the outcome of the replay timing tests on the current design in ``make test``. The last column counts the index reads served from the write stage's bypass.

=================================  ======  ======  ======  ======  =======  ===============
Test                               Result  Cycles  TLPs    Naks    Resends  Bypassed reads
=================================  ======  ======  ======  ======  =======  ===============
``replay_timing_one_outstanding``  pass    10,259  385     42      39       7
``replay_timing_few_outstanding``  pass    13,144  708     63      202      12
``replay_timing_backpressure``     pass    8,624   417     63      169      10
=================================  ======  ======  ======  ======  =======  ===============

The probes p13 and p14 of ``dv/mutants/probes.csv`` take the bypass of the write stage out of the RAM wrapper, p13 in every instance and p14 in replay's TLP index alone. Both fail ``replay_timing_few_outstanding`` at the wrapper's port model assertion ``a_ram_1r1w_stage_rdata`` at about cycle 6,450 of the simulation. The following table gives the outcome of p14 on other tests, run one at a time on the build that ``run.py`` made for p14. The replay tests of ``test_dl_traffic`` and ``test_dl_recovery`` that are not in the table (``sequence_wrap_replay``, ``nak_mid_replay``, ``nak_storm_and_late_acks``, ``bad_dllp_crc_from_partner`` and the six of ``test_dl_recovery``) pass with the fault.

=================================  ========  ===========================================================
Test                               Outcome   Seen
=================================  ========  ===========================================================
``replay_timing_one_outstanding``  killed    ``a_ram_1r1w_stage_rdata`` at about cycle 6,860
``replay_timing_backpressure``     killed    ``a_ram_1r1w_stage_rdata`` at about cycle 5,230
``bad_lcrc_and_bad_dllp``          killed    ``a_ram_1r1w_stage_rdata`` at about cycle 2,790
=================================  ========  ===========================================================

With the simulator's error limit raised, so that the assertion does not stop the run, the tests' own checks fail on p14. In ``replay_timing_few_outstanding`` a replay after a Nak that named the newest TLP seen left out the newest TLP sent before the replay (TLP 414 after Nak 411). In the other two replay timing tests the block sent no new TLP for 4,000 cycles with writes in flight.

The transmit data link unit testbench also has a test that holds beats on the LPHY port, so that the skid register of the beat queue fills behind the output register. The following table gives it.

====================================  ==========================================================================================================================
Test                                  Checks
====================================  ==========================================================================================================================
``test_dl_tx_ready_held_over_beats``  ``lphy_tx_ready_i`` dropped for 1 to 17 cycles in the cycle a new beat is offered, after 0 to 4 further beats, over 2,400 mixed
                                      TLPs and 600 posted writes with Ack, Nak and UpdateFC requests, then five resets and ten DL_Up falls each with a beat held for
                                      1 to 7 cycles: every TLP and DLLP once and in order against the unit model, a held beat unchanged until taken, a beat with no
                                      packet open carrying a start, nothing valid during reset, in the 4 cycles after it with no request, or from a fall until
                                      DL_Init, a withdrawn beat never sent again, and the first beat after reset and after DL_Init starting at DW 0
====================================  ==========================================================================================================================

The test passed on the design in 5 s of wall time (11,518 cycles), with more than 450 drops of one cycle and of several cycles each. With row m31 of the mutant table it failed in both runs of ``dv/mutants/run.py`` on a copy of the table that names it. With the assertions on, ``a_outq_skid_behind_out`` stopped it at the first edge after the first reset. With them off (``--no-assert``), the test's own checks failed in the first cycle after that reset, where a beat was offered that nothing had requested.

4.1 Second Virtual Channel
--------------------------

The following table lists the top-level tests of the negotiation and mode changes of VC1 and what each one checks. The transaction-layer tests of VC1 are in the transaction layer test plan, section 2.16.

=================================================  ======================================================================================================================================================
Test                                               Checks
=================================================  ======================================================================================================================================================
``test_vc_negotiation.vc1_block_enables_first``    The block enables VC1 and waits in FC_INIT1 until the partner enables it 4000 cycles later.
``test_vc_negotiation.vc1_partner_enables_first``  The partner enables VC1 first: its InitFCs are discarded and counted until the block enables.
``test_vc_negotiation.vc1_same_cycle``             Both sides enable VC1 in one cycle.
``test_vc_negotiation.vc1_partner_never``          The partner never enables VC1: pending stays set, VC1 requests get DECERR in ID order, VC0 at full rate.
``test_vc_negotiation.vc1_status_at_once``         VC_STATUS read right after each enable and idle disable, with the link down, in FC_INIT1 and negotiated.
``test_vc_negotiation.vc1_initfc_lost``            The partner's first eight VC1 InitFC1 and InitFC2 DLLPs are lost.
``test_vc_negotiation.vc1_initfc_corrupted``       The partner's first eight VC1 InitFC DLLPs arrive with a bad CRC.
``test_vc_negotiation.vc1_initfc_repeated``        The partner's first six VC1 InitFC DLLPs, its InitFC1 and InitFC2 sets, arrive twice.
``test_vc_negotiation.vc1_partner_fc_faults``      The partner's own fault injection drops, corrupts and repeats its VC1 InitFCs, then its VC1 UpdateFCs.
``test_vc_negotiation.vc1_init1_lost``             Every VC1 InitFC1-P of the partner is lost, so the block records P from InitFC2 (model rule 21).
``test_vc_negotiation.vc1_block_initfc2_lost``     Every VC1 InitFC2 of the block is lost at the partner, which then leaves FC_INIT2 on a VC1 UpdateFC (model rule 22).
``test_vc_negotiation.vc1_updatefc_lost``          The block's VC1 UpdateFCs are lost while the partner's VC1 writes need twice the VC1 credits (model rule 22).
``test_vc_negotiation.vc1_linkloss_init1``         LinkUp lost while the block is in VC1 FC_INIT1, VC1 negotiates after the next DL_Active.
``test_vc_negotiation.vc1_linkloss_both_init1``    LinkUp lost while the block and the partner are both in VC1 FC_INIT1, VC1 negotiates after the next DL_Active.
``test_vc_negotiation.vc1_linkloss_init2``         LinkUp lost while the block is in VC1 FC_INIT2, VC1 negotiates after the next DL_Active.
``test_vc_negotiation.vc1_linkloss_negotiated``    LinkUp lost with VC1 writes held at the AXI master, then VC1 writes up to the VC1 credits (model rule 23).
``test_vc_negotiation.vc1_tlps_in_fc_init1``       Partner VC1 writes arrive while the block is in VC1 FC_INIT1 with VC0 traffic running: each delivered once, in order.
``test_vc_negotiation.vc_fc_other_vcs``            Flow control DLLPs for VC 2 to 7 and for a disabled VC1 are counted in VC_DISCARD and do nothing else.
``test_vc_modes.vc1_disable_idle``                 VC1 cleared while idle: VC_STATUS back to idle only, VC1 TCs unmapped, Malformed and DECERR after.
``test_vc_modes.vc1_disable_busy``                 VC1 cleared with VC1 writes waiting for credits: VC_DISABLE, containment, VC1 still disabled after the restart.
``test_vc1_disable_window.vc1_disable_after_tlp``  VC1 cleared 1 to 14 cycles after the last beat of a VC1 write held at the AXI master: VC_DISABLE and containment each time, none when idle.
``test_vc1_disable_in_flight``                     VC1 cleared 1, 6, 8 and 13 cycles after a VC1 write's receive beat: VC_DISABLE and containment. After a VC0 write: none.
``test_vc_modes.vc_map_write_enabled``             Map writes while VC1 is enabled get PSLVERR and change no field (finding V6).
``test_dllp_order.dllp_order_two_vcs``             VC1 enabled, writes both ways on both VCs: UpdateFCs of both VCs and every owed DLLP within the two-VC bounds.
=================================================  ======================================================================================================================================================

5 Cover Points
==============

The partner, the LPHY model and the test itself count cover points, and every test of the top level writes its counts as one JSON object (cover point name to hit count, every cover point of the partner and the LPHY model present even at zero) to ``<module>.<test>.cover.json`` beside its results file. A name starts with ``partner.``, ``lphy.`` or ``test.`` for the counter that owns it. The file is written when the test ends, whether it passed or not. ``make coverage`` sums the files of the test run with the RTL cover points and fails on a cover point that no test hit. The following table gives the cover points of the partner and the LPHY model.

=============================================  ==================================================================
Cover point                                    Counted when
=============================================  ==================================================================
``lphy.rx_beat_four_starts``, ``_four_ends``   a receive beat carries four packet starts or four packet ends
``lphy.tx_beat_four_starts``, ``_four_ends``   the same on a transmit beat of the block
``lphy.rx_packet_crosses_beat``, ``tx_...``    a packet continues into the next beat
``lphy.retrain_request``                       ``lphy_retrain_o`` pulses with LinkUp high
``lphy.link_disable``                          ``lphy_link_disable_o`` rises
``lphy.link_down_block_inactive``              LinkUp falls with DL_Up low and no containment
``lphy.link_down_block_dl_active``             LinkUp falls with DL_Up high
``lphy.link_down_block_containment``           LinkUp falls with ``contain_o`` high
``lphy.link_down_mid_rx_packet``, ``tx_...``   LinkUp falls with a packet open across a beat
``partner.block_seq_wrap``                     the partner accepts the block's TLP 4095
``partner.block_replay``                       a run of resent TLPs from the block starts
``partner.block_replay_spans_wrap``            such a run covers sequence 4095 to 0
``partner.nak_mid_block_replay``               the partner sends a Nak while the block replays
``partner.partner_seq_wrap``                   the partner sends its TLP 4095
``partner.partner_replay``                     the partner starts a replay
``partner.partner_replay_spans_wrap``          the partner's replay covers sequence 4095 to 0
``partner.nak_mid_partner_replay``             a Nak from the block reaches the partner during its replay
``partner.partner_replay_num_rollover``        the partner's REPLAY_NUM rolls over
``partner.duplicate_from_block``               a duplicate TLP from the block is dropped
``partner.bad_tlp_from_block``                 a TLP from the block fails its LCRC (injected)
``partner.nullified_to_block``                 the partner sends a nullified TLP
``partner.tlp_waiting_on_credit``              a partner TLP waits for the block's credits
``partner.link_down_partner_<state>``          LinkUp falls with the partner in FC_INIT1, FC_INIT2 or DL_Active
``partner.link_down_block_fc_init1``, ``2``    LinkUp falls while the block's own packets show FC_INIT1 or FC_INIT2
``partner.link_down_mid_block_replay``         LinkUp falls during a replay by the block
``partner.link_down_mid_partner_replay``       LinkUp falls during a replay by the partner
=============================================  ==================================================================

The LinkUp loss tests add ``test.drop_<state>`` for each drop state they hit and ``test.drop_kind_<kind>`` for each kind of drop they made. ``rside_io_linkloss`` adds ``test.io_cfg_waiting_at_loss``, ``test.io_cfg_waiting_passed_at_loss`` and ``test.io_cfg_waiting_not_passed_at_loss`` at each loss. Unlike the points of the partner and the LPHY model, a ``test.`` point is written only once the code that counts it has run, so a point whose code no test reaches is missing from the summary rather than unhit. The three points of ``rside_io_linkloss`` are hit only by that test, which is a known failure (Known Issues, section 3).

6 Requirement Targets
=====================

The following table gives the targets of the requirements, the test that measures each one and the figure on the current design. All figures come from ``make test``.

==========================================================  ==============  =======================================  ==========================================
Target                                                      Limit           Test                                     Result on the current design
==========================================================  ==============  =======================================  ==========================================
DL_Up falls after LinkUp drops                              4 cycles        ``dl_up_fall_latency``                   2 cycles in each of 6 drops
256 B posted writes both ways, share of the link TLP rate   at least 95 %   ``throughput_both_ways``                 97.1 % outbound, 99.6 % inbound
Same with 1/1000 bad LCRC and 1/1000 bad DLLP each way      at least 85 %   ``throughput_under_errors``              98.7 % of the error-free rate
3-DW read, AXI AR to first DW on the LPHY                   10 cycles       ``read_latency``                         10 cycles
Inbound write, last DW on the LPHY to AXI AW                16 cycles       ``inbound_write_latency``                14 cycles
256 outstanding reads get AXI errors after LinkUp loss      512 cycles      ``containment_256_reads``                459 cycles
==========================================================  ==============  =======================================  ==========================================

The throughput, latency and containment tests belong to the transaction layer suite in the same folder and use the same environment. The transaction layer test plan gives their measurement points.

DL_Up latency is counted from the first clock edge that samples LinkUp low to the edge after which ``dl_up_o`` is low. The link TLP rate for the throughput targets is taken from ``frp_model.config.link_tlp_rate``: 0.684 beats of 32 DWs per cycle divided by the DWs of a TLP with its sequence DW and LCRC.

Other figures seen by ``make test``: DL_Up rose 19 cycles after LinkUp in bringup_initfc_exchange. The DL_Init timeout figures are in section 4.

7 Deliberate Test Bugs
======================

The table ``dv/mutants/mutants.csv`` holds deliberate test bugs (mutants), one-line faults of the RTL drawn by ``dv/mutants/draw.py`` across the units, about half of them in control logic. They are applied only to copies of the RTL under ``build/mutants``, and the design itself never carries them. ``make mutants`` runs ``dv/mutants/run.py``, which runs the row's test on a build that takes the copy in place of the file. A row is killed when its test fails, through the cycle watchdog included. A build error or a wall-clock time-out (2,400 s a row) is no kill. A row whose test is listed in ``dv/tests/known_failures.txt`` fails on the unmutated design, so it cannot be judged. It is reported as unjudged and is not run. Every unit listed in ``dv/mutants/enabled.txt`` gates the run, which fails on any row that is not killed, unless the row's note starts with ``waived:`` and gives the reason. At most two rows may be waived. An enabled unit without a row in the table also fails the run, because it would gate nothing.

The rows of the top level are applied together to copies of their files, and each row's line in the copy chooses between the faulty and the original text on the row's own plusarg (``+frp_mutant_<id>``). An if condition or the right-hand side of an assignment is chosen whole, so both versions keep the same expression context. The top is built once from these copies, and each row's test runs on that model with its plusarg alone, so exactly one fault is live in a run and no row needs a build of its own. The most used test of these rows also runs on that model with no plusarg, and when it fails no row of that build counts as killed. A row whose line has neither form, and every row of a unit testbench, is applied alone to a copy of its one file and built alone (``run.py --alone`` builds every row that way).

A row leaves the table only when its fault does not build or its line is gone, and a later draw only adds rows. Row m04 left the table because its line is gone from the outbound write request unit, and row m38 was drawn in its place. Rows m08 and m34 left the table with the last merge of the integration, because the condition of m08's line in the containment sequencer gained a term and m34's line in the transmit arbiter now stands at two places. Rows m39 and m40 were drawn in their place. Rows m16, m33 and m38 left the table when the register block's write decode moved to the address of the APB setup phase, because their lines are gone, and rows m42, m43 and m44 were drawn in their place. The new rows fell in other units, which left the register block without a row although ``dv/mutants/enabled.txt`` lists it. Rows m45, m46 and m47 were therefore added outside the draw in the register block, one fault of each kind: the limit register of the memory window decoded at its base's offset in the shared decode function, a write-one-to-clear of ``ERR_STATUS`` that clears the bits written as 0, and an error counter that wraps instead of saturating. The draw skips packages and would give the register block ``traffic_both_ways``, so each of these rows names the existing test that exercises its register. The draw now also counts as taken the line at which a moved row's text stands, because without it the draw took row m02's line a second time. Row m42 stops the retrain request of replay, which the drawn test ``nak_mid_replay`` never raises, so it runs ``replay_num_rollover_retrain`` from its first run. Row m48 was also added outside the draw in the register block. Its write-one-to-clear of ``ERR_STATUS`` takes the write data without the byte strobes, and it names ``err_status_clear_strobes``, which was written for it because no earlier test wrote ``ERR_STATUS`` under a partial strobe while status bits were set.

7.1 Build Time
--------------

A one-line change of the RTL can change the order of the members of the Verilator model's root class. For row m32 it did, both with and without the split below, so every file that includes the root class is compiled again and the compiler cache serves only the Verilator runtime. Built alone, such a row costs a whole build of the model. Before this revision the model also held a few functions of many thousand lines (the coverage set-up alone filled a file of 32,705 lines), which the compiler takes whole and which set the length of every build. The build of the top now splits the generated code with ``--output-split 5000 --output-split-cfuncs 2000``, and the top-level rows share one build as described above.

The following table gives the figures measured while other jobs shared the machine (a load of 15 to 40 on its 8 cores), so they are rough. Every build has the coverage counters of ``make test`` and four compiler jobs. The first builds started from an empty compiler cache of their own.

=============================================================  ==============  ==============  ==========================================
Figure                                                         Unsplit         Split           Measured by
=============================================================  ==============  ==============  ==========================================
First build of the top                                         3,889 s         654 s           the build of ``make test``, run by itself
Build after row m32 is applied alone, warm cache               not measured    898 s           the build of ``make test`` on the copy
Files compiled again for row m32                               every root      every root      the generated files compared with those
                                                               class file      class file      of the unmutated build
One build of all 25 top-level rows behind plusargs             --              732 s           ``make mutants``
Rows m01 to m38 on 2 jobs                                      --              3,104 s         ``make mutants`` with two jobs
``traffic_both_ways``, simulator time on the built model       30.8 s          27.5 s          the test as ``make test`` runs it, both
``throughput_both_ways``, simulator time on the built model    169.0 s         172.6 s         models side by side
=============================================================  ==============  ==============  ==========================================

The unsplit build after row m32 was not run. Its generated root class changed as the split one did, so it compiles every file of the model again, as its first build does. The split changes the simulation time by less than the spread between runs.

7.2 Narrow Tests
----------------

The following table lists the tests written for rows that their drawn test did not catch. They are in ``dv/tests/top/test_sharp.py`` and ``dv/tests/top/test_tl_unsupported.py``.

=======================================  =================================================================================================================  =========
Test                                     Checks                                                                                                             Row
=======================================  =================================================================================================================  =========
release_while_response_held              auto-restart cleared, a fatal error, and a write made while containment waits for release with its SLVERR B held   m08 (left)
                                         at the AXI slave: a release written before the B is taken ends containment once the B has gone
updfc_interval_of_one                    ``UPDFC_INTERVAL`` of 1 on an idle link: each UpdateFC type at most 2 cycles apart (Register Map, section 4)       m03 (left)
posted_data_credits_below_headers        partner credits P (64, 64) returned 400 cycles late, twelve 512-byte writes: never beyond the data credits          m11
inbound_write_partial_first_dw           inbound writes of 1 to 7 bytes at each byte offset of a DW: AXI memory changes only at the written bytes           m01
unsupported_messages                     one message at a time: routing by address or by ID, PME_Turn_Off, Set_Slot_Power_Limit, Unlock, a reserved code,   m28
                                         Vendor-Defined Type 0, and INTx, ERR and PM_PME messages with data, each dropped with its header logged and
                                         ERR_UR counted once, and Vendor-Defined Type 1 with and without data and LTR dropped without an error. Then 400
                                         messages (300 unsupported) with more headers and data credits than the block advertises. No completion, no
                                         INTx, PME or root status, and writes and reads still pass both ways
unsupported_messages_keep_posted_order   a write whose B is held, then unsupported and Vendor-Defined Type 1 messages and a read of the written bytes:      m28
                                         the read's AR waits for the write's B and the read returns the written data
=======================================  =================================================================================================================  =========

The module ``test_tl_unsupported`` also holds ``unsupported_message_reserved_routing``, which sends messages with the reserved routings 110 and 111 (unsupported requests by the Interface Specification, section 7), and ``root_messages_taken``, which sends LTR and PME_TO_Ack (taken without an error). Both pass on the current design.

7.3 Waivers
-----------

Row m44 is waived because it is equivalent to the design. It forces the end flag of a new TLP's beat in the transmit packer, and ``test_dl_tx_random_traffic`` passed with it. A beat that does not end its TLP carries a whole beat, so the forced end can count only where the write position is 0, in a region that the fill does not reach and that holds no end, where one more end still fits. ``make formal-mutants`` proves this with SymbiYosys (smtbmc with Bitwuzla). Its job ``pack_m44`` holds the packer and a copy with the row applied on the same inputs from reset, ties every register of the copy to the original's, and proves by one-step induction that every output and the next value of every register are equal in each reachable state. The lemmas that make the proof inductive are that the fill is the distance from the read region to the write pointer and that a region the fill does not reach holds no start or end. The job passed in 50 s. The same job fails on a copy that forces the end flag to 0 instead, with a difference three cycles after reset in bounded checking. The job reads the row from the table and counts the registers it ties, so it stops when the row's line or the packer's registers change. ``make formal`` runs it after the other proofs, so CI runs it too. Row m03 left the table when the UpdateFC timer stopped testing for an interval of 0, which removed its line.

7.4 Results
-----------

The current table holds 33 rows. It was last run by ``make mutants`` in ``.ci/run`` on commit 87c1ad9, with two jobs beside the suite and the proofs on 8 cores, and 32 rows were killed and m44 survived under its waiver in 2,118 s. The run of commit c611fd2, whose RTL and testbenches are those of the current design, gave the same outcome in 3,369 s. Only the totals of these two runs are recorded, so the table of outcomes below is not theirs.

The table below gives the rows as they stood on the release commit a702785. Rows m11, m30 and m36 are still listed in it but have since left the mutant table because their lines are gone, and so has m03, which is not listed. Rows m49 and m50 of link control were drawn since and are not listed. Both survived their drawn test ``bringup_initfc_exchange``, and they now name ``mps_512_credits_31`` and ``init_timeout_retrain_then_disable``, which were written for them. Both were killed in the runs of commits c611fd2 and 87c1ad9.

In a run on the final RTL of an earlier revision, before rows m42 to m48, every row of that time was run by ``make mutants`` in ``.ci/run``, with two jobs beside the suite and the proofs on 8 cores. The shared build of the 25 top-level rows took 158 s from the compiler cache of the suite's build, and ``traffic_both_ways`` passed on it with no plusarg. The whole step took 1,501 s. Rows m08 and m34 left the table when their lines changed, and rows m39, m40 and m41 were added. Before the first merge, row m28 was also run alone on its own build, and ``unsupported_messages`` killed it there as well.

The following table gives the outcome of each row of the release commit's table, the wall-clock time of its test (and, for a unit testbench row, of its build) in that run, and what ended the test: a check of the testbench, the cycle limit of one wait of the test, the cycle watchdog of the whole test, or an assertion of the RTL. What ended the test was recorded in an earlier run of the rows on the design before the last merges, for m45 to m47 and for m48 in their own runs, and for m41 to m43 it was not recorded.

====  ==========  ========  ======================================  =======  ================  ============================
Row   Unit        Class     Test                                    Time     Outcome           Failed by
====  ==========  ========  ======================================  =======  ================  ============================
m01   ib_bridge   control   ``inbound_write_partial_first_dw``      42 s     killed            wait limit
m02   ob_tracker  control   ``traffic_both_ways``                   10 s     killed            test check
m05   dl_rx       control   ``test_dl_rx_random_traffic``           41 s     killed            test check
m06   ob_tracker  control   ``traffic_both_ways``                   2 s      killed            test check
m07   dl_rx       control   ``test_dl_rx_random_traffic``           23 s     killed            assertion ``a_eop_after_sop``
m09   ob_tracker  control   ``traffic_both_ways``                   503 s    killed            watchdog
m11   link_ctrl   control   ``posted_data_credits_below_headers``   3 s      killed            test check
m13   rx_buf      control   ``traffic_both_ways``                   522 s    killed            watchdog
m14   dl_rx       control   ``test_dl_rx_random_traffic``           15 s     killed            test check
m15   ib_bridge   control   ``inbound_read_sizes``                  2 s      killed            test check
m17   msg         datapath  ``traffic_both_ways``                   2 s      killed            assertion ``a_msg_intx_cause``
m18   replay      datapath  ``nak_mid_replay``                      2 s      killed            assertion ``a_no_start_empty``
m19   tx_queue    datapath  ``traffic_both_ways``                   8 s      killed            assertion ``a_txq_fmt_load_beats``
m22   ob_tracker  datapath  ``traffic_both_ways``                   594 s    killed            watchdog
m23   rx_buf      datapath  ``traffic_both_ways``                   7 s      killed            assertion ``a_ring_one_writer``
m24   dl_rx       datapath  ``test_dl_rx_random_traffic``           17 s     killed            test check
m25   msg         datapath  ``pme_message``                         13 s     killed            wait limit
m28   tlp_check   datapath  ``unsupported_messages``                19 s     killed            test check
m30   ob_tracker  datapath  ``traffic_both_ways``                   11 s     killed            assertion ``a_ring_consume_live``
m31   dl_tx       control   ``test_dl_tx_ready_held_over_beats``    6 s      killed            assertion ``a_outq_skid_behind_out``
m32   rx_buf      control   ``traffic_both_ways``                   10 s     killed            assertion ``a_ring_one_writer``
m35   rx_buf      control   ``traffic_both_ways``                   12 s     killed            test check
m36   tx_queue    datapath  ``traffic_both_ways``                   608 s    killed            watchdog
m37   ob_tracker  datapath  ``traffic_both_ways``                   11 s     killed            test check
m39   dl_rx       control   ``test_dl_rx_random_traffic``           17 s     killed            assertion ``a_eop_after_sop``
m40   msg         datapath  ``traffic_both_ways``                   2 s      killed            assertion ``a_msg_intx_down``
m41   ib_bridge   control   ``read_behind_slow_b_and_drops``        11 s     killed            not recorded
m42   replay      control   ``replay_num_rollover_retrain``         9 s      killed            not recorded
m43   ob_tracker  control   ``traffic_both_ways``                   7 s      killed            not recorded
m44   dl_tx       datapath  ``test_dl_tx_random_traffic``           1 s      survived, waived  --
m45   regs        control   ``regs_write_strobes``                  2 s      killed            unique case of the read mux
m46   regs        datapath  ``err_bad_lcrc_correctable``            3 s      killed            test check
m47   regs        datapath  ``counter_saturation``                  27 s     killed            test check
m48   regs        datapath  ``err_status_clear_strobes``            5 s      killed            test check
====  ==========  ========  ======================================  =======  ================  ============================

In the last run, on the release commit a702785, 34 of the 35 rows were killed and m44 survived under its waiver (``make mutants`` in ``.ci/run``, two jobs, 1,489 s, with 27 rows on one shared build). On the release candidate before it the same rows gave the same outcome in 1,782 s, with m31 still on ``test_dl_tx_random_traffic``. In the run before that, on the final RTL of the previous revision, 30 of the 31 rows were killed (one job, 2,309 s). The times in the table for rows m42 to m44 are from that earlier run, those of rows m45 to m48 from their own runs given below, and those of the other rows from the run before it. Every unit is listed in ``dv/mutants/enabled.txt``, and ``make mutants`` passed on the release candidate. In the earlier run the register block had no row, so it gated nothing there, and the run now fails on an enabled unit without a row. Row m28 clears the unsupported flag of the TLP checker at its end stage. It survived ``err_unsupported_request``, whose non-posted requests still get UR from the inbound bridge with the fault, so the row now runs ``unsupported_messages``, which fails with it because no message is counted, logged or dropped as unsupported.

Ten rows of that table (m07, m17, m18, m19, m23, m30, m31, m32, m39 and m40) were killed by assertions of the RTL, which stopped the simulation before any check of the testbench. Section 7.5 gives the run of these rows with the assertions off, in which a test sees each of them at the ports. The four rows whose test hung until the 300,000-cycle watchdog (m09, m13, m22 and m36, which has since left the table) took 503 to 608 s each and set the length of the step. No row came near the wall-clock limit of 1,200 s a row of that run, which is now 2,400 s.

Rows m45 to m47 were run after it by ``dv/mutants/run.py --unit regs --jobs 2``, on a shared build of the three rows that took 207 s, and all three were killed in 238 s. On the same build with no plusarg ``err_bad_lcrc_correctable`` passed as the run's control, and ``regs_write_strobes`` and ``counter_saturation`` passed when each was run there the same way. With row m45 the selects of ``MEM_BASE`` and ``MEM_LIMIT`` are both asserted at offset 0x040, and the unique case of the read mux stopped the simulation at the first such read, before any check of the testbench. With row m46 the write of 1 to bit 0 of ``ERR_STATUS`` left that bit and ``err_cor_o`` set, and the test's check of status and levels failed. With row m47 the BAD_DLLP counter wrapped past 0xFFFF at up to four errors a beat and read 0x4 after 65,540 bad DLLPs, where 0xFFFF was expected. The assertion ``a_err_count_saturates`` did not fire, because the counter stepped over 0xFFFF and the assertion only checks a counter that holds it. A fourth fault, a write-one-to-clear of ``ERR_STATUS`` that ignores the byte strobes, survived ``regs_write_strobes`` when it was run once the same way, because that test writes ``ERR_STATUS`` only while no error is recorded.

That fault is now row m48. It was run alone by ``dv/mutants/run.py m48 --jobs 1``, on a shared build of the one row that took 45 s from the compiler cache, and was killed in 5 s. On the same build with no plusarg ``err_status_clear_strobes`` passed as the run's control. The test sets BAD_DLLP, POISONED and NULLIFIED, one status bit in each of bytes 0, 1 and 2, and writes all ones to ``ERR_STATUS`` under the strobe of byte 1 first. With the fault that write cleared every bit, so the status read 0x000000 where 0x400002 was expected and ``err_cor_o`` fell, and the test's check of status and levels failed. The same test passed on the design (``err_status_clear_strobes`` run alone with ``-n 2``). Row m48 changes the same line as row m46, so when both run, the shared copy already holds m46's form of the line and m48 is applied alone to its own copy and built alone. In ``dv/mutants/run.py --unit regs --jobs 1`` the four rows of the register block were all killed in 328 s, m45 to m47 on a shared build of 149 s and m48 on its own build of 138 s, and ``err_bad_lcrc_correctable`` passed on the shared build with no plusarg.

Probes p05 and p06 of ``dv/mutants/probes.csv``, deliberate test bugs run outside the make targets, take the stamp ageing of the receive buffers' completion queue out (``cpl_mark_ripe`` stuck at 0), p05 under ``cpl_held_writes_continue`` and p06 under ``cpl_held_writes_stop``. ``FRP_MUTANT_TABLE=dv/mutants/probes.csv python3 dv/mutants/run.py p05 p06 --jobs 2`` killed both (491 s on two jobs, p05 on the shared build and p06 built alone, since it changes the same line), and ``cpl_held_writes_continue`` passed on the shared build with no plusarg. With the fault the receive buffers' assertion ``a_rxb_cpl_mark_young`` stops both tests during the hold, at about 10.6 us of simulated time. That is a kill by an assertion of the RTL, so it is not shown that the tests' own order checks see the fault at the ports. With the assertions off both tests pass with the fault (section 7.5).

7.5 Faults at the Ports
-----------------------

Rows m07, m17, m18, m19, m23, m30, m31, m32, m39, m40 and m45 and probes p05 and p06 were killed only by checks inside the RTL, which stop the simulation before any check of the testbench. They were run again as deliberate test bugs on copies built with the assertions off, to show which of these faults a test sees at the ports. ``dv/mutants/run.py --no-assert`` defines ``FRP_NO_ASSERT``, which empties the assertion macros, and turns the simulator's unique and priority case checks off in every build of the run. Its copies and builds are kept under ``build/mutants_noassert`` (``build/probes_noassert`` for the probes), apart from those of ``make mutants``, which is unchanged. The run is repeated with the following commands, and the outcome line of each run ends with "assertions off".

.. code-block:: sh

   python3 dv/mutants/run.py --no-assert m17 m18 m19 m23 m30 m32 m40 m45 m07 m39 m31 --jobs 1
   FRP_MUTANT_TABLE=dv/mutants/probes.csv python3 dv/mutants/run.py --no-assert p05 p06 --jobs 1

A row that survived its own test was then run on other tests of its unit from a copy of the table that names that test, on the shared build with the row's plusarg for a top-level row and on its own build for a unit testbench row. In a first run the case checks were still on, and the unique case of the register read mux stopped row m45 again, so the option now turns them off as well. The table gives the second run, in which every other row and probe had the outcome and cycle of the first. Its shared build of the eight top-level rows took 166 s, the rows took 474 s on one job, and ``traffic_both_ways`` passed on that build with no plusarg. The probes took 490 s, and ``cpl_held_writes_continue`` passed on their shared build with no plusarg.

The following table gives each run. The cycle is the simulated cycle at which the test failed or ended, at 2.778 ns a cycle in the top-level tests and 10 ns in the unit testbenches, and the time is the wall-clock time of the test with its build where the row was built alone.

====  ============================================  ========  =================================================================  =======  =======
Row   Test                                          Outcome   Seen by                                                            Cycle    Time
====  ============================================  ========  =================================================================  =======  =======
m07   ``test_dl_rx_random_traffic``                 killed    model compare, end header of slot 0 at output cycle 8              379      31 s
m17   ``traffic_both_ways``                         survived  --                                                                 7,303    9 s
m17   ``intx_messages``                             killed    test check, ``intx_o`` changed before the earlier write had its B  466      7 s
m17   ``error_messages``                            survived  --                                                                 452      5 s
m18   ``nak_mid_replay``                            killed    wait watchdog, outbound writes not at the partner in 100,000       100,096  115 s
                                                              cycles
m19   ``traffic_both_ways``                         killed    scoreboard, read data of 256 bytes against the mirror              5,089    14 s
m23   ``traffic_both_ways``                         killed    scoreboard, read data of 256 bytes against the mirror              5,055    18 s
m30   ``traffic_both_ways``                         killed    response check, read answered with SLVERR                          5,055    15 s
m31   ``test_dl_tx_random_traffic``                 survived  --                                                                 1,304    9 s
m31   ``test_dl_tx_throughput_random_ready``        survived  --                                                                 1,659    6 s
m31   ``test_dl_tx_reset_mid_traffic``              survived  --                                                                 110      6 s
m31   ``test_dl_tx_dl_up_fall``                     survived  --                                                                 623      5 s
m31   ``test_dl_tx_ready_held_over_beats``          killed    test check, ``lphy_tx_valid_o`` high after reset with nothing      8        6 s
                                                              requested
m32   ``traffic_both_ways``                         killed    scoreboard, read data of 64 bytes against the mirror               5,099    25 s
m39   ``test_dl_rx_random_traffic``                 killed    model compare, end markers at output cycle 15                      379      17 s
m40   ``traffic_both_ways``                         survived  --                                                                 7,303    34 s
m40   ``intx_messages``                             killed    test check, ``intx_o`` changed before the earlier write had its B  466      6 s
m40   ``intx_status_register``                      killed    wait watchdog, ``intx_o`` of 0x2 not seen in 5,000 cycles          5,050    15 s
m45   ``regs_write_strobes``                        killed    response check, PSLVERR on the write of ``MEM_LIMIT_LO``           159      9 s
p05   ``cpl_held_writes_continue``                  survived  --                                                                 19,432   28 s
p06   ``cpl_held_writes_stop``                      survived  --                                                                 15,468   264 s
====  ============================================  ========  =================================================================  =======  =======

Every one of the eleven rows is seen at the ports, eight by their own test, m17 and m40 by ``intx_messages`` and m31 by ``test_dl_tx_ready_held_over_beats``, which is now its test in the mutant table. Row m31 survived the four other tests of the transmit data link testbench above. Probes p05 and p06 survived both held-completion tests, so the order checks of those two tests do not see the completion queue's stamp ageing taken out. ``cpl_held_later_writes_held`` was added for it, and probes p17 and p18 (the same fault under that test) fail on its own release bound with the assertions off (Transaction Layer Test Plan, ``test_cpl_hold``). With p05 the test ended in the same cycle as on the same build without the fault. The unit testbench checks compare all outputs after the traffic, so they fail at its end and name the first output cycle that differs.

Probes p07 and p08 tie the reset trigger of link-disable in link control low, so the block no longer raises link-disable when it leaves reset with LinkUp high, p07 under ``link_up_at_reset_release`` and p08 under ``first_cycle_tlp_after_reset``. ``FRP_MUTANT_TABLE=dv/mutants/probes.csv python3 dv/mutants/run.py p07 p08`` killed both in 584 s on one job, p07 on the shared build (247 s to build, 9 s to run) and p08 built alone because it changes the same line (324 s), and ``link_up_at_reset_release`` passed on the shared build with no plusarg. Both tests failed at their wait for a link-disable event, which was not seen within 2,000 cycles (cycle 2,009 and 2,010), with no link event recorded. The bound on the cycle of the rise is therefore not what caught the fault. Run on the design through the pytest entry with ``-k`` only, both tests read link-disable high at cycle 14, three cycles after ``rst_ni`` was first sampled high at cycle 11, which is the end of the bound.

8 Known Gaps
============

The following gaps are open.

* On the simulator named in ``tools/`` (``make sim-top``), traffic_both_ways fails in cocotbext-axi, which cannot read unknown bits on unused byte lanes of ``s_axi_rdata`` in a valid R beat. The Verilator run of the same test passes.

9 Requirement Traceability
==========================

Every feature and stated rule of the requirements is traced below to the section of the specification that gives it and to the top-level tests that drive it at the ports and check the outcome against the reference model, the partner or the memory models. A test is named only where it asserts the rule, and traffic that merely passes through a feature is not counted. The tests written for rules that had no other test are in ``dv/tests/top/test_trace_gaps.py`` (section 9.2).

The following table gives the trace.

===============================================  ============================  ================================================================================
Requirement                                      Specification                 Top-level tests
===============================================  ============================  ================================================================================
LPHY beats of 32 DWs, four starts and ends       Interface Specification 3.1   ``traffic_both_ways``, ``err_counts_several_per_beat`` (framing checked by the
                                                                               LPHY model in every test)
Receive-error flag on nullified packets          Interface Specification 3.2,  ``nullified_tlps``, ``nullified_no_error``, ``err_bad_dllp_and_nullified``
                                                 4.3
DL_Up high only in DL_Active                     Interface Specification 4.1   ``bringup_initfc_exchange``, ``partner_ahead_in_fc_init1``
AXI master: DMA writes, reads and MSI writes     Interface Specification 6.1,  ``inbound_write_sizes``, ``inbound_read_sizes``, ``msi_window_programmed``
                                                 6.2
AXI master: 128 writes outstanding               Interface Specification 6.1   ``master_writes_outstanding``
AXI master: 128 reads outstanding                Interface Specification 6.2   ``master_reads_outstanding``
AXI slave: memory, I/O and ECAM requests         Interface Specification 5.1,  ``window_decode_requests``, ``outbound_write_sizes``, ``outbound_read_sizes``
                                                 5.2
                                                                               ``window_edges_each_window``, ``window_edges_joined_windows``, ``window_stream_back_to_back``,
                                                                               ``window_stream_back_to_back_vc1``, ``window_change_memory_bounds``, ``window_change_memory_offset``,
                                                                               ``window_change_io``, ``window_change_ecam``, ``ecam_window_at_top``
AXI slave: FIXED and WRAP bursts refused         Interface Specification 5.1   ``window_decode_requests``
AXI slave R signals held until RREADY            Interface Specification 2.6   ``rdata_error_beat_stable``, ``split_read_pass_many``, ``rside_stress_ids``,
                                                                               ``rside_stress_errors``, ``rside_stress_linkloss``,
                                                                               ``rside_io_mix_a`` to ``_c``, ``rside_io_timeouts``, ``rside_io_linkloss``,
                                                                               ``io_read_pass_dword_pair``, ``io_read_pass_narrow_beats``,
                                                                               ``io_read_pass_halfword_beats``, ``cfg_read_pass``, ``io_read_pass_lines``,
                                                                               ``io_read_pass_same_id``, ``io_read_pass_timeout``
APB4 register port and register map              Register Map 1, 2             ``regs_reset_values``, ``regs_write_strobes``, ``regs_unmapped_pslverr``
INTA to INTD level outputs                       Interface Specification 7     ``intx_messages``, ``intx_status_register``
Error and containment level outputs              Interface Specification 8, 9  ``err_bad_lcrc_correctable``, ``error_messages``, ``ctm_malformed_auto_restart``
TLPs delivered exactly once, intact, in order    Interface Specification 4.3,  ``sequence_wrap_replay``, ``bad_lcrc_and_bad_dllp``,
                                                 4.4, 11                       ``nak_storm_and_late_acks``, ``linkloss_seed_1`` to ``_3``
                                                                               ``rx_pack_mix_within_credits``, ``reduced_pack_mix_within_credits``
Partner credits never exceeded                   Interface Specification 4.2   ``tiny_partner_credits``, ``minimum_credits_both_ways``,
                                                                               ``posted_data_credits_below_headers``
No space advertised that the block lacks         Interface Specification 4.2   ``bringup_initfc_exchange``, ``rx_full_duplicates_bad_lcrc``,
                                                                               ``rx_overflow_per_beat``
                                                                               ``rx_pack_mix_overflow_masked``, ``rx_pack_mix_overflow_nonfatal``, ``rx_pack_mix_overflow_fatal``
One outcome for every non-posted request         Interface Specification 5.3,  ``containment_256_reads``, ``poisoned_completion_at_timeout``,
                                                 5.5, 9                        ``np_credits_withheld_tag10``, ``rside_io_timeouts``, ``rside_io_linkloss``
Read order across IDs, timeout outcome in time   Interface Specification 5.5,  ``held_read_other_id_passes``, ``held_read_timeouts_eight_ids``,
                                                 12.6                          ``held_read_passed_by_other_id``, ``read_order_mix_ids_a`` to ``_c``,
                                                                               ``read_order_timeouts_a`` and ``_b``, ``read_order_containment_a`` and ``_b``,
                                                                               ``rside_stress_ids``, ``rside_stress_errors``, ``rside_stress_linkloss``,
                                                                               ``rside_io_mix_a`` to ``_c``, ``rside_io_timeouts``, ``rside_io_linkloss``
Complete reads pass a split read that waits      Interface Specification 5.3,  ``read_order_split_head_waits``, ``split_read_pass_basic``,
                                                 12.6                          ``split_read_pass_many``, ``split_read_pass_timeout``,
                                                                               ``split_read_held_while_ring_laps``, ``io_read_pass_dword_pair``,
                                                                               ``io_read_pass_narrow_beats``, ``io_read_pass_halfword_beats``,
                                                                               ``cfg_read_pass``, ``io_read_pass_lines``, ``io_read_pass_same_id``,
                                                                               ``io_read_pass_timeout``
Nothing crosses without DL_Up                    Interface Specification 3.4,  ``linkloss_seed_1`` to ``_3``, ``writes_at_dl_up_fall``,
                                                 5.3, 10                       ``first_cycle_tlp_after_reset``
Bad packets counted, logged, never forwarded     Interface Specification 6.4,  ``exact_counts_bad_lcrc``, ``exact_counts_malformed``, ``err_poisoned_write``
                                                 8
95% of the link TLP rate both ways               Verification Datasheet 6      ``throughput_both_ways``
85% of that rate with 1/1000 errors              Verification Datasheet 6      ``throughput_under_errors``
3-DW read to the LPHY in 10 cycles               Interface Specification 5.2   ``read_latency``
                                                                               ``window_read_latency_each_window``, ``window_read_latency_each_window_vc1``
3-DW read in 10 cycles beside UpdateFCs          Interface Specification 5.2   ``read_latency_updatefc_vc0``, ``read_latency_updatefc_vc1``,
                                                                               ``updfc_np_offset_sweep``, ``updfc_np_offset_sweep_vc1``,
                                                                               ``updfc_np_random_phase``
UpdateFC repeating a limit delays no TLP         Interface Specification 4.2   ``updfc_np_offset_sweep``, ``updfc_np_offset_sweep_vc1``, ``updfc_p_offset_sweep``
Inbound write to AXI issue in 16 cycles          Interface Specification 6.1   ``inbound_write_latency``
DL_Up falls within 4 cycles of LinkUp            Interface Specification 4.1   ``dl_up_fall_latency``
256 outstanding requests answered in 512 cycles  Interface Specification 5.4,  ``containment_256_reads`` (asserts all 256 reads accepted and unanswered at the
                                                 9                             drop, and SLVERR for all 256)
DL_Inactive, DL_Init and DL_Active, FC_INIT1/2   Interface Specification 4.1   ``bringup_initfc_exchange``, ``lost_initfc``, ``repeated_initfc``
Programmable InitFC resend interval              Register Map 4                ``fc_resend_spacing``
DL_Init timeout, retrain then link-disable       Interface Specification 3.3,  ``init_timeout_retrain_then_disable``, ``init_timeout_retrain_recovers``,
                                                 Register Map 4, 6.1           ``init_timeout_linkup_loss_restarts``, ``init_timeout_zero_never``,
                                                                               ``timer_init_timeout``, ``initfc2_lost_partner_active``
Entry to DL_Active pending over an expiry        Interface Specification 3.3,  ``init_held_first_expiry``, ``init_held_second_expiry``,
                                                 4.1                           ``init_held_linkup_lost``
Teardown on link down or fatal data link error   Interface Specification 9     ``linkloss_seed_1`` to ``_3``, ``ctm_surprise_down_masked``,
                                                                               ``err_dlpe_register``
                                                                               ``ctm_gate_vc0_link_loss``, ``ctm_gate_vc0_malformed``, ``ctm_gate_vc1_link_loss``,
                                                                               ``ctm_gate_vc1_malformed``
Four packets a beat, pipelined CRC checks        Interface Specification 3.1,  ``err_counts_several_per_beat``, ``exact_counts_bad_lcrc``,
                                                 8                             ``exact_counts_bad_dllp``
Duplicates dropped and acknowledged              Interface Specification 4.3   ``partner_replay_num_rollover``, ``rx_full_duplicates_bad_lcrc``
Nak for a bad TLP, Nak-scheduled rule            Interface Specification 4.3   ``bad_lcrc_and_bad_dllp``, ``nak_mid_partner_replay``
Nak for a TLP after a lost one (sequence gap)    Interface Specification 4.3   ``sequence_gap_nak``
Ack coalescing under the latency timer           Register Map 4                ``timer_ack_latency``
Ack or Nak of an unsent sequence number          Interface Specification 4.3   ``dlpe_two_per_beat``, ``err_dlpe_register``
Sequence numbers, LCRC and beat packing          Interface Specification 3.2,  ``sequence_wrap_replay``, ``traffic_both_ways`` (partner and LPHY checks in
                                                 4.4                           every test)
DLLP order at a packet boundary and DLLP waits   Interface Specification 4.4   ``dllp_order_full_rate``, ``dllp_order_backpressure``, ``dllp_order_tlp_stream``,
                                                                               ``dllp_order_replay`` (Ack, Nak and UpdateFC bounds, Ack and Nak values, section 4)
32 KiB replay buffer                             Interface Specification 4.4   ``replay_full_keeps_oldest``, ``replay_buffer_full``
Replay index of 1,024 TLPs                       Interface Specification 4.4   ``replay_index_full``
Purge on Ack, replay on Nak or timer             Interface Specification 4.4   ``nak_mid_replay``, ``bad_dllp_crc_from_partner``, ``timer_replay_timeout``
REPLAY_NUM rollover requests a retrain           Interface Specification 3.3,  ``replay_num_rollover_retrain``, ``err_replay_rollover``
                                                 4.4
Replay and timer held in recovery                Interface Specification 3.3   ``recovery_holds_replay_num``, ``long_retrain``
Modular credit gates, infinite credits           Interface Specification 4.2   ``tiny_partner_credits``, ``restart_posted_credits``,
                                                                               ``over_advertised_posted_data``
Posted requests pass non-posted ones             Interface Specification 11    ``posted_passes_starved_reads``
Weighted round robin between the VCs             Interface Specification 12.7  ``vc_arb_full_runs``, ``vc_turn_kept_while_queued``
Relaxed Ordering                                 Interface Specification 5.3,  ``completion_passes_by_ro``
                                                 11
ID-Based Ordering                                Interface Specification 11    ``ido_completion_order``
No deadlock with NP credits withheld             Interface Specification 4.2   ``np_credits_withheld_tag8``, ``np_held_writes_stop``,
                                                                               ``np_held_writes_continue``
Completions held for credits past 2,048 writes   Interface Specification 4.2,  ``cpl_wait_posted_wrap``, ``cpl_wait_posted_wrap_stop``,
                                                 11                            ``cpl_wait_posted_wrap_data`` (each completion on the link after
                                                                               the writes queued before it)
Completions held in the completion queue         Interface Specification 5.3,  ``cpl_held_writes_continue``, ``cpl_held_writes_stop`` (R data
                                                 11                            after the B of every write received ahead of the completion)
Advertised P (64, 1024), NP (64, 64), Cpl inf.   Interface Specification 4.2   ``bringup_initfc_exchange`` (InitFC values checked by the partner)
UpdateFC on return and on a timer                Interface Specification 4.2,  ``updfc_interval_spacing``, ``updfc_interval_of_one``
                                                 Register Map 4
Receiver overflow detection                      Interface Specification 6.4   ``rx_overflow_per_beat``, ``err_receiver_overflow``, ``posted_overflow``
64 inbound non-posted requests in flight         Interface Specification 4.2   ``master_reads_outstanding``
Malformed: undefined Fmt and Type                TLP Checker 4                 ``malformed_rule_kinds``
Malformed: Length against payload                TLP Checker 4                 ``malformed_rule_kinds``
Malformed: 4 KB crossing                         TLP Checker 4                 ``exact_counts_malformed``, ``err_counts_several_per_beat``
Malformed: payload above the MPS setting         Interface Specification 6.4,  ``malformed_over_mps_128``, ``malformed_over_mps_256``,
                                                 Register Map 3.3              ``malformed_after_mps_change``
Malformed: byte enables                          TLP Checker 4                 ``malformed_rule_kinds``
Malformed: TC other than 0                       TLP Checker 4                 ``malformed_rule_kinds``
Malformed: I/O or configuration Length           TLP Checker 4                 ``malformed_rule_kinds``
ECRC check                                       Interface Specification 6.4   ``err_ecrc_register``, ``err_counts_rare_kinds``
Poisoned TLPs                                    Interface Specification 6.4   ``err_poisoned_write``, ``poisoned_and_unsupported_flood``
Unsupported requests and messages                Interface Specification 6.4,  ``err_unsupported_request``, ``unsupported_messages``, ``firewall_windows``
                                                 7
Unexpected completions                           Interface Specification 5.5   ``err_unexpected_completion``, ``stray_completion_burst``,
                                                                               ``late_completion_after_timeout``
Completion Byte Count and Lower Address          Interface Specification 5.5   ``broken_completions_end_reads``, ``completion_bit_errors``
First-error header log                           Register Map 6.4              ``err_unsupported_request``, ``err_poisoned_write``, ``malformed_over_mps_128``
256 entries with 10-bit tags                     Interface Specification 5.2,  ``outbound_reads_concurrent_8bit_tags``, ``one_dw_completions_256_reads``
                                                 5.4
Split completions on the 64-byte RCB             Interface Specification 5.5   ``split_reads_with_strays_in_beat``, ``broken_completions_end_reads``
Completion timeout                               Interface Specification 5.3,  ``timer_completion_timeout``, ``cpl_timeout_off``
                                                 Register Map 4
Configuration Request Retry Status               Interface Specification 5.3   ``test_crs`` (six tests)
Reads split into bursts at 4 KiB                 Interface Specification 6.2   ``inbound_read_sizes``
Completions on the RCB within the MPS            Interface Specification 6.2   ``inbound_read_sizes``, ``mps_128_partner``, ``mps_512_credits_256``
16-window firewall answering UR                  Interface Specification 6.3   ``firewall_every_window``, ``firewall_windows``, ``firewall_miss_ordering``
Reads, MSIs and messages wait for earlier B      Interface Specification 6.1,  ``slow_b_msi_and_read_fence``, ``write_read_pme_order``, ``posted_order_wrap``
                                                 6.2, 7
Assert_INTx and Deassert_INTx per pin            Interface Specification 7     ``intx_messages``
Error messages into root status                  Interface Specification 7,    ``error_messages``
                                                 Register Map 6.5
PM_PME and PME status                            Interface Specification 7,    ``pme_message``
                                                 Register Map 6.6
Error status, mask, severity and counters        Interface Specification 8,    ``exact_counts_several_units``, ``counter_saturation``, ``err_masked_fatal``,
                                                 Register Map 6                ``err_status_clear_strobes``
RC fields cleared by their own byte lanes        Register Map 1, 3.6, 6.3      ``ctm_count_field_strobes``, ``err_count_lane_strobes``
Containment: block, answer, drain, restart       Interface Specification 9     ``ctm_malformed_auto_restart``, ``ctm_manual_release``,
                                                                               ``issued_writes_fatal_error_1``, ``ctm_owed_surprise_down``
Containment end within 1,024 + W + L of T0,      Interface Specification 9     ``ctm_stream_*``, ``ctm_owed_*``, ``ctm_late_burst_after_t0``,
T0 from LinkUp, inbound B and inbound R                                        ``ctm_read_held_r``
Containment retrigger and release meeting        Interface Specification 11,   ``ctm_release_meets_fatal_error``
                                                 Register Map 3.6
Containment with an inbound R beat held back     Interface Specification 9     ``ctm_link_loss_rready_held``, ``ctm_malformed_rready_held``
                                                                               ``ctm_completion_held_link_down``, ``ctm_completion_held_malformed``
DISCARD_COUNT                                    Interface Specification 4.4,  ``discard_at_dl_up_fall``, ``discard_in_containment``,
                                                 9, Register Map 3.7           ``discard_count_saturation``
Sequence wrap with a replay spanning it          Interface Specification 4.4   ``sequence_wrap_replay``
Partner ahead while the block is in FC_INIT1     Interface Specification 4.1   ``partner_ahead_in_fc_init1``, ``updatefc_in_fc_init1``
LinkUp lost in FC_INIT2                          Interface Specification 4.1   ``linkup_lost_in_fc_init2``, ``linkup_lost_in_partner_fc_init1``
Nak during a replay                              Interface Specification 4.4   ``nak_mid_replay``, ``nak_mid_partner_replay``
Poisoned last completion at its timeout          Interface Specification 5.5   ``poisoned_completion_at_timeout``, ``poisoned_last_meets_timeout``
Dropped, repeated and corrupted DLLPs            Interface Specification 4.1,  ``bad_lcrc_and_bad_dllp``, ``lost_initfc``, ``repeated_initfc``
                                                 4.3
Late Acks and Nak storms                         Interface Specification 4.4   ``nak_storm_and_late_acks``
Tiny initial partner credits                     Interface Specification 4.2   ``tiny_partner_credits``, ``tiny_credits_both_ways``
LinkUp loss at any cycle                         Interface Specification 3.4,  ``linkloss_seed_1`` to ``_3``, ``dl_up_fall_latency``
                                                 9
Random backpressure on AXI and APB               Interface Specification 5, 6  ``both_directions_backpressure``
Reset alone in mid-traffic                       Interface Specification 10    ``block_reset_mid_traffic``, ``reset_mid_traffic``
Outputs quiet while in reset                     Interface Specification 10    ``reset_outputs_quiet``
Access in the first cycle after reset            Interface Specification 10    ``access_first_cycle_after_reset``, ``first_cycle_tlp_after_reset``
Leaving reset with LinkUp high                   Interface Specification 3.3,  ``link_up_at_reset_release``
                                                 10
===============================================  ============================  ================================================================================

9.1 Rules Without a Test
------------------------

Every rule of the requirements now has a top-level test. The DLLP order of the Interface Specification (4.4) is checked by the four DLLP order tests of section 4, through the bounds that section gives, because the ports do not show when a DLLP falls due. Three parts of the rule have no check at the ports, and they are listed in section 9.3.

9.2 Tests Added for the Trace
-----------------------------

The following table lists the other tests added for rules that had no test and their outcome on the current design. Every one of them passes, and none is in ``dv/tests/known_failures.txt``.

===============================  ===========================================================================  ======
Test                             Checks                                                                       Result
===============================  ===========================================================================  ======
``malformed_rule_kinds``         With MALFORMED non-fatal, one TLP at a time: a write with TC 1, writes of    pass
                                 2 DWs with First or Last BE 0, a write of 1 DW with Last BE set, writes
                                 with one DW more or less than Length, Fmt 000 with Type 00011, a memory
                                 read with TC 2 and an I/O read of 2 DWs. Each is counted once as
                                 MALFORMED and nothing else, none lands in memory, no request is answered,
                                 the header log holds the first, and a legal write behind them lands
``master_writes_outstanding``    B held on the AXI master while 200 inbound writes of 128 bytes arrive:       pass
                                 exactly 128 AWs wait for their B, then every write lands in order
``master_reads_outstanding``     R held while 160 inbound reads of 64 bytes arrive: exactly 128 ARs are       pass
                                 issued, then every read completes with the memory's data
``sequence_gap_nak``             One TLP of 20 dropped on the wire: exactly one Nak, naming the sequence      pass
                                 number before it, BAD_TLP equal to the receive model's count of TLPs ahead
                                 of NEXT_RCV_SEQ, and every write delivered once in order
``reset_outputs_quiet``          Reset in mid-traffic with ``err_cor_o`` high: every valid and ready output   pass
                                 of the Interface Specification (10) and every level output is low at every
                                 edge of the reset after the first and at the first edge after its release
``replay_index_full``            ``REPLAY_TIMEOUT`` 0 and the partner's Acks dropped while 1,100 one-DW       pass
                                 AXI slave writes are made: exactly 1,024 TLPs reach the partner, every
                                 write gets OKAY, and after a Nak that acknowledges them all the other 76
                                 arrive and every byte reaches the endpoint
===============================  ===========================================================================  ======

The expected outcomes of ``malformed_rule_kinds`` come from a function in the test written from the TLP Checker (section 4). The Interface Specification does not name the malformed rules (6.4), and the reference model judges an inbound write Malformed only by its payload size. The responses to CRS and reserved completion statuses are given in Interface Specification 5.3 and held by the reference model, and ``test_crs`` takes its expected values from the model.

The memory model on the AXI master queues two B responses and two AW addresses by default, so with B or R held it stops taking new addresses after five. ``master_writes_outstanding`` and ``master_reads_outstanding`` open those queues. Other tests that hold B or R keep the default queues, so they hold at most five transactions at the AXI master and do not fill the block's own limits.

9.3 Weaknesses of the Trace
---------------------------

The following weaknesses were found while tracing.

* The 4 KB crossing rule has no model in ``frp_model``, and ``exact_counts_malformed`` judges it with its own function, as the two new tests do for their rules.
* Each cited test was judged from its body and, where its checks sit in shared helpers (``run_link_loss``, ``over_mps``, ``credit_restart``, ``np_credits_withheld``, ``issued_writes`` and the ``Traffic`` and ``ReadCapture`` classes), from the test plan's description of those helpers, which were not read in full for this trace.
* The credit return that owes an UpdateFC happens inside the Receive Buffers (section 6) and is not seen at the ports. The DLLP order tests count its wait from the AXI master write that ends the TLP, which follows the return, so they check a looser bound than the 147 ready cycles of the Interface Specification (4.4).
* The Interface Specification (4.4) gives no bound for the Ack of a duplicate TLP or for the first UpdateFC after DL_Active. The DLLP order tests check the value of such an Ack and the wait of every later UpdateFC only.
* A priority fault that keeps every DLLP within its bound cannot be seen at the ports. With outbound writes issued one at a time, probes p01 and p02 (new TLPs taken ahead of an owed Ack or Nak) pass ``dllp_order_full_rate`` and ``dllp_order_backpressure``, and only ``dllp_order_tlp_stream`` fails on that fault.
* Only ``dllp_order_replay`` makes the block replay. It checks the bounds of the Interface Specification (4.4) over replays, but it does not check at the ports that new TLPs wait for the end of a replay, and the replay reader's own offer of a started TLP is not seen there.
* The memory model's default queues noted in section 9.2 limit every existing test that holds B or R on the AXI master to five transactions there, so no existing test fills the outstanding write or read limits of the block under a held response.
* The containment bound tests check the release clash condition of the Interface Specification (9) only by writing no release, because the ports do not show the trigger cycle. ``ctm_read_held_r`` holds one read of four R beats per round, so the back-pressure of ``m_axi_rready`` with four undiscarded beats is not reached, and no bound test has an inbound B and R that both fall after LinkUp low in one containment.
* ``ctm_issued_writes_whole_a`` to ``_c`` check that containment does not end before the last inbound B. They issue no inbound reads, so they have no R counterpart.
* The ports do not show when FI2 is set or when an InitFC2 set enters the transmit path. The ``init_held_`` tests therefore allow 100 cycles for the receive path to set FI2, rely on the transmit path capacity of the Interface Specification (4.4), which is stated for DL_Active, to keep the set open, and check DL_Up only within a window (22 cycles wide in both runs) rather than at one cycle.
* In the ``init_held_`` tests the partner's own InitFC2 is pulled and dropped before the one that is sent, so the harness check that DL_Up does not rise before the partner sent InitFC2 is weaker there. The tests check instead that DL_Up stays low while ready is low.
* A LinkUp loss during a held second expiry, which raises link-disable at that edge, is held by the model and its unit check only. No top-level test drives it, and none drops LinkUp exactly at the edge at which the timer reaches 1.
