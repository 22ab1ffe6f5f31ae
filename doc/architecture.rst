=================================
frp_root_port Architecture
=================================

1 Design
========

The root port is built as eleven units around two streams. The transmit stream runs from the AXI slave and the inbound bridge through the transmit queues and the transmit data link to the LPHY. The receive stream runs from the LPHY through the receive data link, the TLP checker and the receive buffers to the inbound bridge, the messages unit and the outbound tracker. One clock at 360 MHz drives everything. The LPHY interface carries 368.64 Gb/s per direction against 252.06 Gb/s on the link after 128b/130b coding, so on average the LPHY accepts 0.684 of the transmit beats and delivers at most that share of receive beats. The receive side has no backpressure and must take every beat.

The following table lists the units. Each is a directory under ``rtl/`` with its own file list, and its microarchitecture is described in the unit documents under ``doc/units``.

========================  =============  ===========================================================================
Unit                      Directory      Function
========================  =============  ===========================================================================
Link control              link_ctrl      Data link state machine, InitFC exchange, init timeout, link-disable, DL_Up
Receive data link         dl_rx          Packet location, LCRC and DLLP CRC, sequence check, Ack and Nak scheduling
Transmit data link dl_tx                 Sequence numbers, LCRC, DLLP generation, packing into LPHY beats
Replay                    replay         32 KiB replay buffer, index of 1,024 TLPs, purge, replay, replay timer
Transmit queues           tx_queue       P, NP and Cpl queues, partner credit gates, ordering arbiter, formatter
TLP checker               tlp_check      Header rules, ECRC, routing to the receive queues, header log capture
Receive buffers           rx_buf         Posted, non-posted and completion queues, completion ring, credits
Outbound tracker          ob_tracker     AXI slave, request building, tags, completion checks, timeouts
Inbound bridge            ib_bridge      AXI master, firewall, posted retirement, completions for inbound reads
Messages                  msg            INTx, error messages, PME
Registers                 regs           APB register map, error status and counters, containment sequencer
========================  =============  ===========================================================================

Shared definitions are in ``rtl/common``: the package ``frp_pkg`` (encodings, sizes, interface structs, error identifiers, configuration), the assertion macros, the reset synchronizer, a flop FIFO, and the two RAM wrappers.

2 Internal Interfaces
=====================

2.1 Conventions
---------------

A DW on every datapath holds transmission byte 0 in bits [7:0]. ``frp_bswap`` turns it into the bit order of the header diagrams, on which the header structs of the package are defined. Handshakes are valid and ready with the AXI rules, with one exception: the outbound tracker withdraws a request offered to the transmit queue when DL_Up falls or containment starts, because nothing may enter the queue after the fall. Payload streams between units are payload-aligned, with payload DW 0 in bits [31:0] of the first beat. Each unit reports errors as a vector of one-cycle pulses indexed by ``err_e``. Link control, the receive data link, replay, the transmit queues, the TLP checker and the receive buffers can see one error several times in a beat (one per packet end), so they report a count per error (``err_cnt_t``) instead. The top passes every vector and count to the register block, which sums them into the counters and ORs them into the status.

2.2 Data link
-------------

The following table lists the data link interfaces.

========================  ====================  ============================================================================  ========================================================================
Signal group              From                  To                                                                            Content
========================  ====================  ============================================================================  ========================================================================
``rx_tlp``                dl_rx                 tlp_check                                                                     Beat, TLP start and end markers, accept per end, first four header DWs
``rx_fc``                 dl_rx                 link_ctrl                                                                     Last InitFC1, InitFC2 or UpdateFC of each type in a beat
``rx_fc_slots``           dl_rx                 link_ctrl, tx_queue                                                           Every InitFC1, InitFC2 and UpdateFC of a beat, one per end slot
``rx_acknak``             dl_rx                 replay                                                                        Last Ack or Nak in a beat, Nak flag if any was a Nak
``rx_acknak_slots``       dl_rx                 replay                                                                        Every Ack and Nak of a beat, one per end slot
``acknak_req``            dl_rx                 dl_tx                                                                         Level request for an Ack or Nak, answered by ``acknak_sent``
``initfc_req``            link_ctrl             dl_tx                                                                         Level request for an InitFC1 or InitFC2 set, answered by ``initfc_sent``
``partner_fc``            link_ctrl             tx_queue                                                                      Partner's initial credits, given on entry to DL_Active
``dl_up_fall``            link_ctrl             dl_tx                                                                         High in the last cycle before DL_Up falls
``updfc_req``             rx_buf                dl_tx                                                                         Per type, a request for an UpdateFC with the current credits allocated
``tx_tlp``                tx_queue              dl_tx                                                                         Aligned TLP stream, every TLP at DW 0 of a beat
``store``                 dl_tx                 replay                                                                        TLP with sequence DW and LCRC, written to the replay buffer
``replay``                replay                dl_tx                                                                         TLPs to resend, unchanged, with ``replay_active`` holding new TLPs
``retrain_req``           replay                link_ctrl                                                                     REPLAY_NUM rollover
========================  ====================  ============================================================================  ========================================================================

