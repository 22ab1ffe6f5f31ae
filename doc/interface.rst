=====================================
frp_root_port Interface Specification
=====================================

1 Overview
==========

``frp_root_port`` is a PCI Express root port for one x8 link at 32 GT/s. It contains the data link layer and the transaction layer of two virtual channels, VC0 and VC1 (section 12), and ends below at a framed-packet interface to a separate logical physical layer (LPHY). Above, it has a 1024-bit AXI4 master for inbound traffic, a 1024-bit AXI4 slave for outbound traffic, an APB4 register port and level outputs. This document gives everything that can be seen at those ports. The architecture specification describes how the block is built.

The whole block runs on ``clk_i`` at 360 MHz. ``rst_ni`` is an active-low asynchronous reset that is synchronized inside the block. Every valid and ready output is low until the third rising edge of ``clk_i`` at which ``rst_ni`` is sampled high. The first cycle after reset is the cycle that follows that edge.

The AXI slave is 1024 bits wide rather than the 256 bits first requested. The posted-write throughput target needs about 27 GB/s of outbound write data, and a 256-bit slave at 360 MHz carries 11.5 GB/s, which is 40% of that.

2 Ports
=======

Port names end in ``_i`` or ``_o`` for their direction (``_ni`` for the active-low reset). The AXI4 and APB4 ports are the exception and keep their AMBA signal names without a suffix (``s_axi_awvalid``, ``apb_psel``). Those names bind by name to the AMBA verification models, to the interconnect generators and to the bus wrappers used across the house's designs, which would each need an adapter for suffixed names.

2.1 Clock, reset and levels
---------------------------

The following table lists the clock, reset and level signals.

=====================  =====  =====  =========================================================
Port                   Dir    Width  Meaning
=====================  =====  =====  =========================================================
``clk_i``              in     1      Clock, 360 MHz
``rst_ni``             in     1      Asynchronous reset, active low
``dl_up_o``            out    1      DL_Up, high only in DL_Active
``intx_o``             out    4      INTA to INTD levels (bit 0 is INTA)
``err_cor_o``          out    1      An unmasked correctable error is recorded
``err_nonfatal_o``     out    1      An unmasked non-fatal error is recorded
``err_fatal_o``        out    1      An unmasked fatal error is recorded
``contain_o``          out    1      Containment is in progress
``pme_o``              out    1      PME status (a PM_PME message was received)
=====================  =====  =====  =========================================================

2.2 LPHY transmit
-----------------

The following table lists the transmit side of the LPHY interface. A beat is transferred when ``lphy_tx_valid_o`` and ``lphy_tx_ready_i`` are both high.

