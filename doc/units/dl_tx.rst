=======================================
Transmit data link (``frp_dl_tx``)
=======================================

1. Design
=========

The transmit data link takes the aligned TLP stream from the transmit queues,
gives each TLP the next sequence number, prepends the sequence DW, appends the
LCRC, writes the framed TLP to the replay buffer and packs it with replayed
TLPs and DLLPs into LPHY beats. Packed beats wait in a queue in front of the
LPHY output register, so the LPHY can take a beat in every cycle it is ready
while TLPs are waiting.

The following table lists the modules.

======================= =========================================================
Module                  Function
======================= =========================================================
``frp_dl_tx_lcrc``      NEXT_TRANSMIT_SEQ, framing, LCRC 1 and LCRC 2 stages,
                        store hand-off, drop of a TLP the replay has sent
``frp_dl_tx_dllp``      Ack, Nak, InitFC and UpdateFC DLLP build with CRC16,
                        priority, turns between the VCs
``frp_dl_tx_pack``      Packing ring of four beats
``frp_dl_tx_outq``      Packed-beat queue, skid register and LPHY output
                        register
``frp_dl_tx_pkg``       Packed-beat type and queue sizes
``frp_dl_tx_crc_pkg``   Constant LCRC and CRC16 tables, written by
                        ``gen_crc_pkg.py``
======================= =========================================================

2. Pipeline
===========

A TLP beat passes four registers between its acceptance on ``tx_tlp`` and its
first DW on the LPHY. A 3-DW read accepted on a clock edge is therefore driven
on ``lphy_tx_data_o`` after the third following edge, when the LPHY is ready,
the beat queue is empty and nothing of higher priority is waiting.

The following table gives the stages.

========== ==================================================================
Stage      Work
========== ==================================================================
LCRC 1     Sequence DW in front of the TLP (every beat moves up by one DW),
           data DWs masked by the beat's DW count, 1024-bit XOR fold to a
           32-bit partial CRC from a zero register
LCRC 2     Partial CRC and running CRC combined through one of 33 matrix
           pairs chosen by the DW count, LCRC written into its DW
Pack       Fragment rotated to the ring's write position and written with at
           most one DLLP in front of it, markers kept per ring region
Output     A ring region goes straight to the LPHY output register when the
           queue is empty, else it is written to the queue RAM
========== ==================================================================

Every TLP beat yields one framed beat, except that a TLP whose last input beat
ends at DW 30 or 31 needs one extra framed beat for the moved DW and the LCRC.
The input is then held for one cycle.

