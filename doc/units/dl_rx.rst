=============================
Receive Data Link Datasheet
=============================

1 Design
========

The receive data link (``frp_dl_rx``) takes every LPHY receive beat, with up to four packet starts and four ends, and has no backpressure. It locates the packets, checks the LCRC of every TLP and the CRC16 of every DLLP, checks TLP sequence numbers against NEXT_RCV_SEQ, schedules Acks and Naks, decodes DLLPs, and passes the beat on to the TLP checker with its TLP markers moved onto the data DWs.

The unit is split into a pipeline of modules, one per stage group, with the stage records defined in ``frp_dl_rx_pkg``. The following table lists the stages.

=====  ===================  ====================  ==============================================================
Stage  Module               Register              Work
=====  ===================  ====================  ==============================================================
1      frp_dl_rx_locate     input                 LPHY beat and markers
2      frp_dl_rx_locate     locate                Pair ends with starts, DW ownership, sequence numbers, DLLP DWs
3      frp_dl_rx_crc        CRC 1                 Per-DW LCRC terms, group sums, DLLP CRC16 check
4      frp_dl_rx_crc        CRC 2                 Carried state, per-packet sums, compare with residue
5      frp_dl_rx_align      held beat             Sequence check in ``frp_dl_rx_seq`` (combinational into this register)
6      frp_dl_rx_align      output                Markers moved to data DWs, headers, ``rx_tlp_o``
=====  ===================  ====================  ==============================================================

By construction a beat reaches ``rx_tlp_o`` 6 cycles after it is presented on the LPHY, within the budget of the Architecture specification, section 7. No project test target measures this latency yet. The sequence state (NEXT_RCV_SEQ, NAK_SCHEDULED, the latency timer and the owed Ack or Nak) is held in ``frp_dl_rx_seq`` and updated in the cycle that loads stage 5. The unit has no RAM.

2 Packet Location
=================

The input markers must be packed from slot 0 and sorted by position (Interface Specification, section 3.1). A packet that is open at the end of a beat is carried into the next. In each beat, end slot 0 closes the carried packet if there is one, and every other end closes the start before it. The packet still open at the end of the beat is the last start, or the carried packet if the beat has no marker. Each DW of the beat is thereby owned by at most one of five packets (four ends and the open one).

For each end the locate stage also selects the sequence number of its TLP (from its sequence DW, or carried), the DLLP body DW (the DW before the end, or the last DW of the previous beat) and the DLLP CRC DW.