==========================  =====  =====  ====================================================
Port                        Dir    Width  Meaning
==========================  =====  =====  ====================================================
``lphy_tx_valid_o``         out    1      Beat valid
``lphy_tx_ready_i``         in     1      LPHY accepts the beat
``lphy_tx_data_o``          out    1024   32 DWs, DW k in bits [32k+31:32k]
``lphy_tx_sop_o``           out    4      Start marker valid, per slot
``lphy_tx_sop_pos_o``       out    4x5    DW position of each start, slot i in bits [5i+4:5i]
``lphy_tx_sop_dllp_o``      out    4      The packet starting in this slot is a DLLP
``lphy_tx_eop_o``           out    4      End marker valid, per slot
``lphy_tx_eop_pos_o``       out    4x5    DW position of each end (the packet's last DW)
==========================  =====  =====  ====================================================

2.3 LPHY receive
----------------

The following table lists the receive side. It has no backpressure, so the block takes a beat on every cycle in which ``lphy_rx_valid_i`` is high.

==========================  =====  =====  ====================================================
Port                        Dir    Width  Meaning
==========================  =====  =====  ====================================================
``lphy_rx_valid_i``         in     1      Beat valid
``lphy_rx_data_i``          in     1024   32 DWs
``lphy_rx_sop_i``           in     4      Start marker valid, per slot
``lphy_rx_sop_pos_i``       in     4x5    DW position of each start
``lphy_rx_sop_dllp_i``      in     4      The packet starting in this slot is a DLLP
``lphy_rx_eop_i``           in     4      End marker valid, per slot
``lphy_rx_eop_pos_i``       in     4x5    DW position of each end
``lphy_rx_eop_err_i``       in     4      Receive-error flag of the packet ending in this slot
==========================  =====  =====  ====================================================

2.4 LPHY status and control
---------------------------

The following table lists the link status and control signals.

==========================  =====  =====  ====================================================
Port                        Dir    Width  Meaning
==========================  =====  =====  ====================================================
``lphy_link_up_i``          in     1      LinkUp from the LPHY (LTSSM in L0 or Recovery)
``lphy_recovery_i``         in     1      The link is retraining, LinkUp stays high
``lphy_retrain_o``          out    1      One-cycle request to retrain the link
``lphy_link_disable_o``     out    1      Level: take the link down and hold it down
==========================  =====  =====  ====================================================

2.5 AXI4 master
---------------

The AXI4 master carries inbound memory writes, MSI writes and memory reads into the fabric. It has 64-bit addresses, 1024-bit data and 8-bit IDs, and its signals are the AXI4 set ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*`` and ``m_axi_r*`` with ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``, ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``, ``rid``, ``rdata``, ``rresp`` and ``rlast``, and the 3-bit user signals ``awuser`` and ``aruser``, which carry the traffic class (TC) of the request. There are no QoS or region signals. VC0 traffic uses ID 0 and VC1 traffic ID 1 on both address channels (section 12.4).

2.6 AXI4 slave
--------------

The AXI4 slave takes outbound memory, I/O and configuration accesses. It has the same widths and the same signal set with the prefix ``s_axi_``. ``s_axi_awuser`` and ``s_axi_aruser`` give the TC of a memory request and are ignored for I/O and configuration requests (section 12.4).

2.7 APB4
--------

The APB4 port has a 12-bit byte address and 32-bit data: ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``, ``apb_pready``, ``apb_prdata`` and ``apb_pslverr``. The register map is in section 8.

2.8 Parameters
--------------

``frp_root_port`` has nine parameters, the sizes of the receive buffers of the two VCs. The defaults are the sizes that the requirements give, and the block is specified and signed off at them. Other values are meant for a reduced build, such as the one laid out for the receive buffers, and change the credits advertised in InitFC as the Receive Buffers document gives (section 4.1). A value that cannot work stops elaboration with a message. The following table gives the parameters.

=====================  =======  ======================================================
Parameter              Default  Size
=====================  =======  ======================================================
``PQ_HDRS``            64       Posted header queue, entries (advertised PH)
``PQ_BYTES``           16,384   Posted payload ring, bytes (advertised PD x 16)
``NPQ_HDRS``           64       Non-posted header queue, entries (advertised NPH, NPD)
``CPLQ_HDRS``          512      Completion header queue, entries, shared by both VCs
``CPL_RING_BYTES``     32,768   Completion data ring, bytes
``PQ1_HDRS``           32       VC1 posted header queue, entries (advertised PH)
``PQ1_BYTES``          8,192    VC1 posted payload ring, bytes (advertised PD x 16)
``NPQ1_HDRS``          32       VC1 non-posted header queue, entries (NPH, NPD)
``CPL_RING1_BYTES``    8,192    VC1 completion data ring, bytes
=====================  =======  ======================================================

2.9 Port timing
---------------

Every port but ``clk_i`` and ``rst_ni`` is synchronous to the rising edge of ``clk_i``. The registers outside the block that drive its inputs and take its outputs are assumed to see that edge 150 ps after it reaches ``clk_i`` (their clock tree latency), and each port has a delay outside the block from those registers' edge. The following table gives these delays and the window after the edge at ``clk_i`` in which each port may change.

==========================  ================  ================  ==========================
Ports                       Min delay (ps)    Max delay (ps)    Window at the pin (ps)
==========================  ================  ================  ==========================
Inputs                      20                917               170 to 1,067
Outputs                     20                917               180 to 1,961
==========================  ================  ================  ==========================

An input must be stable outside its window. An output changes only inside its window, which follows from the delays with 50 ps of clock uncertainty. ``rst_ni`` is asynchronous, and its release is synchronized inside the block (section 10).

3 LPHY Interface
================

3.1 Beats and markers
---------------------

Each direction carries 32 DWs per beat. Byte i of a packet in transmission order is in bits [8i+7:8i] of the packet's DW sequence, so the first byte of a DW is in its bits [7:0]. A TLP header's Fmt field is therefore in bits [7:5] of its first DW.

A beat has up to four start markers and up to four end markers. Valid markers are packed from slot 0 and sorted by DW position. A packet may span beats, and at most one packet crosses each beat boundary. DWs outside packets carry no meaning. On transmit, packets within a beat follow each other with no idle DW between them. On receive, idle DWs may appear anywhere between packets. Every packet on the receive interface is at least two DWs long. The LPHY drops shorter fragments.

3.2 Packet formats
------------------

A TLP on the LPHY interface is a sequence DW, the TLP header and data, and an LCRC DW. The sequence DW holds ``{4'b0000, seq[11:8]}`` in byte 0 and ``seq[7:0]`` in byte 1, and zero in bytes 2 and 3. The LCRC is the CRC-32 of the PCI Express Base Specification (Data Link Layer, LCRC) over bytes 0 and 1 of the sequence DW and then every TLP byte. It is computed like the Ethernet frame check sequence, so the LCRC DW equals ``zlib.crc32(bytes([seq_byte0, seq_byte1]) + tlp_bytes)`` with its least significant byte in bits [7:0]. A nullified TLP carries the bitwise inverse of that value.

A DLLP is two DWs. The first holds the four DLLP bytes, type in byte 0. The second holds the 16-bit DLLP CRC in bytes 0 and 1 and zero in bytes 2 and 3. The CRC is computed over the four DLLP bytes with the reflected polynomial 0xD008 from the seed 0xFFFF and sent inverted, least significant byte first.

The following table gives the DLLP type codes that the block sends or acts on. The low three bits of a flow control type hold the VC ID, 0 or 1 here. The codes below are those of VC0, and VC1 adds 1 to each flow control code. Flow control DLLPs of VC 2 to 7 are discarded and counted (section 12.2).

===================  ==============  ============================================
DLLP                 Code            Use
===================  ==============  ============================================
Ack                  0x00            Sent and received, 12-bit sequence number
Nak                  0x10            Sent and received, 12-bit sequence number
InitFC1-P/NP/Cpl     0x40/0x50/0x60  Sent and received during FC_INIT1
InitFC2-P/NP/Cpl     0xC0/0xD0/0xE0  Sent and received during FC_INIT2
UpdateFC-P/NP/Cpl    0x80/0x90/0xA0  Sent and received in DL_Active
NOP and others       \-              Received and ignored
===================  ==============  ============================================

Flow control DLLPs carry HdrFC in bits [21:14] and DataFC in bits [11:0] of the first DW in specification bit order, with both scale fields zero. The Fmt and Type encodings follow the PCI Express Base Specification (Transaction Layer, Fmt and Type fields).

3.3 Link control signals
------------------------

``lphy_link_disable_o`` is raised on each of three events: leaving reset while LinkUp is high, the second DL_Init timeout expiry of one DL_Init period, and the start of containment. Once raised it stays high while containment is active and until LinkUp has been sampled low. It falls at the first clock edge that follows an edge at which ``lphy_link_up_i`` was sampled low, provided containment is not active in the cycle between the two edges. It is therefore never released while LinkUp is high. The LPHY must take LinkUp low while link-disable is high and may bring it up again once link-disable has fallen. Because a retrain keeps LinkUp high, link-disable is the only way for this side to restart both data link layers together.

``lphy_retrain_o`` is a one-cycle pulse on each of three events: REPLAY_NUM rollover in DL_Active, a retrain request written to the control register in DL_Active, and the first DL_Init timeout expiry of a DL_Init period. ``lphy_recovery_i`` must be high while the LTSSM is in Recovery. While it is high the replay timer is held and REPLAY_NUM does not change.

The DL_Init timeout escalates in two steps. The following table gives the edges at which the ports change when the InitFC exchange does not complete. Edge 0 is the first clock edge at which ``lphy_link_up_i`` is sampled high after being sampled low, and T is the value of ``INIT_TIMEOUT``.

========  ==========================================================================================
Edge      Event
========  ==========================================================================================
1         DL_Init begins in FC_INIT1, and the init timer is loaded with T
T + 1     First expiry. ``lphy_retrain_o`` rises, the timer is loaded with T again, and the block
          stays in its FC_INIT stage with the credits recorded so far
T + 2     ``lphy_retrain_o`` falls
2T + 1    Second expiry. ``lphy_link_disable_o`` rises and the block enters DL_Inactive
========  ==========================================================================================

The timer runs in every cycle of DL_Init, across both FC_INIT stages, and only the entry to DL_Init and the first expiry load it. The change from FC_INIT1 to FC_INIT2, received DLLPs and ``lphy_recovery_i`` do not affect it. The second expiry therefore comes T cycles after the first whatever the LPHY does, and a retrain after which the InitFC exchange has not completed by then ends in link-disable. Software must set ``INIT_TIMEOUT`` longer than the longest retrain of the LPHY. The reset value of 65,536 cycles is about 182 us at 360 MHz.

A load takes the value that ``INIT_TIMEOUT`` held before the load edge, so a write that lands at that edge first applies at the next load. A load of 0 gives a timer that never expires, and a later write of 0 does not affect a count already running. A partner that completes the InitFC exchange after the retrain takes the block to DL_Active, which stops the timer, and no link-disable follows.

An entry to DL_Active that waits only for an InitFC2 set in progress is not lost to an expiry (section 4.1). While FI2 is set, an InitFC2 set has been sent and ``lphy_link_up_i`` is high, the timer does not expire, and once it reaches 1 it holds there. The entry then takes place when the set ends. A set held open by LPHY back-pressure holds the timer for as long as it lasts. If ``lphy_link_up_i`` is sampled low while the timer holds 1, the expiry takes place at that edge. A first expiry then pulses ``lphy_retrain_o`` and the block enters DL_Inactive at the next edge because LinkUp was lost. A second expiry raises link-disable and enters DL_Inactive at once.

The escalation belongs to one DL_Init period, which ends when the block leaves DL_Init for any reason. If LinkUp is lost between the two expiries, the block returns to DL_Inactive with no error and no link-disable, and the next DL_Init starts again with a first expiry. If ``lphy_link_up_i`` was sampled low at the edge before an expiry, the expiry does not take place and the block returns to DL_Inactive with no error.

If the block enters DL_Active at the edge of an expiry, the entry wins. Neither output pulses, and the expiry is not counted as an error. Containment that starts in DL_Init takes the block to DL_Inactive at that edge and raises link-disable. This ends the DL_Init period and clears the timer, so no later expiry follows. Link control acts on containment at the edge at which it raises link-disable, one edge after ``contain_o`` rises. A first expiry at that edge sends no retrain pulse and counts in ``INIT_TO``.

3.4 Transmit when DL_Up falls
-----------------------------

No TLP, new or replayed, reaches the LPHY in or after the cycle in which DL_Up falls. In the cycle before the fall the block empties its transmit pipeline, so every beat that the LPHY has not taken by then is withdrawn, DLLPs included, and ``lphy_tx_valid_o`` may fall without the beat having been taken. A TLP that the LPHY had started is then never ended, because the transmit interface has no nullify flag, and the next beat from the block opens with a start marker. The LPHY must discard such a TLP and never send it on as a good TLP. When DL_Up falls because LinkUp fell, the TLP is lost with the link. When DL_Up falls for containment with LinkUp still high, ``lphy_link_disable_o`` rises in the same cycle, and the LPHY must either end the TLP as nullified (with EDB) or drop it when it takes LinkUp low. Nothing is sent again until DL_Init, after containment has cleared the data link. The TLPs dropped this way are those that were not acknowledged, which section 4.4 covers.

The containment clear is the only other case in which ``lphy_tx_valid_o`` falls before its beat has been taken.

4 Data Link Behaviour
=====================

4.1 States
----------

The data link control state machine follows the PCI Express Base Specification (Data Link Layer, Data Link Control and Management State Machine). DL_Inactive is left only on a rising edge of LinkUp. In DL_Init the block sends InitFC1 sets in FC_INIT1 and InitFC2 sets in FC_INIT2, one set (P, NP, Cpl) every ``FC_RESEND`` cycles. FC_INIT1 ends when InitFC1 or InitFC2 of all three types has been received. FC_INIT2 ends, and DL_Active begins, at the first clock edge at which all of the following hold:

* FI2 is set, that is an InitFC2, an UpdateFC or a TLP with a good LCRC was received in FC_INIT2 before this cycle.
* At least one InitFC2 set has been sent in FC_INIT2 before this cycle.
* No InitFC set is in progress, or the set in progress ends in this cycle.
* ``lphy_link_up_i`` is high in this cycle.

A set counts as sent in the cycle in which its third DLLP (Cpl) enters the transmit path, not when the LPHY takes it. A set is in progress from the cycle in which it is requested to that cycle, which is at least three cycles and longer under LPHY back-pressure. An InitFC2 set that starts before the other conditions are met therefore delays the entry until it ends, and the DL_Init timeout does not expire meanwhile (section 3.3). DL_Up is high only in DL_Active.

The following table gives the rules for packets that arrive in a state that does not expect them.

=========================================  ==========================================================================================
Packet and state                           Outcome
=========================================  ==========================================================================================
InitFC2 in FC_INIT1                        Recorded as the partner's initial credits, counts toward FC_INIT1
UpdateFC in FC_INIT1                       Ignored
TLP in FC_INIT1 or FC_INIT2                Dropped with no Ack or Nak and no error. In FC_INIT2 a TLP with a good LCRC still sets FI2
InitFC1 or InitFC2 in DL_Active            Ignored
Ack or Nak outside DL_Active               Ignored
=========================================  ==========================================================================================

DL_Up falls within four cycles of LinkUp falling (measured by the DL_Up test, make target ``test``). LinkUp lost in DL_Active is a Surprise Down error and starts containment. LinkUp lost in DL_Init returns the block to DL_Inactive with no error. A DL_Init that does not complete requests a retrain after ``INIT_TIMEOUT`` cycles and raises link-disable after that time again (section 3.3).

4.2 Flow Control
----------------

The block advertises on VC0 64 posted headers, 1024 posted data credits (16 KiB), 64 non-posted headers, 64 non-posted data credits, and infinite completion headers and data, and on VC1 the credits of section 12.5. It sends UpdateFC DLLPs for P and NP when credits are returned and at least every ``UPDFC_INTERVAL`` cycles while DL_Up is high (65,536 cycles for a value of 0), within the bound that the Register Map (section 4) gives, which is never below two cycles because both types share one DLLP per beat. It never sends an UpdateFC for completions.

The partner's credits are counted with 8-bit header and 12-bit data counters and the modular rules of the PCI Express Base Specification (Transaction Layer, Flow Control). A field of zero in the initial advertisement means infinite credits. The first InitFC1 or InitFC2 of each type received in FC_INIT1 sets the initial credits, which take effect on entry to DL_Active. An UpdateFC received in DL_Active sets the credit limit of its type. The block never sends a TLP that would leave fewer than zero credits of either kind available.

A finite initial posted or completion data value must cover one TLP of the smallest payload (8 credits, 128 bytes), and no initial value may leave more than half the counter range available. After an UpdateFC, the credits available for a type (the new limit minus the credits consumed, modulo the counter range) may not exceed half the range. The following table gives the checks. Each failing DLLP is a flow control protocol error (``ERR_FCPE``), which is fatal by default and starts containment when it is not masked.

=============================================  ===========================================  =============================================
DLLP and field                                 Error when                                   Action
=============================================  ===========================================  =============================================
InitFC1 or InitFC2 in DL_Init, header field    Above 128                                    Limit held at 128 if it is used
InitFC1 or InitFC2 in DL_Init, P or Cpl data   From 1 to 7, or above 2048                   Value used, held at 2048 if above
InitFC1 or InitFC2 in DL_Init, NP data         Above 2048                                   Value used, held at 2048
UpdateFC, finite field                         Available credits above 128 (header) or      The UpdateFC is ignored as a whole
                                               2048 (data)
UpdateFC, infinite field                       Nonzero                                      The UpdateFC is ignored as a whole
=============================================  ===========================================  =============================================

Each posted write TLP and each completion that the block sends carries at most the outbound payload limit of its kind. The limit is the smaller of the ``CTRL.mps`` setting and the largest of 128, 256 and 512 bytes that fits in the partner's initial data credits of that kind (posted data credits for writes, completion data credits for completions, 16 bytes a credit). Infinite credits limit nothing. The limit is 128 bytes while DL_Up is low and in the first cycle of DL_Active. The following table gives the limit for some advertisements at the reset setting of 512 bytes.

===========================================  ====================
Initial data credits of the kind             Payload limit
===========================================  ====================
Infinite, or 32 and above                    512 bytes
16 to 31                                     256 bytes
8 to 15                                      128 bytes
===========================================  ====================

A setting above what the partner's credits carry (for example 512 bytes against 16 posted data credits) is a misconfiguration. It raises no error, and every TLP is held to the advertised credits, so traffic does not stall. With the smallest legal credits (1 PH, 8 PD, 1 NPH, 1 NPD) every TLP can therefore be sent once the partner returns its credits, in both directions. When ``ERR_FCPE`` is masked after an initial data value from 1 to 7, a TLP of the kind that needs more data credits than were advertised waits until containment or a reset, and only the posted starvation check (``STARVE_LIMIT``) reports it. A read waiting behind it ends in a completion timeout.

4.3 Receive rules
-----------------

A TLP is accepted when its LCRC is good, its receive-error flag is low, its sequence number equals NEXT_RCV_SEQ and the state is DL_Active. TLPs that end in one beat are checked in order of position. The following table gives the outcome of each other case.

=====================================================  ============================================  ==================
Case                                                   Action                                        Error
=====================================================  ============================================  ==================
Flag set and LCRC equal to the inverse (nullified)     Discard, no Nak, NEXT_RCV_SEQ kept            Counted only
Bad LCRC, or flag set with any other LCRC              Discard, Nak unless NAK_SCHEDULED             Bad TLP
Sequence number ahead of NEXT_RCV_SEQ                  Discard, Nak unless NAK_SCHEDULED             Bad TLP
Sequence number behind NEXT_RCV_SEQ (duplicate)        Discard, Ack for NEXT_RCV_SEQ-1               Counted only
DLLP with bad CRC or flag set                          Discard                                       Bad DLLP
=====================================================  ============================================  ==================

A Nak names NEXT_RCV_SEQ-1 and sets NAK_SCHEDULED, which clears when the next TLP is accepted. After accepting TLPs the block sends an Ack for NEXT_RCV_SEQ-1 when the AckNak latency timer (``ACK_LATENCY`` cycles from the first unacknowledged TLP) expires. An Ack or Nak that names neither ACKD_SEQ nor an outstanding sequence number is dropped and is a Data Link Protocol Error (fatal).

4.4 Transmit and replay
-----------------------

Sequence numbers start at 0 in every DL_Active period. Every TLP is kept in the 32 KiB replay buffer until acknowledged, and the buffer holds up to 1,024 TLPs. A Nak, or the replay timer expiring after ``REPLAY_TIMEOUT`` cycles without an Ack that purges, starts a replay of every unacknowledged TLP in order, and new TLPs wait until it ends. A Nak that arrives during a replay purges what it acknowledges, and the replay restarts from the oldest remaining TLP at the next TLP boundary. The fourth replay without an intervening purge requests a retrain and is a correctable error. Only an Ack or Nak that purges resets REPLAY_NUM and restarts the replay timer. The timer is held while a replay is in progress and while ``lphy_recovery_i`` is high, and a ``REPLAY_TIMEOUT`` of 0 disables it. The protocol models of the model-checking document let the timer expire during a replay as well, so their proofs cover this narrower behaviour. The remaining Ack, Nak and replay rules are those of that document, section 3.

Packets are taken for transmission at packet boundaries. A TLP that has started is finished before any other packet starts, and a DLLP never enters a TLP. Among the packets that can be taken at one boundary the order is Ack or Nak, then InitFC or UpdateFC, then a replayed TLP, then a new TLP. A flow control DLLP that has been passed over once goes ahead of the next Ack or Nak, so neither class starves. UpdateFC-P and UpdateFC-NP take turns. The position of a DLLP within one beat carries no order against the other packets of that beat, because the LPHY and the partner take a beat whole. TLPs leave in sequence order, by DW position within a beat and from beat to beat.

The following table gives the longest wait of each DLLP. A wait is the number of cycles with ``lphy_tx_ready_i`` high after the cycle of the starting event, up to and including the cycle in which the LPHY takes the beat that carries the start of the DLLP. The LPHY takes a beat only in such a cycle, so each bound also holds when only the cycles in which a beat is taken are counted. The end of a received TLP is the receive beat that carries its end marker. A Nak is owed for a TLP with a bad LCRC or receive-error flag, or with a sequence number ahead of NEXT_RCV_SEQ, while NAK_SCHEDULED is clear. Credits are returned by the pop or last payload read of the Receive Buffers, section 6, which the ports do not show. The credits of a posted TLP are returned before its last data beat on the AXI master, so the third bound also holds from that beat. The bounds hold in DL_Active outside containment and were derived for full TLP load in both directions.

=============================================  ========================================  ==========================================
Starting event                                 DLLP                                      Bound, ready cycles
=============================================  ========================================  ==========================================
End of an accepted TLP                         Ack or Nak naming it or a later TLP       The larger of ``ACK_LATENCY`` + 58 and 104
End of a TLP for which a Nak is owed           Nak                                       104
Return of P or NP credits                      UpdateFC of that type with those credits  147
UpdateFC of P or NP taken by the LPHY          Next UpdateFC of the same type            ``UPDFC_INTERVAL`` + 145
=============================================  ========================================  ==========================================

The sequence check sees a TLP four cycles after its receive beat. The AckNak latency timer starts when it accepts the first TLP not yet covered by an Ack or Nak, and the Ack is offered to the packer ``ACK_LATENCY`` + 3 cycles later. A Nak is offered two cycles after the check. An owed Ack or Nak can wait for an earlier one that holds its one-entry slot, and that one is taken into the packer within 47 ready cycles of its offer, counted from and including the cycle of the offer. An owed UpdateFC can wait for the flow control DLLP that holds its slot and for one UpdateFC of the other type, each taken within 47 ready cycles of its offer. Once offered, a DLLP reaches the LPHY within 52 ready cycles, again counted from the cycle of its offer. In that time it waits for the end of the TLP being packed (at most 135 DWs with the sequence DW and LCRC), for one DLLP of the other class and the TLP taken with it, for up to two beats closed early on their marker limits, and for the beats ahead of it (at most 18 in the beat queue and the output registers, and 4 in the packing ring). The bounds take the beats of a started TLP to be offered by its source in consecutive cycles, as the transmit queues offer them, and each cycle in which the source of a started TLP has no beat for it lengthens a wait by one cycle. The replay reader was not shown to offer a started TLP in consecutive cycles, so during a replay the bounds rest on that assumption. In the bounds on the next UpdateFC an ``UPDFC_INTERVAL`` of 0 counts as 65,536. The quiet-link bound of ``UPDFC_INTERVAL`` is given in the Register Map, section 4.

While ``VC_CTRL.vc1_en`` is set, the flow control DLLPs of both VCs (VC1 InitFC sets in VC1 FC_INIT1 and FC_INIT2, and UpdateFCs of either VC) share the flow control class. They take turns at it: when both VCs have one due, the VC whose DLLP was not built last goes first, and within each VC UpdateFC-P and UpdateFC-NP take turns as before. The order between the classes and the Ack and Nak bounds do not change. An owed UpdateFC of either VC can then wait for the flow control DLLP that holds its slot, a DLLP of the other VC, one UpdateFC of the other type of its own VC and a second DLLP of the other VC, each taken within 47 ready cycles of its offer. Ahead of each VC1 InitFC that takes its turn from a VC0 UpdateFC the slot stays empty for one cycle. The following table gives the two bounds that change while VC1 is enabled. With VC1 disabled the table above holds unchanged.

=============================================  ========================================  ==========================================
Starting event                                 DLLP                                      Bound, ready cycles
=============================================  ========================================  ==========================================
Return of P or NP credits of VC0 or VC1        UpdateFC of that VC and type with those   243
                                               credits
UpdateFC of P or NP of VC0 or VC1 taken by     Next UpdateFC of the same VC and type     ``UPDFC_INTERVAL`` + 241
the LPHY
=============================================  ========================================  ==========================================

VC1 has no bound on its InitFC sets, because VC1 negotiation has no timeout. Its sets start ``FC_RESEND`` cycles apart as those of VC0 do, and at most one VC0 UpdateFC is built between two DLLPs of one set.

The ports do not show when a DLLP falls due, so the order can be checked there only through these bounds. A TLP start, new or replayed, and a flow control DLLP can be taken in a beat after the receive beat that makes an Ack or Nak owed and before the beat that carries it, and an UpdateFC can be taken in a beat ahead of an owed Ack or Nak. Such an order is a violation only when the Ack, Nak or UpdateFC that was passed arrives later than its bound. Within a beat the DLLPs can stand at any position, and the TLPs stand in sequence order.

A TLP that has been sent and not acknowledged when the link goes down may or may not have reached the partner, so it is discarded and is never sent again after the link returns. Every TLP discarded with the link is counted in the outbound field of ``DISCARD_COUNT`` (register map document, section 3.7).

5 AXI Slave (Outbound)
======================

5.1 Windows
-----------

Every AXI slave request is decoded by its first and its last byte against three windows. A request whose first and last bytes do not lie in one window gets DECERR at once. Where windows overlap, the memory window is taken before the I/O window and the I/O window before ECAM.

=================  ===========================================  ============================================
Window             Range                                        Request
=================  ===========================================  ============================================
Memory             [MEM_BASE, MEM_LIMIT]                        Memory read or write at address + MEM_OFFSET
I/O                [IO_BASE, IO_LIMIT]                          I/O read or write at address - IO_BASE
ECAM               [ECAM_BASE, ECAM_BASE + ECAM_BUSES x 1 MiB)  Configuration read or write
=================  ===========================================  ============================================

A memory request goes to the AXI address plus MEM_OFFSET with bits [11:0] of MEM_OFFSET ignored, and uses a 3-DW header when that PCIe address is below 4 GiB and a 4-DW header otherwise. For ECAM the offset holds the bus in bits [27:20], device in [19:15], function in [14:12] and register in [11:2]. The request is Type 0 when the bus equals ``SECONDARY_BUS`` and Type 1 otherwise. I/O and configuration requests carry one DW. Only INCR bursts are accepted, and a FIXED or WRAP burst gets SLVERR.

5.2 Requests
------------

Writes are split into TLPs at the posted payload limit (section 4.2) and at 4 KiB boundaries, at addresses aligned to the limit, and at every gap in the write strobes, so that the enabled bytes of every TLP are contiguous. A DW whose enabled bytes are not contiguous is sent alone as a TLP of one DW. A burst of beats of one or two bytes makes one TLP per beat. A write with every strobe low sends no TLP and gets OKAY. The limit is sampled once for each write, when its address is decoded, and every TLP of that write uses it, also when the limit changes before its last W beat. Decoded writes wait in a two-burst queue behind the write that is taking W beats, which is not one of the two. A write is decoded one cycle after its AW handshake while the queue has room. Otherwise it is decoded once the write taking W beats has ended, which is after that write's last W beat is accepted, so with W held the first three writes are decoded at once and the fourth only after the first write's last W beat. Reads are split at the maximum read request size (``MRRS``) and at 4 KiB boundaries, and each TLP takes one tag. With 10-bit tags the tag is ``{generation, index}``, the generation running 01, 10, 11 per index. The containment clear restarts every index at generation 01, because every request has had its outcome by then. With 8-bit tags the tag is the index. Requester ID is ``ROOT_ID``, the TC is that of section 12.4 and the attributes are zero.

5.3 Responses
-------------

A posted memory write gets OKAY on B when each of its TLPs has been accepted into the transmit queue or discarded with the link. An I/O or configuration write gets B when its completions arrive. A read returns its R beats in address order, each once the completions that carry its bytes have arrived. Responses follow the order AXI requires for each ID. B responses are returned in AW order across all IDs. The following table gives the response for each outcome.

========================================================================  ==============
Outcome                                                                   Response
========================================================================  ==============
Successful completion                                                     OKAY with data
Completion with UR, or with a reserved status                             DECERR
The same for a configuration read, ``CTRL.cfg_ur_ones`` set               OKAY, all ones
Completion with CRS for a configuration read, ``CTRL.cfg_ur_ones`` set    OKAY, all ones
Completion with CRS for a configuration read, ``CTRL.cfg_ur_ones`` clear  SLVERR
Completion with CRS for a configuration write                             SLVERR
Completion with CRS for a memory or I/O request                           DECERR
Completion with CA, or poisoned completion                                SLVERR
EP on a completion without data                                           Ignored
Completion that breaks the completion rules (section 5.5)                 SLVERR at once
Completion timeout (``CPL_TIMEOUT`` ticks of 1024 cycles)                 SLVERR
DL_Up low, or containment                                                 SLVERR at once
Address outside every window                                              DECERR at once
========================================================================  ==============

A completion with a reserved status is handled as one with UR, as the PCI Express base specification requires, also for the all-ones response.

DL_Up low and containment rank above an address outside every window. A read or write whose address is decoded with DL_Up low, in containment, or after DL_Up has been low at any time since its AW or AR handshake gets SLVERR, also when the address lies outside every window.

R data for a read is returned only after every inbound posted write received before its completion has its B response, unless the completion has Relaxed Ordering set.

The response of a write that meets a DL_Up fall is decided by the cycle in which its last W beat is accepted. Let F be the first cycle in which DL_Up is low. A write whose AW and last W beat were both accepted before cycle F keeps the response it would have had with the link up, which is OKAY for a posted memory write, even if some of its TLPs had not yet been sent. Those TLPs are discarded with the link, and each is counted once in the outbound field of ``DISCARD_COUNT``, whether it was still in the AXI slave, in the transmit queues or in the replay buffer. A write whose AW was accepted before cycle F and whose last W beat is accepted in cycle F or later gets SLVERR, whatever its address, and sends no further TLP. A write whose AW is accepted while DL_Up is low gets SLVERR at once. The following table gives the outcomes at the boundary.

==========================================================  =============================================================
Write                                                       Outcome
==========================================================  =============================================================
Last W beat accepted in cycle F - 1                         OKAY, its TLPs not yet sent are discarded
Last W beat accepted in cycle F                             SLVERR
AW accepted before F, last W beat accepted in F or later    SLVERR, also for a write decoded ahead of the current one
AW accepted while DL_Up is low                              SLVERR at once
I/O or configuration write, last W beat before F            Response of its completions, or SLVERR from containment
==========================================================  =============================================================

From cycle F on, and while DL_Up stays low, the AXI slave passes no TLP to the transmit queue. Posted TLPs that it still holds are discarded. Non-posted requests that it holds are kept, to be dropped by containment or sent when DL_Up rises again without containment. A write whose AW and last W beat fall in one period of DL_Up high is answered as if the link had not fallen, even when that period follows a fall. Containment leaves these responses unchanged, except that a write whose address is decoded while containment is active (section 5.2) gets SLVERR at once.

5.4 Limits
----------

Up to 256 non-posted TLPs are outstanding. A read is accepted at its AR handshake, and only while its completion space (section 5.5, summed over its TLPs) is free in the completion buffer of its VC (32 KiB for VC0) and the R beats owed by all accepted reads, its own included, stay at or below 448, so containment answers all of them within 512 cycles. Until then ``s_axi_arready`` stays low. A read that needs more completion space than the largest read inside one 4 KiB page (1,792 granules on VC0, 257 on VC1), or than the whole buffer where that is smaller, is accepted while that much is free, and its TLPs then wait for their own space. Only a read that crosses 4 KiB, which AXI does not allow, or a large I/O or configuration read at a reduced buffer size needs that much.

5.5 Received completions
------------------------

A read TLP of n DWs holds ceil(n / 4) granules of 16 bytes in the completion buffer, plus one when it does not start on a 16-byte boundary, from its acceptance until its outcome. Every received completion is matched to its request before its data is stored, and only data that fits in its own read's space is stored. A completion whose LCRC and header rules pass is discarded without taking buffer space, logged in the first-error header log and counted once as an Unexpected Completion (non-fatal) in each of the following cases, taken in this order:

=====================================================================================================  ====================
Case                                                                                                   Kind
=====================================================================================================  ====================
No request outstanding on Tag[7:0], or Tag[9:8] = 00 with 10-bit tags                                  Unused tag
Tag[9:8] differs from the generation sent with the request (00 with 8-bit tags)                        Stale generation
Requester ID other than ``ROOT_ID``                                                                    Wrong Requester ID
Length more than the DWs the request still owes, or more granules than it still holds                  Too long
=====================================================================================================  ====================

A request owes its Length in DWs (one for I/O and configuration reads, none for writes) less the Length of each earlier completion of it that was not discarded, including completions that end in the same beat ahead of it. A completion's granules are counted from its Length at the address its request expects next, whatever its Lower Address. A completion without data owes nothing. Such discards never delay or displace a valid completion. A completion that is not discarded is then checked against its request as in section 5.3, with the errors of the Register Map, section 6.1. That check is serialized with the completion timeout, so a completion that meets its request's timeout either gives the outcome or, arriving after it, is counted once as an Unexpected Completion. A request whose timeout falls due gets its outcome within 256 cycles of the timer tick at which it falls due, whatever completions arrive meanwhile.

A completion with status SC that is not discarded breaks the completion rules when its Byte Count is not the number of bytes its memory read still expects, its Lower Address is not that of the next byte, its Length does not end a final completion at the last byte, a completion that is not final does not end on a 64-byte RCB boundary, a memory read completion carries no data, an I/O or configuration read completion does not carry exactly one DW, or a write completion carries data. It is dropped, its header is logged and it counts as a Malformed TLP (fatal by default). Because it has already been taken off what its request owes, no later completion can complete that request, so the request ends at once with SLVERR and every later completion of it is an Unexpected Completion. A completion that was not discarded and still finds no space, which the space rule above excludes for completions that follow the 64-byte RCB, is dropped, logged and counted as a Receiver Overflow (fatal), never lost without an error.

6 AXI Master (Inbound)
======================

6.1 Writes
----------

Posted memory writes from the link go to the AXI master in arrival order on the write ID of their VC (0 for VC0, 1 for VC1), with AxCACHE 0b0010 so that a B response means the data has landed, as INCR bursts of 128-byte beats split at 4 KiB boundaries, with strobes from the byte enables. Up to 128 writes are outstanding. The fabric must keep writes with one ID in order to memory. A write whose address lies in the MSI window [MSI_BASE, MSI_LIMIT] is an MSI and is issued only after every earlier posted write has its B response.

6.2 Reads
---------

A memory read from the link is split into AXI read bursts at 4 KiB boundaries and is issued on the read ID of its VC only after every posted TLP of its VC received before it has retired. A posted TLP retires on its last B response, when it is dropped, or when it is consumed as a message, and retirement is counted in arrival order. The decision does not depend on how long the read waits: a read held while any number of later posted TLPs arrive and retire (for example while ``m_axi_arready`` is low) is issued once those before it have retired. Up to 128 reads are outstanding.

The read data returns as completions with the Completer ID ``ROOT_ID``. Each completion carries at most the completion payload limit, which is the smaller of the MPS setting and the largest payload that the partner's initial completion data credits allow (section 4). The limit is sampled once for each read, when the bridge decodes its header, which is before its AR is raised on the AXI master, so all completions of a read follow one value and a change of the setting after its AR has been raised does not alter them. The first completion ends at the next address aligned to the limit and each later one carries the limit or the remainder, so every completion but the last ends on a 64-byte RCB boundary.

6.3 Firewall
------------

Sixteen windows, each with a 4 KiB-granular base and limit and separate read and write enables, decide which inbound accesses reach the fabric. A posted write that touches a byte outside every enabled write window is dropped and logged as an unsupported request. A read outside every enabled read window is answered with an Unsupported Request completion.

6.4 Inbound errors
------------------

The following table gives the outcome of each inbound error.

==============================================  =====================================================  =========================
Case                                            Outcome                                                Error class
==============================================  =====================================================  =========================
Malformed TLP                                   Dropped, header logged                                 Fatal
ECRC error                                      Dropped, header logged                                 Non-fatal
Poisoned posted write                           Dropped, never written to memory, header logged        Non-fatal
Unsupported request, posted                     Dropped, header logged                                 Non-fatal
Unsupported request, non-posted                 Completion with UR, header logged                      Non-fatal
TLP beyond the advertised credits               Dropped                                                Fatal (Receiver Overflow)
AXI read SLVERR or DECERR                       Completion with CA or UR                               Non-fatal
AXI write SLVERR or DECERR                      Logged                                                 Non-fatal
==============================================  =====================================================  =========================

The ECRC of a TLP with TD set is the LCRC's CRC-32 over the header and data with Type bit 0 and EP taken as 1, placed after the data with its least significant byte first, so it equals ``zlib.crc32`` of those bytes. Every TLP that the data link accepted and the transaction layer then dropped returns its credits at once. A TLP with an undefined Fmt and Type takes and returns no flow control credit. A read ends at the first completion whose R beats include an error. That completion carries no data and has status CA if any of its beats had SLVERR, UR otherwise. AXI_M counts once for the read. A root port accepts memory reads and writes and messages from below. Every other non-posted request (I/O, configuration, locked reads, AtomicOps) is answered with UR.

7 Messages and Interrupts
=========================

Assert_INTx and Deassert_INTx messages set and clear ``intx_o`` per pin. A message takes effect only after the posted writes received before it have their B responses. ``intx_o`` clears when DL_Up falls. ERR_COR, ERR_NONFATAL and ERR_FATAL messages set bits in the root error status register. ERR_FATAL starts containment when enabled in the control register. PM_PME sets PME status and ``pme_o`` until software clears it.

The root port takes LTR, PM_PME, PME_TO_Ack, Assert_INTx, Deassert_INTx, ERR_COR, ERR_NONFATAL and ERR_FATAL from below, without data and routed to the root complex, by broadcast, locally or by gather to the root. Any other message is an unsupported posted request: one whose routing is none of these (by address, by ID or reserved), one with another code, or one of these codes carrying data. It is dropped, its header is logged and UR counts it once, and no completion is sent. A Vendor-Defined Type 1 message with one of these routings is dropped without an error. Every dropped message returns its credits at once and retires in posted order like a dropped write.

8 Registers
===========

The register map is given in the register map document, and ``sw/frp_regs.h`` carries the same offsets and fields for software. Every error has a status bit, a mask, a severity for uncorrectable errors and a saturating counter. TLP errors also load the first-error header log.

An error counter counts every event, not every cycle with an event. Each bad, nullified or duplicate TLP and each bad DLLP counts once, also when up to four of them end in one receive beat, and so does each malformed, ECRC, poisoned or unsupported TLP found by the checker, up to five per beat. Two parts of the block reporting the same error in one cycle add both events. A counter saturates at 0xFFFF. The status bit, the output levels and the first-error header log take any number of events of one error in a cycle as one.

9 Containment
=============

A fatal error that is not masked, LinkUp lost in DL_Active, or a received ERR_FATAL when enabled starts containment. Containment drops DL_Up within four cycles of its trigger and raises ``contain_o`` and ``lphy_link_disable_o``. It blocks every new inbound TLP, lets AXI master transactions already issued finish and discards the data of issued reads, answers every outstanding outbound read and non-posted write with SLVERR at one response beat per cycle (posted writes as section 5.3 gives), answers new AXI slave requests with SLVERR, and discards queued TLPs and the replay buffer. It ends when everything has drained and LinkUp has been sampled low. The data link and transaction state is then cleared, and the block restarts at once when ``AUTO_RESTART`` is set, or when software writes the release bit.

During containment the AXI slave takes addresses only in open cycles, so that a stream of new requests cannot postpone the end of containment. From the first cycle of containment ``s_axi_awready`` and ``s_axi_arready`` are held low until the outbound side has drained, which is when every AXI slave request it has accepted has had its response and no TLP of it is left. Both are then raised, and after the next address handshake on either channel both are held low again until the outbound side has drained once more. An AW and an AR can be taken in the same cycle. Containment ends in a cycle in which the outbound side has drained and the rest of the block has too. An open cycle comes only after such a cycle of the outbound side, so once the rest of the block has drained, the requests of at most one open cycle are still held, and containment ends as soon as they have been answered. Every request accepted during containment gets exactly one response, SLVERR (for a write, after its last W beat).

The following table gives the response times of requests taken in an open cycle O with ``s_axi_rready`` and ``s_axi_bready`` high, for a burst of B beats (``AWLEN`` or ``ARLEN`` plus one) whose W beats are offered without gaps. The first W beat is taken in cycle O + 3. The last column applies when the rest of the block has drained, and an AW and an AR taken in the same cycle are answered side by side. A burst that crosses a 64 KiB boundary, which AXI does not allow, is answered two cycles later.

=======  ================================  =====================================
Request  Last response                     First cycle with ``contain_o`` low
=======  ================================  =====================================
Write    B handshake in cycle O + B + 6    O + B + 8
Read     Last R beat in cycle O + B + 8    O + B + 10
=======  ================================  =====================================

Let T0 be the latest of the following cycles of a containment, of those that occur: the first cycle in which LinkUp is sampled low, the cycle of the B response of the last inbound write issued on the AXI master, and the cycle in which the last R beat of the last inbound read issued on the AXI master is taken. ``contain_o`` falls within 1,024 + W + L cycles of T0, whatever the fabric offers on ``s_axi_awvalid`` and ``s_axi_arvalid``, when the following hold:

- ``AUTO_RESTART`` is set throughout the containment.
- No software release meets a trigger in one cycle while ``contain_o`` is high. Such a release is void, and containment then ends only on a later release whatever ``AUTO_RESTART`` says (section 11). A trigger or a release alone does not change the bound.
- The fabric accepts every R and B beat that the block offers on the AXI slave (``s_axi_rready`` and ``s_axi_bready`` high).
- From T0 on, ``s_axi_wvalid`` is high in every cycle in which a write accepted on the AXI slave still owes a W beat, except that a write taken in an open cycle O need not be offered before cycle O + 3.

W is the number of W beats that writes accepted before T0 still owe at T0. It is at most 1,024, for four bursts of 256 beats accepted before containment and not yet written. L is 0 when no address is taken in or after T0. Otherwise L covers the requests taken in the last cycle of the containment with an address handshake, and it is 10 cycles plus the larger of their burst lengths B (12 cycles for a burst that crosses a 64 KiB boundary). L is at most 268 cycles, so the bound is at most 2,316 cycles from T0 (1,024 + 1,024 + 268).

An inbound write, an MSI included, is issued once ``m_axi_awvalid`` or ``m_axi_wvalid`` has been raised for it. An issued write completes during containment with the full data and strobes of its TLP, and containment waits for its B response. An inbound read is issued once ``m_axi_arvalid`` has been raised for it. Containment waits for every R beat of an issued read and discards them. ``m_axi_bready`` is high in every cycle after reset. During containment ``m_axi_rready`` is low only while the block holds four R beats that it has not yet discarded. A posted TLP that has not been issued when containment starts is discarded, never reaches the AXI master and is counted in the inbound field of ``DISCARD_COUNT``. Fabric memory therefore sees every inbound write either whole or not at all, and the number of whole writes equals the number of AW handshakes.

10 Reset
========

``rst_ni`` resets the whole block, which has one clock domain. Every valid and ready output is low until the third rising edge of ``clk_i`` at which ``rst_ni`` is sampled high: ``lphy_tx_valid_o``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready``, ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``, ``s_axi_bvalid``, ``s_axi_rvalid`` and ``apb_pready``. The level outputs are low too. The first cycle after reset is the cycle that follows that edge. Receive beats during reset are ignored. In the first cycle after reset the AXI slave and APB accept a request, and an AXI slave request gets SLVERR because DL_Up is low. A block that leaves reset with LinkUp high raises link-disable (section 3.3).

A reset of this block alone while the link is up therefore takes the link down. The partner sees LinkUp fall and both data link layers restart from DL_Inactive. Outbound requests outstanding at the reset get no response, because the AXI fabric must be reset with the block.

11 Requests That Meet
=====================

The following table gives the outcome wherever two requests can meet on one address or resource.

===========================================================  ===============================================================================================================
Requests                                                     Outcome
===========================================================  ===============================================================================================================
Outbound write, then outbound read of the same address       The read is not sent before the write's TLPs (posted before non-posted)
Outbound read and write on different AXI channels at once    Order free: the block orders them by acceptance
Outbound completion and an older outbound posted write       The completion waits unless RO is set, or IDO is set and its Completer ID differs from the write's Requester ID
                                                             Completions of one VC leave in the order they were formed, so an RO completion behind a waiting
                                                             completion waits with it
Inbound write, then inbound read of the same address         The read's AR waits for the write's B
Inbound read held while later posted writes retire           The read issues once the posted TLPs before it have retired, however many pass it
Two inbound writes to one address                            Issued in arrival order on one ID
Inbound write, then MSI                                      The MSI waits for the write's B
Inbound write, then completion for an outbound read          R data waits for the write's B unless the completion has RO set
Completion and completion timeout of one request together    Exactly one outcome: the completion stage and the timeout scan are serialized
Stray completion and a valid one of the same request         The stray is discarded and counted, the valid one is taken, also within one beat
Completion after its request's outcome                       Counted once as an Unexpected Completion, buffer space returned
Completion breaking the rules, then a correct one            The request ends with SLVERR at the first, the second is an Unexpected Completion
APB write-1-to-clear and a new error on one status bit       The bit stays set and the counter counts the new error
APB write to a counter and a new error of that kind          The counter is cleared and then counts the new events of that cycle
Several errors of one kind in one cycle                      Every event counts, from one unit or several
Counter at its maximum and a new error                       The counter saturates at 0xFFFF
Containment and an inbound write already issued              The write completes whole and containment waits for its B
Containment trigger during containment                       Counted only
Software release and a new trigger in one cycle              The trigger wins: containment goes on, the trigger is a retrigger, and only a later release ends it
===========================================================  ===============================================================================================================

12 Second Virtual Channel
=========================

12.1 Channels and maps
----------------------

The block has two virtual channels. VC1 is a second set of flow control credits, receive and transmit queues, completion ring and ordering state beside those of VC0. The data link layer is shared: one sequence number space, one replay buffer, one Ack/Nak protocol and one DLCMSM serve both channels, and DL_Up follows VC0 alone. VC1 is in use while ``VC_CTRL.vc1_en`` is set (register map, section 8).

Every TLP carries a TC, and the two maps of ``VC_CTRL`` assign it to a VC. TC t belongs to VC1 when ``vc1_en`` is set and bit t of the VC1 map is set, else to VC0 when bit t of the VC0 map is set, and is unmapped otherwise. TC0 always belongs to VC0. At reset both maps hold TC0 only and VC1 is disabled, so the block then behaves exactly as a single-channel port. The maps can be changed only while VC1 is disabled, because a TLP that the partner sent on one VC and this side filed under the other would return its credit on the wrong VC. The partner must use the same map. A partner whose map differs is seen as a Malformed TLP (unmapped TC) or a Receiver Overflow.

The two channels are independent ordering domains. From the transmit queues down to the LPHY, and from the receive buffers up to the AXI master, no TLP of one VC waits for the credits, queue space, ordering stamps or queue head of the other. The AXI slave's AW and AR channels are each one in-order intake, so a request that cannot enter the queue of its VC holds its AXI channel for both VCs.

12.2 Negotiation
----------------

VC0 negotiates its credits in DL_Init as section 4.1 gives. VC1 negotiates with its own FC_INIT1 and FC_INIT2, using InitFC1 and InitFC2 DLLPs with VC ID 1, one set (P, NP, Cpl) every ``FC_RESEND`` cycles. VC1 FC_INIT1 starts when ``vc1_en`` is set and VC0 is in DL_Active, whichever comes last. It ends when InitFC1 or InitFC2 of all three types of VC1 has been received, and VC1 FC_INIT2 follows. FC_INIT2 ends, and VC1 is negotiated, at the first clock edge at which FI2 of VC1 is set (an InitFC2 or UpdateFC of VC1, or an accepted TLP whose TC maps to VC1, was received in VC1 FC_INIT2 before this cycle), at least one InitFC2 set of VC1 has been sent, and no InitFC set is in progress or the set in progress ends in this cycle. VC1 has no negotiation timeout, because a partner whose software has not enabled VC1 is legal. ``VC_STATUS.vc1_pending`` (Negotiation Pending) is set from the setting of ``vc1_en`` until VC1 is negotiated.

The receive side of VC1 is open from the first cycle of VC1 FC_INIT1. A VC1 TLP that the partner sends after it has recorded this side's VC1 InitFC1 is accepted and buffered whatever this side's VC1 state, because the data link is in DL_Active and refusing it would Nak every later TLP of both VCs. Its space was advertised by that InitFC1. This side sends no VC1 TLP and no VC1 UpdateFC before VC1 is negotiated.

The following table gives the flow control DLLPs of VC1 in each state, and those of other VC IDs. Each discard in the last two rows counts once in ``VC_DISCARD``, also when several end in one receive beat.

=======================================================  ========================================================================
DLLP and state                                           Outcome
=======================================================  ========================================================================
InitFC1 or InitFC2 of VC1 in VC1 FC_INIT1                The first of each type sets the partner's VC1 initial credits
InitFC2 of VC1 in VC1 FC_INIT1                           Also counts toward the end of FC_INIT1
UpdateFC of VC1 in VC1 FC_INIT1                          Ignored
InitFC2 or UpdateFC of VC1 in VC1 FC_INIT2               Sets FI2 of VC1
InitFC1 or InitFC2 of VC1 once VC1 is negotiated         Ignored
UpdateFC of VC1 once VC1 is negotiated                   Sets the VC1 credit limit of its type (section 4.2)
Any flow control DLLP of VC1 before VC1 FC_INIT1 starts  Ignored, not counted
Any flow control DLLP of VC1 while VC1 is disabled       Discarded and counted, no error
Any flow control DLLP of VC 2 to 7                       Discarded and counted, no error
=======================================================  ========================================================================

The partner's VC1 initial credits are checked as those of VC0 (section 4.2), and each failing DLLP is an ``ERR_FCPE``. They take effect when VC1 is negotiated. LinkUp loss, containment and link-disable tear down both VCs, and VC1 negotiates again after the next entry to DL_Active if it is still enabled.

12.3 Mode changes
-----------------

The following table gives each change of mode and its effect.

================================================================  ============================================================================================
Event                                                             Effect
================================================================  ============================================================================================
VC1 enabled while VC0 is in DL_Active                             VC1 FC_INIT1 starts at once
VC1 enabled while the link is down or in DL_Init                  VC1 FC_INIT1 starts when VC0 enters DL_Active
Partner VC1 TLP while this side is in VC1 FC_INIT1 or FC_INIT2    Accepted into the VC1 receive queues; in FC_INIT2 it also sets FI2 of VC1
Partner VC1 TLP while VC1 is disabled here                        Its TC is unmapped, so it is a Malformed TLP
LinkUp loss, containment or link-disable                          Both VCs torn down; VC1 negotiates again after the next DL_Active if still enabled
VC1 disabled while idle                                           VC1 leaves use at once, its credit state is cleared, ``VC_STATUS`` reads zero apart from
                                                                  ``vc1_idle``, and its TCs become unmapped
VC1 disabled while not idle                                       VC_DISABLE error (fatal by default) and containment; VC1 stays disabled after the restart
TC/VC map written while VC1 is disabled                           Applies to every TLP accepted after the write
Map write that would change either map while VC1 is enabled       ``pslverr``, no field changes
================================================================  ============================================================================================

A VC1 that is disabled and enabled again negotiates from VC1 FC_INIT1, and a partner that stayed negotiated ignores its InitFC DLLPs, so the negotiation completes only after the partner has also left VC1 or after the next LinkUp loss. Software must therefore disable VC1 on both sides before enabling it again, or take the link down.

VC1 is idle when no VC1 TLP is queued for transmission or sent and not yet acknowledged, no VC1 request is outstanding in the tracker, and nothing received on VC1 is held in the receive buffers or the inbound bridge (``VC_STATUS.vc1_idle``). A received TLP whose TC maps to VC1 makes VC1 not idle from the cycle after the LPHY receive beat that carries the first DW of its header (cycle b + 1 for a TLP that lies within beat b). A disable is judged on the idle state in the access phase of the ``VC_CTRL`` write.

12.4 TC at each port
--------------------

The following table gives where a TC comes from and where it goes.

==========================================================  ===================================================================================================
Place                                                       Rule
==========================================================  ===================================================================================================
AXI slave, memory request                                   TC from ``s_axi_awuser`` or ``s_axi_aruser``, sampled with the address handshake
AXI slave, I/O or configuration request                     TC0, whatever the user field holds
AXI slave, memory request with an unmapped TC, or a TC      No TLP. DECERR in its place in its AXI ID's response order, and a VC_UNMAPPED error
that maps to VC1 while VC1 is not negotiated                (non-fatal, counted)
Received TLP with an unmapped TC                            Malformed TLP, dropped, header logged
Received message with a TC other than 0                     Malformed TLP, dropped, header logged
Received completion on another VC than its request          Unexpected Completion, dropped, header logged; the request ends by its timeout
Completion formed by the inbound bridge                     The TC of its request, sent on the request's VC
AXI master                                                  The TLP's TC on ``m_axi_awuser`` and ``m_axi_aruser``; VC0 traffic on ID 0, VC1 traffic on ID 1
==========================================================  ===================================================================================================

The outcomes of an AXI slave request rank in this order: DL_Up low or containment (SLVERR), an address outside every window (DECERR without a VC error), then an unmapped or unnegotiated TC (DECERR with VC_UNMAPPED).

12.5 Flow control and storage
-----------------------------

The block advertises on VC1 32 posted headers, 512 posted data credits (8 KiB), 32 non-posted headers, 32 non-posted data credits and infinite completion credits, or the values that the VC1 size parameters give (section 2.8). Each VC has its own posted and non-posted receive queues, completion ring, credit counters, UpdateFC timer and Receiver Overflow check, and the rules of section 4.2 apply to each VC alone: the FCPE checks, the payload limit from that VC's partner initial data credits, and the posted starvation limit. UpdateFCs of VC1 are sent only while VC1 is negotiated, on credit returns and on the ``UPDFC_INTERVAL`` timer as for VC0. A partner that lost this side's last VC1 InitFC2 leaves its VC1 FC_INIT2 on the next VC1 UpdateFC, which the timer sends even when no credits are returned. The VC1 receive queues are empty whenever VC1 FC_INIT1 starts, because a teardown clears them and a disable is idle only when they are empty.

A read reserves its completion space in the ring of its own VC (32 KiB for VC0, 8 KiB for VC1 at the default sizes), so completions held for ordering on one VC never stop the admission of reads of the other. The completion header queue is shared by both VCs, because completions have infinite credits and wait for order in the tracker, not in that queue. The outbound posted and completion payload stores of 16 KiB each are split into a fixed region per VC.

12.6 Shared resources
---------------------

The following table gives where requests of the two VCs meet on one resource and the outcome there.

==========================================  ================================================================================================
Resource                                    Outcome
==========================================  ================================================================================================
256 tracker entries                         While VC1 is enabled, VC0 is admitted only while it holds fewer than 256 minus
                                            ``VC1_SHARE.entries`` of them, and VC1 while any entry is free. With VC1 disabled, VC0 has all
                                            256
448 owed R beats                            The same rule with ``VC1_SHARE.beats``: a read is admitted only while the beats owed by its own
                                            VC's admitted reads, and by all, stay within their limits
AXI slave AW and AR intakes                 In order for both VCs: a request that cannot enter its VC's queue holds the channel
AXI slave responses                         In the order AXI requires for each ID, whatever VC each request used; a read whose data is
                                            complete returns while an older read of another ID waits
Completion header queue                     Shared; neither VC waits on it, because each VC's completions have their own ring space
Transmit link bandwidth                     Weighted round robin between the VCs at TLP boundaries (section 12.7)
AXI master issue                            Weighted round robin between the VCs' ordered heads with the same weights
AXI master 128 writes and 128 reads         Shared by both VCs; B and R responses are matched by ID
==========================================  ================================================================================================

The shares keep VC0 requests that are stopped by withheld VC0 credits from taking every entry or beat, so a VC1 read is still admitted.

12.7 Arbitration
----------------

The transmit arbiter keeps the P, NP and Cpl rules of section 11 inside each VC and chooses between the VCs at TLP boundaries by weighted round robin. VC0 sends up to ``VC_ARB.vc0_weight`` + 1 TLPs and then VC1 up to ``VC_ARB.vc1_weight`` + 1 TLPs in each round. A VC with no TLP that it may send, because its queues are empty or its head waits for credits or order, gives its turn away at once. A head whose payload is still being written into the transmit queues keeps the turn, unless a full payload store holds that payload back. With both VCs loaded and neither blocked, each VC's share of TLPs is its weight's share. The inbound bridge chooses between the VCs' ordered heads for AXI issue with the same weights. A weight change takes effect from the next turn of its VC.

12.8 Ordering
-------------

Ordering stamps, posted counts and the ageing of waiting stamps are kept per VC, and every rule of sections 6 and 11 that makes one request wait for posted writes applies within its VC only. An inbound read, an MSI write, an INTx change and the R data of an outbound read wait only for the posted writes of their own VC. A VC1 read therefore passes VC0 writes whose B responses the fabric holds, and a VC0 read still waits for them.

12.9 Errors
-----------

The following table gives the errors that VC1 adds. Every other error applies to each VC, and Receiver Overflow, FCPE and the starvation limit are checked per VC.

=============================================================  =====================================  ==============================
Error                                                          Action                                 Class
=============================================================  =====================================  ==============================
AXI memory request with an unmapped TC or a VC not negotiated  DECERR in its ID order, no TLP         VC_UNMAPPED, non-fatal
VC1 disabled while not idle                                    Containment                            VC_DISABLE, fatal
Received TLP with an unmapped TC                               Dropped, header logged                 MALFORMED, fatal
Receiver overflow, FCPE or starvation on VC1                   As on VC0                              As on VC0
=============================================================  =====================================  ==============================

12.10 Requests that meet
------------------------

The following table adds to section 11 the cases in which requests of the two VCs, or a request and a mode change, meet.

=================================================================  ====================================================================================================
Requests                                                           Outcome
=================================================================  ====================================================================================================
Reads on one AXI ID, one on a negotiated and one on an             Each gets its own response in the order of the ID: the unnegotiated one DECERR, the other its data
unnegotiated TC
Inbound VC0 write held at the fabric, then a VC1 read              The VC1 read issues and completes; a later VC0 read waits for the write's B
Outbound posted writes of VC0 withheld by credits, then VC1 TLPs   VC1 TLPs are sent; only the AXI intake is shared
Completions of both VCs ending in one receive beat                 Both are taken, each into its own ring, in one shared header queue
VC1 disable and a VC1 request in flight                            VC_DISABLE and containment, which answers the request with SLVERR
Map write and VC1 enable in one APB write                          Maps and enable all take effect (VC1 was disabled before the write)
=================================================================  ====================================================================================================