The LCRC is computed with the data left-aligned in the beat. The partial CRC
of a beat with n data DWs is multiplied by the inverse of 32 - n DWs of zero
padding, and the running CRC is advanced by n DWs. The sequence bytes enter
as a constant start value that depends only on the sequence number, with the
sequence DW treated as a zero data DW. The result equals the reflected CRC-32
of the two sequence bytes and the TLP bytes (zlib's ``crc32``).

3. Replay buffer hand-off
=========================

The framed beat in the LCRC 2 register is offered on ``store`` and may enter
the packer only in the cycle it is stored or later. ``store_valid_o`` does not
depend on the packer, so the store handshake is kept under LPHY backpressure.
The replay unit holds ``store_ready_i`` high for every beat of a TLP once its
first beat was accepted.

A TLP can therefore be in the replay buffer before the packer has taken its
first beat. Only a one-beat TLP can be stored whole in that state, because
the LCRC 2 register holds one beat. If a replay reaches such a TLP, the
packer takes the replayed copy and compares its sequence number with the TLP
waiting in the LCRC 2 register. On a match the waiting copy is marked sent
and is dropped in the next cycle, without going to the packer. The TLP then
goes out once in that replay and not again as a new TLP. A TLP whose first
beat the packer has taken is sent whole as a new TLP and may also be sent by
a replay that starts later, which is the normal case of a replay.

4. Packing
==========

The ring holds four beats of 32 DWs (4,096 bits). Each cycle the packer may
append one TLP fragment (one framed beat, new or replayed) and, between
packets, one DLLP ahead of it. A packet in progress is finished from its own
source before any other packet starts, and a DLLP never enters a TLP.
Appends stop while more than 94 DWs are held, which leaves room for one DLLP
and one whole fragment.

A full region is passed to the beat queue whenever the queue can take it. A
partly filled region is passed on only when no packet is open, no TLP is
offered in that cycle and the queue holds nothing behind the output register.
A DLLP offered in such a cycle is not added to that region, which would hold
the region for one more cycle. It is placed at DW 0 of the next region
instead, while the partly filled region is passed on. A DLLP offered
together with a TLP is added with it when both fit, and otherwise it starts
the next region in the same way and the TLP follows it in a later cycle.
A DLLP offered without a TLP while the queue holds nothing behind the output
register closes its region as it is appended, so DLLPs offered every cycle
(UpdateFCs at an ``UPDFC_INTERVAL`` of 1 or 2) leave in the next beat instead
of waiting until four fill a region.
The rest of such a region is idle, so idle DWs only ever follow the last
packet of a beat, and a beat with idle DWs is never queued behind others. A
region that already holds four starts, or that would get a fifth end, is
closed in the same way and the packet begins at DW 0 of the next beat.

The following table gives the order in which packets are taken at a packet
boundary.

===== ====================================================================
Order Packet
===== ====================================================================
1     Ack or Nak DLLP
2     InitFC of VC0 (DL_Init), or InitFC of VC1 or UpdateFC (DL_Active)
3     Replayed TLP
4     New TLP, only in DL_Active and while ``replay_active_i`` is low
===== ====================================================================

The order applies among the packets that can be taken at one boundary. A
DLLP that falls due while a TLP is being packed waits for the end of that
TLP, and one that falls due after its region was started stands behind the
packets already appended there. Positions within a beat carry no order,
because the LPHY and the partner take a beat whole. A flow control DLLP that
has been passed over once by an Ack or Nak goes ahead of the next one
(``fc_aged_q``), so each class is taken at the latest with the second DLLP
after it is offered, whatever the TLP load.

From its offer a DLLP is taken into the ring within 12 appends: at most four
more fragments of the TLP being packed (a TLP of 135 DWs with its sequence DW
and LCRC takes five), a region closed on its marker limits, the DLLP of the
other class with the TLP start appended beside it, that TLP's four further
fragments, another closed region, and the DLLP itself. Its region is then
full, closed or sealed within four more appends. It enters the ring with at
most 20 beats ahead of it (section 5), and at most 31 beats lie ahead of it
from its offer on. The longest waits that follow are given in the Interface
Specification, section 4.4, in cycles in which the LPHY is ready.

A DLLP and a TLP fragment that fit a region together also fit as the DLLP
alone, so the DLLP is appended whenever it fits, without looking at the
fragment. The DLLP sent flags that link control reads therefore do not
depend on the TLP sources. The region limits, the end position and the next
write pointer and fill are worked out for the new and the replayed fragment
in parallel from flops and the source lengths. The source choice, which
follows ``replay_valid_i``, and the append decision only select among them.
The TLP take is decided for each source, so the new TLP take and hence
``tx_tlp_ready_o`` read only the new fragment's limits, and
``replay_ready_o`` only the replayed one's.
The assertions ``a_wr_step``, ``a_fill_step`` and ``a_tlp_end_sum`` check the
selected values against the sums they replace.

5. Beat queue
=============

The queue sits between the ring and the LPHY. It holds up to 16 packed beats
with their markers in a one-read one-write RAM, followed by a skid register
and the LPHY output register. A beat is written to the RAM unless the RAM is
empty, no read is under way and the skid register is empty. In that case it
bypasses the RAM and enters the output register, or the skid register when
the output register keeps a beat that the LPHY has not taken. A RAM read is
issued only when the output and skid registers can hold its data in the next
cycle whatever the LPHY does then, so the output runs at one beat per ready
cycle while beats are queued.

The following table gives the storage.

=================== ================= ========================================
Storage             Size              Use
=================== ================= ========================================
Ring                4 x 1024 bits,    Packing, markers per region
                    flops
Queue RAM           128 x 1076,       16 packed beats with their start and
                    ``frp_ram_1r1w``  end markers. The rest of the macro's
                                      depth is unused
Skid register       1076 bits         RAM data or a bypassed beat while the
                                      output register is held
Output register     1076 bits         ``lphy_tx_*``
=================== ================= ========================================

The queue is kept at 16 beats, well below the RAM depth, because every DLLP
waits behind the beats queued ahead of it. A DLLP that enters the ring has at
most 20 beats ahead of it (two in the ring, 16 in the RAM, the skid and
output registers), and these leave at one beat per cycle in which the LPHY is
ready.

6. DLLPs
========

Each DLLP class has a one-entry slot that is filled when empty. The flow
control slot is also refilled in the cycle in which its DLLP is taken, so the
packer can take an UpdateFC every cycle. The value is
taken in the cycle the DLLP is built, and the matching ``*_sent_o`` output
pulses in that cycle (``acknak_sent_o``, ``updfc_sent_o``). ``initfc_sent_o``
pulses when the third DLLP of an InitFC set (P, NP, Cpl) enters the packer.
The UpdateFC requests of each VC are served round robin over P, NP and Cpl.

The flow control DLLPs of the two VCs share the slot and take turns at it.
``initfc_vc_i`` names the VC of the requested InitFC set, and a set is built
only in the states of its VC: VC0 in DL_Init and VC1 in DL_Active. A VC wants
the slot while its InitFC set is requested in those states or one of its
UpdateFC requests is high in DL_Active. When both VCs want it, the VC that
did not build the last flow control DLLP goes first. A VC whose turn it is
keeps the slot for its InitFC while the slot is being emptied, so the other
VC's UpdateFCs cannot refill it every cycle ahead of that InitFC, and the
slot then stays empty for one cycle. With VC1 disabled VC1 never wants the
slot and the order, timing and contents of every DLLP are those of a single
VC. The longest waits with VC1 enabled are given in the Interface
Specification, section 4.4.

The following table gives the DLLP contents.

============ ================================================================
DLLP         First DW in specification order
============ ================================================================
Ack, Nak     type 00h or 10h, 12 reserved bits, sequence number
InitFC1 P    type 40h, HdrFC 64, DataFC 1024, scale fields 0
InitFC1 NP   type 50h, HdrFC 64, DataFC 64
InitFC1 Cpl  type 60h, HdrFC 0, DataFC 0 (infinite)
InitFC2      as InitFC1 with types C0h, D0h, E0h
UpdateFC     type 80h, 90h or A0h with ``updfc_credit_i`` of that VC and type
VC1          VC ID 1 in bits [2:0] of the type byte; InitFC values HdrFC 32,
             DataFC 512 (P), HdrFC 32, DataFC 32 (NP), 0 and 0 (Cpl)
============ ================================================================

The InitFC values of the table are those of the full-size receive buffers. They are
parameters of ``frp_dl_tx`` (``ADV_PH``, ``ADV_PD``, ``ADV_NPH``,
``ADV_NPD``, and ``ADV1_PH``, ``ADV1_PD``, ``ADV1_NPH``, ``ADV1_NPD`` for
VC1), which the top level sets from the receive buffer sizes of each VC
(Receive Buffers, section 4.1).

The second DW holds the inverted CRC16 (reflected polynomial D008h, seed
FFFFh, over the four DLLP bytes) in bits [15:0] and zero in bits [31:16].

7. VC1 idle report
==================

``vc1_idle_o`` is low while a VC1 TLP that this unit has taken is not yet
acknowledged. ``tx_tlp_vc_i`` gives the VC of the TLP on the aligned stream
and is read with its first beat, when the TLP gets its sequence number. The
unit keeps the sequence number of the last VC1 TLP taken and compares it with
``ackd_seq_i`` (ACKD_SEQ from replay) in modulo 4096. Because at most 1,024
TLPs are unacknowledged, the VC1 TLP is covered once the distance from it to
ACKD_SEQ is below half the sequence space, and the report then rises one
cycle later. A new VC1 TLP in the same cycle keeps it low. The report is
registered, reset high, and set high at the fall of DL_Up and at the
containment clear, because TLPs left unacknowledged then are discarded and
never sent again. The unit's report is ANDed at the top with those of the
other units for link control and the register block.

8. DL_Up fall, containment and reset
====================================

``dl_up_fall_i`` from link control is high in the last cycle before DL_Up
falls. At the end of that cycle the packing ring, the beat queue, the skid
and output registers and the DLLP slots are emptied, as at the containment
clear, so the LPHY takes nothing more once DL_Up is low and
``lphy_tx_valid_o`` may fall while ``lphy_tx_ready_i`` is low. From then on
no TLP starts in the packer, because that needs DL_Active. Beats of a TLP
already in the LCRC stages still go to the replay buffer but wait in front of
the packer, and the replay unit stops its replay, until the containment that
follows every fall of DL_Up clears them. The sequence number is kept until
that clear.

No Ack, Nak, InitFC or UpdateFC is built in a cycle with ``dl_up_fall_i`` or
``ctm_i.clear`` high. The slots are emptied at the end of that cycle, so such a
DLLP would never reach the LPHY, and no ``acknak_sent_o`` or
``updfc_sent_o`` is given for it. A request still high then is dropped by its
source once DL_Up is low.

While ``ctm_i.active`` is high no TLP beat is accepted, started or continued
in the packer, and DLLPs still go out. A beat that the LPHY has not taken
stays in the output register, unchanged, through containment.

``ctm_i.clear`` returns the sequence number to 0 and empties the pipeline,
the DLLP slots, the ring, the beat queue and the output register. A beat in
the output register that the LPHY has not taken is dropped at the clear, so
``lphy_tx_valid_o`` falls while ``lphy_tx_ready_i`` is low. This and the fall
of DL_Up are the only cases in which it does. At the clear it is acceptable
because containment holds the link down through link-disable and does not
end before LinkUp has been sampled low, so the LPHY has no link on which to
send the beat.

9. Decisions where the plan is silent
=====================================

The following table lists them.

======================================= =====================================
Case                                    Decision
======================================= =====================================
Beat without ``sop`` outside a TLP      Accepted and dropped (flagged by an
                                        assertion)
LPHY valid low in the middle of a       Allowed. A packet may continue in a
packet                                  later beat after cycles without one
First packet of a beat                  Always starts at DW 0
Ack or Nak outside DL_Active            Not built. The request stays owed
VC0 InitFC in DL_Active, or VC1         Not built. A DLLP already in its slot
InitFC outside it                       is still sent
Stored TLP not yet taken by the packer  Its new copy is dropped when a replay
when a replay sends it                  sends it (section 3)
Depth of the beat queue                 16 beats, to bound the DLLP wait
                                        (section 5)
Order within a beat                     None. A DLLP that falls due after
                                        its region was started follows the
                                        packets already appended there
TLP partly taken by the LPHY when       Never ended. The interface
DL_Up falls                             specification (section 3.4) leaves
                                        its disposal to the LPHY
======================================= =====================================

10. Checks
==========

The assertion ``a_no_tlp_without_dl_up`` follows the packets that the LPHY
takes and fails if a beat that starts a TLP, or continues one from an
earlier beat, is taken while the state is not DL_Active. A TLP cut off by the
fall of DL_Up counts as open until the containment clear, so no part of it
may follow. ``a_lphy_hold`` requires the output beat to stay until taken,
except when DL_Up falls and at the containment clear.

The DLLP builder asserts that at most one VC has its InitFC set requested,
that a VC1 DLLP is built only in DL_Active, that a DLLP built while both
VCs want the slot is of the VC whose turn it is, that the turn passes to
the other VC after each DLLP built, and that no Ack, Nak or UpdateFC is
reported sent in a flush cycle.
``a_vc1_busy_after_start`` requires the VC1 idle report to be low after a
VC1 TLP is taken.

The following table gives the cover points.

============================= ===============================================
Cover point                   Event
============================= ===============================================
``cov_tx_four_starts``        A beat with four packet starts taken by the
                              LPHY
``cov_vc1_initfc``            A VC1 InitFC built
``cov_vc1_updfc``             A VC1 UpdateFC built
``cov_both_vcs_want``         Both VCs want the flow control slot while it
                              is free
``cov_vc1_init_holds_slot``   A VC1 InitFC keeps the slot from a VC0
                              UpdateFC
``cov_flush_with_updfc_due``  A flush while a VC has a flow control DLLP
                              due
``cov_vc1_tlp_start``         A VC1 TLP taken
``cov_vc1_acked``             The last VC1 TLP acknowledged
============================= ===============================================

11. Unit Tests
==============

The transmit data link unit tests (``dv/unit/dl_tx``) parse every LPHY beat
back into packets and check the TLPs against those offered and stored, and
the DLLPs against the requests that the unit reported sent, VC included. A
model of the VC1 idle report follows the VC of each TLP taken and the
ACKD_SEQ driven by the bench. ``test_dl_tx_read_beside_dllp`` offers single
3-DW reads with an Ack or UpdateFC requested from four cycles before to six
cycles after each, and requires every read to be driven to the LPHY after
the third edge (section 2). The following table lists the tests of VC1.

=================================== ==========================================
Test                                Case
=================================== ==========================================
``test_dl_tx_vc1_initfc``           VC1 InitFC1 and InitFC2 sets in DL_Active
                                    beside VC0 UpdateFCs requested every cycle
``test_dl_tx_updfc_round_robin``    UpdateFCs of both VCs requested every
                                    cycle alternate on the LPHY
``test_dl_tx_updfc_vc_mix``         Random UpdateFC requests of both VCs under
                                    TLP and Ack load, each on the LPHY within
                                    the two-VC bound (243 ready cycles)
``test_dl_tx_vc1_idle``             VC1 idle report over random VC mixes and
                                    Acks, through the sequence wrap
``test_dl_tx_vc1_idle_link_down``   VC1 TLPs unacknowledged when DL_Up falls
``test_dl_tx_dl_up_fall_dllps_due`` Acks and UpdateFCs of both VCs requested
                                    in every cycle up to and through the DL_Up
                                    fall, none reported sent in its last cycle
=================================== ==========================================

12. Measurements
================

The posted-write throughput with random LPHY acceptance is measured by the
transmit data link unit tests that ``make test`` runs.

The following table gives the unit built alone at the slow corner (``make
synth-unit UNIT=dl_tx``), with VC1 and, for comparison, on the RTL of the
single-VC release run through the same synthesis version.

=================== ============ ===============================================
RTL                 Slack        Worst path
=================== ============ ===============================================
With VC1            +21.0 ps     ``replay_beat_i`` through the packer's append
                    (estimate    decision to the DLLP placement in the ring
                    +5.0 ps)     (29 levels)
Single VC           +5.1 ps      ``tx_tlp_i`` end position into the LCRC 1
                    (estimate    stage (16 levels)
                    +1.4 ps)
=================== ============ ===============================================

With VC1 the path into the LCRC 1 stage has +25 ps (20 levels). The VC
changes do not touch it. Moves of this size on untouched paths are
described in the Implementation document, section 1.5. The figures of release 1.0, +80.5 ps on the path from
``replay_beat_i`` through the packer's decision to ``replay_ready_o``, came
from an earlier synthesis version.