2.3 Transaction layer
---------------------

The following table lists the transaction layer interfaces.

========================  ====================  ==================  ==================================================================
Signal group              From                  To                  Content
========================  ====================  ==================  ==================================================================
``rx_chk``                tlp_check             rx_buf              ``rx_tlp`` one cycle later, with queue, drop and UR per TLP
``pq``, ``pqd``           rx_buf                ib_bridge           Posted headers with order stamps, then their payload
``npq``                   rx_buf                ib_bridge           Non-posted headers with order stamps and a UR flag
``cq``                    rx_buf                ob_tracker          Completion headers with their ring granule and order stamp
``ring_rd``               ob_tracker            rx_buf              Read of 1024 bits of the completion ring from any granule
``ring_release``          ob_tracker            rx_buf              Oldest ring granule still needed
``tag_open``              ob_tracker            rx_buf              Tag taken, with generation, DWs owed and ring reservation
``tag_close``             ob_tracker            rx_buf              Up to two requests that reached their outcome
``resv_return``           rx_buf                ob_tracker          Ring reservation left unused by closed requests
``cpl_stray``             rx_buf                ob_tracker          Count of stray completions discarded, their first header
``ob_p``, ``ob_pd``       ob_tracker            tx_queue            Outbound posted writes and their payload
``ob_np``                 ob_tracker            tx_queue            Outbound reads, I/O and configuration requests
``ib_cpl``, ``ib_cd``     ib_bridge             tx_queue            Completions for inbound reads and their payload
``np_cancel``             ob_tracker            tx_queue            Cancel a queued request whose completion timed out
``np_done``               tx_queue              ob_tracker          A non-posted request was sent or discarded
``p_retired``             ib_bridge             ob_tracker          Count of inbound posted TLPs retired in arrival order
``msg``                   ib_bridge             msg                 A message, passed after the posted writes ahead of it retired
========================  ====================  ==================  ==================================================================

The completion ring is placed in the receive buffers beside the other receive storage. The outbound tracker owns its space accounting: it reserves space when it admits a read, reads completion data from the ring and moves the release pointer as the ring's oldest end is consumed.

2.4 Second virtual channel
--------------------------

VC1 adds a second set of credits, queues, rings and ordering state beside VC0, and the data link stays one. A signal group that is per VC is an array indexed by ``vc_e`` (``[VCS-1:0]``, VC0 at index 0), and a flow control group is indexed ``[vc][type]``. The VC control fields reach every unit in ``cfg.vc`` (``vc_cfg_t``), and ``frp_tc_mapped`` and ``frp_tc_vc`` of the package apply the TC/VC map. A request struct that carries ``vc`` (``tx_req_t``) is taken when its valid is high and the sink's ready of that VC is high, so a full queue of one VC never holds the other VC's queue at the sink. The following table lists the groups that are new or that change with VC1.

========================  ====================  ==================  =============================================================================================
Signal group              From                  To                  Content
========================  ====================  ==================  =============================================================================================
``rx_fc``                 dl_rx                 link_ctrl           ``dl_fc_t [VCS][FC_TYPES]``, the last flow control DLLP of each VC and type in a beat
``rx_fc_slots``           dl_rx                 link_ctrl,          Every flow control DLLP of VC0 and VC1 in a beat, with its ``vc``
                                                tx_queue