Two cases break the pairing, and both are resolved here. An end in slot 0 that lies ahead of the first start while no packet is carried has lost its start, either to reset (the LPHY cannot see when the block's synchronized reset releases) or to ``ctm_i.clear``. Such an orphan end is dropped with no error, no Ack or Nak and no marker on ``rx_tlp_o``, because its packet type is unknown and framing faults are the LPHY's to report. A carried packet whose end never came is abandoned when the next beat opens with a start ahead of its first end. If it was a TLP, it is closed on ``rx_tlp_o`` as described in section 6.

3 CRC Check
===========

3.1 LCRC
--------

The LCRC register is advanced one DW at a time by a fixed linear map, so every DW can be carried to the end of its beat by a constant matrix that depends only on its position. Terms of one packet add with XOR wherever the packet starts. A sequence DW enters as its two sequence bytes with the all-ones seed folded in, using a matrix that advances the register by 16 bits less. The LCRC DW itself is included in the sum.

With the LCRC DW included, a good TLP leaves a fixed residue in the register, and seen from the end of the beat that residue depends only on the position of the LCRC DW. The check is therefore a compare against one of 32 constants. A TLP whose LCRC is the inverse of the correct one (nullified) leaves zero. No matrix depends on a signal, and no search runs across the beat.

CRC 1 forms the 32 terms and four partial sums per packet (eight DWs each). CRC 2 adds the partial sums, folds in the carried register of a packet that started in an earlier beat (advanced by one full beat), and compares. The sum of the packet still open becomes the carried register for the next valid beat. The matrices and the residue table are computed at elaboration by constant functions in ``frp_dl_rx_pkg`` from the LCRC polynomial.

3.2 DLLP CRC16
--------------

The CRC16 of the DLLP body DW is one constant matrix and a constant, compared with bits [15:0] of the CRC DW (sent inverted, low byte first). Bytes 6 and 7 of a DLLP are not checked.

4 Sequence Check and Ack/Nak
============================

4.1 TLP Outcome
---------------

The up to four TLPs that end in a beat are checked in position order. A TLP's expected sequence number is NEXT_RCV_SEQ plus the number of TLPs accepted earlier in the same beat. Every lane is compared with each possible count in parallel, so the lane chain is only a select. The count of earlier accepts is carried one-hot along the chain, and the new NEXT_RCV_SEQ is selected from the same sums (NEXT_RCV_SEQ plus 0 to 4) by that count, so no counter or adder follows the chain. The following table gives the outcome of a TLP in DL_Active (and with containment inactive), where "good" means a matching LCRC and a clear receive-error flag.

=========================================  ===============================================  ==================
TLP                                        Action                                           Error counted
=========================================  ===============================================  ==================
Good, sequence number expected             Accept, NEXT_RCV_SEQ + 1, NAK_SCHEDULED cleared  none
Good, (expected - seq) mod 4096 in 1-2048  Drop, Ack owed at once                           ``ERR_DUP_TLP``
Good, any other sequence number            Drop, Nak owed unless NAK_SCHEDULED              ``ERR_BAD_TLP``
Bad LCRC, or error flag with other LCRC    Drop, Nak owed unless NAK_SCHEDULED              ``ERR_BAD_TLP``
Error flag and inverted LCRC (nullified)   Drop silently, no sequence change                ``ERR_NULLIFIED``
=========================================  ===============================================  ==================

The duplicate window reads the 12-bit difference against half the sequence range, as the PCI Express Base Specification (section 3.6.3) does. It cannot misread a sequence number from a partner that keeps to the specification, because a transmitter never holds 2,048 or more unacknowledged TLPs.

Outside DL_Active every TLP is dropped with no Ack, Nak or error pulse, which includes TLPs sent by a partner that is ahead of this side in DL_Init. ``rx_tlp_seen_o`` still pulses for a TLP with a good LCRC in any state, for FI2 in link control.

4.2 Ack and Nak Requests
------------------------

The first accepted TLP not yet covered by an Ack or Nak loads the AckNak latency timer with ``cfg_i.ack_latency``. When it reaches zero an Ack is owed. A duplicate makes an Ack owed at once, and a Nak is owed when NAK_SCHEDULED is set. ``acknak_req_o`` is high while an Ack or Nak is owed, with ``nak`` set if a Nak is owed and ``seq`` always NEXT_RCV_SEQ-1 as it is in that cycle. An ``acknak_sent_i`` pulse covers everything owed and every accepted TLP up to then, so the request falls in the next cycle unless a new event arrived in the same cycle. A Nak owed and not yet sent is still sent if TLPs are accepted in the meantime, and it then names the newer NEXT_RCV_SEQ-1.

All of this state, NEXT_RCV_SEQ included, returns to zero outside DL_Active, while containment is active and on ``ctm_i.clear``. An Ack or Nak still owed then is dropped and never sent, because the transmit data link builds no DLLP in the cycle before DL_Up falls.

5 DLLP Decode
=============

Every DLLP with a good CRC and a clear receive-error flag is decoded in any data link state. Ack and Nak go to ``rx_acknak_o``, one report per beat carrying the last one with ``nak`` set if any was a Nak. A flow control DLLP (InitFC1, InitFC2 or UpdateFC) has the type byte ``{kind, type, 0, VC ID}``, and its VC ID decides where it goes, as the following table gives.

==============================================  =========================================================================
VC ID                                           Outcome
==============================================  =========================================================================
0                                               ``rx_fc_o[VC0]`` and ``rx_fc_slots_o`` with ``vc`` = ``VC0``
1, with ``cfg_i.vc.vc1_en`` set                 ``rx_fc_o[VC1]`` and ``rx_fc_slots_o`` with ``vc`` = ``VC1``
1 with the enable clear, or 2 to 7              Discarded with no other effect, one count on ``vc_discard_o``
==============================================  =========================================================================

``rx_fc_o`` (``dl_fc_t [VCS][FC_TYPES]``) carries one report per VC and type per beat, the last one. Every Ack, Nak and passed flow control DLLP is also reported in its end slot on ``rx_acknak_slots_o`` and ``rx_fc_slots_o``, so that replay, link control and the transmit credit gates check and count each one. The enable is read in the cycle in which the beat is decoded (stage 5). Type bytes with bit 3 set or type 11b, and DLLPs of other kinds, are ignored and not counted. A DLLP with a bad CRC or a set receive-error flag adds one to the ``ERR_BAD_DLLP`` count of ``err_o`` and never to the discard count.

All reports are registered in the same cycle as stage 5, except ``err_o`` and ``vc_discard_o``, whose counts are formed from the registered per-end flags and follow one cycle later. ``vc_discard_o`` (``ERR_CNT_W`` bits) gives the number of discards in the beat, up to four, for the ``VC_DISCARD`` counter of the register block (Register Map, section 8.5). The counts are not cleared by ``ctm_i.clear``, so an error or discard seen in the cycle before a clear still counts.

6 Output Alignment
==================

On ``rx_tlp_o`` a TLP's start marker is on its first header DW and its end marker on its last DW before the LCRC. A TLP whose sequence DW is DW 31 therefore starts at DW 0 of the next beat, and one whose LCRC is DW 0 ends at DW 31 of the beat before. To place such an end, a beat that ends with a TLP open is held in stage 5 until the next valid beat has been through the sequence check, and it leaves together with that beat's first end decision. A beat with no TLP open at its end leaves in the next cycle. Because markers move by one DW, an output beat can carry five starts or five ends, which the stream record provides for.

A TLP abandoned by the next beat (section 2) gets an end marker on DW 31 of the held beat with ``eop_ok`` low, so the checker and the receive buffers always see starts and ends in pairs. If only its sequence DW was in the held beat, its start has not been emitted yet and is dropped instead.

``eop_hdr`` is taken from the held beat and the first three DWs of the next one, or from the saved header of a TLP that started in an earlier output beat. DW 3 is zeroed for a 3-DW header. DLLPs do not appear on ``rx_tlp_o``.

7 VC1 Report
============

``vc1_rx_o`` tells link control that a VC1 TLP is on its way to the receive buffers, which count it only once it is committed. The input register decodes the TC of every TLP start from the header DW after its sequence DW, which is DW 0 of the next beat for a start in DW 31, and maps it with ``cfg_i.vc``. The output is high while a beat in the input register holds the start of a TLP whose TC maps to VC1, while such a TLP is open across beats, and for 9 cycles after its last beat, because that beat shows in the receive buffers' queue counts and credits 10 cycles after it is in the input register. Stage 5 holds a beat that ends with a TLP open until the next valid beat, so the count stops in each cycle without a beat while a packet is open. The report does not wait for the LCRC or the sequence check, so a bad or duplicate VC1 TLP also raises it. The top-level assertion ``a_vc1_rx_reported`` checks that the report is high for every VC1 TLP from the checker's output up to the receive buffers' commit.

8 Decisions and Limits
======================

The following table lists the choices made where the architecture specification is silent, and the known limits.

======================================  ==================================================================================
Item                                    Behaviour
======================================  ==================================================================================
Several errors of one kind in a beat    ``err_o`` carries a count per kind (up to four per beat), so every packet counts
Carried packet never ended              Abandoned at the next start, closed on ``rx_tlp_o`` with ``eop_ok`` low, no error
End marker whose start was not seen     Dropped silently, no error pulse, nothing on ``rx_tlp_o``
TLP shorter than three DWs              Not supported, the markers of such a TLP are not meaningful
Beat held for the next beat             A beat with an open TLP waits for the next valid beat, however long that takes
Sequence state on containment           Cleared while ``ctm_i.active`` is high, so no TLP is accepted during containment
======================================  ==================================================================================

9 Assertions
============

The modules carry concurrent assertions on the input marker order, on the pairing of ends with starts (at most one orphan end per beat), on an abandoned TLP being the one left open by the held beat, on the output marker count, on accepts only in DL_Active and only for good TLPs, on the Ack/Nak request dropping after ``acknak_sent_i``, on an owed Nak staying until it is sent unless DL_Active ends or containment starts, on every owed Ack or Nak being dropped in the cycle after such a teardown, on a sent pulse only with a request, on a Nak only when none is scheduled, on known values of every valid and request, and on the VC decode: a VC1 report only with the enable set, no DLLP both passed and discarded, and a discard only for a good DLLP. Cover points record a beat with four starts, beats with four bad TLPs or four bad DLLPs, and beats with one and with four discards (``cov_rx_four_starts``, ``cov_rx_four_tlp_errors``, ``cov_rx_four_dllp_errors``, ``cov_rx_vc_discard``, ``cov_rx_four_vc_discards``).

10 Unit Tests
=============

The receive data link unit tests (``dv/unit/dl_rx``) pack TLPs and DLLPs into LPHY beats and check every output against the receive model, which decodes each flow control DLLP from its bytes and expects it in ``rx_fc_o`` and ``rx_fc_slots_o`` or in the discard count. The following table lists the tests of the VC decode. The other tests send flow control DLLPs of VC 1 to 7 with VC1 disabled among their random DLLPs.

==================================  ==========================================================================
Test                                Case
==================================  ==========================================================================
``test_dl_rx_vc1_enabled``          VC0 and VC1 passed with their VC, VC 2 to 7 and not-flow-control types
``test_dl_rx_vc1_disabled``         VC 1 to 7 discarded and counted
``test_dl_rx_vc_discard_dense``     Beats with up to four discards beside passed DLLPs and Acks
``test_dl_rx_vc1_enable_changes``   The enable set and cleared between bursts of traffic
==================================  ==========================================================================

``test_dl_rx_nak_owed_at_teardown`` leaves a Nak owed and unsent when containment starts, and in a second round when DL_Active ends, and checks that the request is withdrawn with no assertion failing.