``vc_discard``            dl_rx                 regs                Count of flow control DLLPs of a beat discarded for VC 2 to 7 or a disabled VC1
``initfc_req``            link_ctrl             dl_tx               Adds ``initfc_vc``, the VC of the requested set (VC0 in DL_Init, VC1 in DL_Active)
``partner_fc``            link_ctrl             tx_queue            ``partner_fc_valid [VCS]`` and ``partner_fc [VCS][FC_TYPES]``; each valid is a one-cycle load,
                                                                    and VC1's credits stay stable in ``VC_READY``, so the top gives the transmit queues
                                                                    ``vc1_state == VC_READY`` as VC1's valid
``tx_mps``                link_ctrl             ob_tracker,         ``tx_mps_t [VCS]``, the payload limits of each VC
                                                ib_bridge
``vc1_state``             link_ctrl             ob_tracker,         ``vc_state_e``; ``VC_READY`` is the negotiated state, in which VC1 TLPs may be sent and
                                                tx_queue, rx_buf    UpdateFCs of VC1 are requested
``vc1_status``            link_ctrl             regs                The VC1 state as ``VC_STATUS`` shows it, which changes in the cycle that ``vc1_en`` or
                                                                    DL_Active changes, so that a read right after a write of ``VC_CTRL`` sees its effect
``vc1_tlp_seen``          tlp_check             link_ctrl           A TLP that the data link accepted and whose TC maps to VC1, for FI2 of VC1
``vc1_idle``              tx_queue, dl_tx,      link_ctrl, regs     Per unit: nothing of VC1 queued, unacknowledged, outstanding or held; ANDed at the top
                          rx_buf, ob_tracker,
                          ib_bridge
``updfc_req``             rx_buf                dl_tx               ``updfc_req``, ``updfc_credit`` and ``updfc_sent``, each ``[VCS][FC_TYPES]``
``tx_tlp``                tx_queue              dl_tx               Adds ``tx_tlp_vc``, the VC of the TLP, valid with every beat
``ackd_seq``              replay                dl_tx               ACKD_SEQ, for the VC1 unacknowledged check
``rx_chk``                tlp_check             rx_buf              Adds ``sop_vc`` and ``eop_vc`` per slot
``pq``, ``pqd``, ``npq``  rx_buf                ib_bridge           One group per VC, ``[VCS]`` on valid, ready and the entry
``cq``                    rx_buf                ob_tracker          Shared by both VCs; ``rx_cpl_t.vc`` names the ring and the VC the completion arrived on,
                                                                    and its stamp counts the posted TLPs of that VC
``ring_rd``               ob_tracker            rx_buf              Adds ``ring_rd_vc``, the ring read; one read a cycle over both rings
``ring_release``          ob_tracker            rx_buf              ``[VCS]``, oldest granule still needed in each ring
``tag_open``              ob_tracker            rx_buf              Adds ``vc``, the ring in which the read reserved its space
``resv_return``           rx_buf                ob_tracker          ``[VCS]``, reservation returned to each ring
``ob_p``, ``ob_np``       ob_tracker            tx_queue            ``tx_req_t.vc`` selects the VC queue, ``ob_p_ready`` and ``ob_np_ready`` are ``[VCS]``
``ib_cpl``                ib_bridge             tx_queue            ``tx_req_t.vc`` is the request's VC, ``ib_cpl_ready`` is ``[VCS]``
``p_retired``             ib_bridge             ob_tracker          ``[VCS]``, posted TLPs of each VC retired in arrival order
========================  ====================  ==================  =============================================================================================

The AXI slave intakes stay single and in order, so a request whose VC queue is full holds its AXI channel for both VCs. Below the intakes nothing of one VC waits for the other. The payload streams ``ob_pd`` and ``ib_cd`` follow their headers and need no VC of their own.

3 Rates
=======

Each boundary sustains the following rate. A unit that cannot keep up buffers, and no buffer overflows while the partner keeps to its credits.

=========================================================  =======================================================
Boundary                                                   Sustained rate
=========================================================  =======================================================
LPHY receive to receive data link                          Every beat, up to four packets per beat
Receive data link to checker and receive buffers           Up to four TLPs per beat
Receive buffers to inbound bridge, messages and tracker    One header per cycle per queue, one data beat per cycle
Tracker completion processing                              One completion per cycle
Transmit queues to formatter                               One TLP start per beat, one data beat per cycle
Formatter to transmit data link                            One beat per cycle
Packer to LPHY                                             One beat per accepted cycle, up to four starts and ends
=========================================================  =======================================================

The aligned transmit stream carries at most one TLP start per beat, so a 256-byte write with a 4-DW header takes three beats, or 0.333 TLP per cycle, above the 0.313 TLP per cycle that the link allows. On the LPHY such a TLP takes 70 DWs against 21.9 DWs per cycle of LPHY acceptance.

4 Ordering
==========

Ordering is kept with counters rather than searches. Each direction counts the posted TLPs it has queued. A non-posted request or completion records that count as its stamp when it is queued and may not proceed until every posted TLP ahead of it has.

In the transmit arbiter, posted TLPs are never blocked by non-posted or completion TLPs. A non-posted or completion TLP leaves only after every older posted TLP has been sent. A completion with Relaxed Ordering may pass. With ID-Based Ordering a completion may pass only if its Completer ID differs from the Requester ID of every older posted TLP, and a non-posted request only if its Requester ID differs. Every outbound posted TLP carries the root's own ID, so in practice an IDO completion from this root never passes its writes.

In the inbound bridge, posted TLPs retire strictly in arrival order. A TLP that is dropped or consumed as a message is marked done in an in-order list, and the retired count advances only over a prefix of done entries. A read is issued on AR, an MSI write on AW and a message to the messages unit only after every earlier posted TLP has retired. An outbound read's completion is returned on R only after every inbound posted write received before it has its B response, unless the completion has RO set. Posted writes may pass blocked reads and completions.

5 Flow Control
==============

Link control records the partner's InitFC1 or InitFC2 values and hands them to the transmit credit gates on entry to DL_Active. It reports a finite initial value below one 512-byte TLP, or above half the counter range, as a flow control protocol error. The gates use 8-bit header and 12-bit data counters with modular comparison. A zero initial advertisement means infinite credits. An UpdateFC that is nonzero for an infinite field, or that would leave more than half the counter range available beyond the credits consumed, is a flow control protocol error and is ignored. The check is made against the credits consumed, so a series of small steps cannot build up an over-advertisement.

When DL_Up falls, link control warns the transmit data link one cycle ahead, and the transmit data link empties everything it has not yet handed to the LPHY. No TLP reaches the LPHY while DL_Up is low.

Completion space is reserved in the completion ring when a read is issued, so completion credits are advertised as infinite. Every non-posted request with data that may come from below is answered UR, so the non-posted queue stores headers only and counts data credits without storing data.

6 Tags and Timeouts
===================

A 10-bit tag is ``{generation, index}`` with the generation taking 01, 10 and 11 in turn, so a completion that arrives after its request timed out and the index was reused no longer matches and is dropped as unexpected. An 8-bit tag is the index. The completion timeout runs from the request's acceptance on the AXI slave, so a request held for credits also times out. A request that times out while still queued is cancelled and discarded before the credit gate. An index returns to the free list only after its TLP has left or been discarded and the quarantine interval has passed.

Every check of a completion against its request runs in the tracker's completion stage, a single read-modify-write of the entry that handles one completion per cycle and is serialized with the timeout scan. A read is admitted only while its completion space is free and the R beats owed by all admitted reads stay at or below 448.

Ahead of the ring commit, the receive buffers keep their own record of each open request (generation, DWs owed, ring granules reserved), opened and closed by the tracker. A completion whose tag, generation or Requester ID does not match, or that is longer than its read still owes, is discarded there without ring space and counted as unexpected. Every other completion is paid out of its own read's reservation, and the record returns what is left when the tracker closes the request. This check only filters, and the outcome is still decided in the completion stage.

7 RAMs
======

All arrays over 4,096 bits sit behind the RAM wrappers, which map them to ASAP7 macros in synthesis and to behavioural models in simulation. The following table lists them.

=============================  =========  ==========================================  ==========================
Array                          Size       Organisation                                Macro
=============================  =========  ==========================================  ==========================
Replay buffer                  32 KiB     256 x 1024, single port, whole-row writes   4 x fakeram7_256x256
Replay index                   1,024      one read one write                          fakeregfile_128x64 tiles
Posted receive data            16 KiB     16-byte granules, one read one write        fakeregfile_128x64 tiles
Completion ring                32 KiB     8 granule banks, one read one write         fakeregfile_128x64 tiles
Completion header queue        512        8 banks of 128, five writes per beat        fakeregfile_128x64 tiles
Outbound posted data           16 KiB     128 x 1024, one read one write              fakeregfile_128x64 tiles
Outbound completion data       16 KiB     128 x 1024, one read one write              fakeregfile_128x64 tiles
Transmit beat queue            16 beats   128 x 1076, one read one write              fakeregfile_128x64 tiles
=============================  =========  ==========================================  ==========================

The outbound posted data store is 16 KiB rather than the 8 KiB first planned, because sustaining the posted-write rate needs one whole 1024-bit row a cycle and the smallest macro arrangement that gives it holds 128 rows. The completion header queue has eight banks because five completions can end in one beat, so half of its 1,024 slots are unused. The transmit beat queue absorbs LPHY backpressure behind the packer.

Receive headers of the posted and non-posted queues are in flops in four banks so that four can be written per beat. The tracker's entry fields used by the completion stage and the timeout scan are in flops because they are read and written every cycle from several places.

8 Latency Budgets
=================

The following table gives the stage budgets for the three latency targets. The checker takes two stages, because an ECRC check over a 1024-bit beat does not fit in one, and the receive data link holds a beat whose last TLP ends in the next beat, so the inbound write path uses more of its budget than first planned.

=========================================  ==========================================================================  ===============
Path                                       Stages                                                                      Budget
=========================================  ==========================================================================  ===============
3-DW read, AR handshake to first LPHY DW   AR register, decode and tag, queue bypass, arbitration and credit, format,  9 of 10 cycles
                                           LCRC 1, LCRC 2, pack, output register
Inbound write, last LPHY DW to AWVALID     input register, locate, CRC 1, CRC 2, sequence, output alignment, checker   12 to 15 of 16
                                           (two stages), queue commit, header read, firewall, AW register
LinkUp falling to DL_Up falling            input register, state, output register                                      3 of 4 cycles
256 outstanding requests to AXI errors     one response beat per cycle, at most 448 R beats owed                       under 512 cycles
=========================================  ==========================================================================  ===============

9 Errors and Containment
========================

Every detected error has a status bit, a mask, a severity for uncorrectable errors and a saturating counter, and TLP errors also load the first-error header log. The interface specification lists the action for each error. A fatal error, LinkUp lost in DL_Active, or a received ERR_FATAL when enabled starts containment, which the register block sequences: block, flush, drain, wait for LinkUp low, clear, restart.

Link control enters DL_Init only on a rising LinkUp. When the block leaves reset with LinkUp already high, or containment starts, it raises link-disable and holds it until LinkUp has been sampled low. A DL_Init that does not complete within ``INIT_TIMEOUT`` cycles requests a retrain, as the requirements state, and the timeout starts again. A second expiry before the link leaves DL_Init raises link-disable as well. A retrain keeps LinkUp high, and the partner may still be DL_Active, so the second step is needed because only a real link-down restarts both data link layers together. Losing LinkUp between the two expiries ends the DL_Init period, and the next one starts again with a retrain request (Interface Specification, section 3.3).

While the link stays up every TLP accepted from either side is delivered exactly once. A TLP that has been sent but not acknowledged when the link goes down may or may not have reached the partner, and PCIe gives no way to know, so it is discarded and counted and never resent after the link returns. No TLP is ever duplicated or corrupted.

10 Departures from the Requirements
===================================

The AXI slave data width is 1024 bits, not 256, because a 256-bit slave at 360 MHz carries 11.5 GB/s, less than half of the outbound posted-write rate of about 27 GB/s that the throughput target needs. The completion ring is 32 KiB so that 256 reads of one full beat each can be in flight. The data link feature exchange and scaled flow control are not implemented, and the advertised credits fit the unscaled fields. The transmit data link sends Acks and Naks ahead of flow control DLLPs, but a flow control DLLP that has been passed over once goes ahead of the next Ack or Nak, so that a steady stream of Acks cannot hold back the UpdateFCs (Interface Specification, section 4.4).
