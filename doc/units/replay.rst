=========================
Replay (``frp_replay``)
=========================

1. Design
=========

The replay unit keeps every transmitted TLP, as dl_tx framed it, until the
partner acknowledges it, and sends the unacknowledged TLPs again after a Nak
or a REPLAY_TIMER expiry. The TLPs are packed at DW granularity in a 32 KiB
single-port buffer. Each TLP starts at the DW after the previous one's LCRC.

The following table lists the modules.

===================== ========================================================
Module                Function
===================== ========================================================
``frp_replay_store``  Row staging of the store stream, row write register,
                      write pointer, end pointer of the last complete TLP
``frp_replay_read``   Index and row fetch, four-row window, realignment into
                      the aligned ``replay`` stream
``frp_replay``        Ack and Nak handling, purge, REPLAY_TIMER, REPLAY_NUM,
                      buffer room, port arbitration, RAMs
===================== ========================================================

2. State and RAMs
=================

Pointers are DW addresses with one wrap bit (14 bits). Sequence numbers are
12 bits and all their arithmetic is modulo 4096.

The following table gives the state.

====================== =========================================================
State                  Meaning
====================== =========================================================
``ackd_seq_q``         ACKD_SEQ, FFFh after reset and clear
``unacked_q``          TLPs stored and not acknowledged, the store's sequence
                       less ACKD_SEQ less 1
``tail_q``             Start of the oldest unacknowledged TLP
``write_ptr_q``        Next DW to store
``stored_end_q``       End of the last completely stored TLP
``next_seq_q``         Sequence number of the next TLP to store
``replay_num_q``       REPLAY_NUM, 2 bits
``timer_q``            REPLAY_TIMER in cycles
``active_q``           ``replay_active_o``
``request_q``          Replay owed by a Nak or a timer expiry
====================== =========================================================

The following table gives the RAMs.

=========== ====================== ============================================
RAM         Shape                  Use
=========== ====================== ============================================
Buffer      256 x 1024, single     Whole-row writes from the row write
            port (``frp_ram_sp``)  register, row reads for replay
Index       1024 x 14, one read    End pointer of each stored TLP, addressed
            one write              by sequence number bits [9:0]
=========== ====================== ============================================

3. Store
========

Each store beat is rotated to the write position and merged into the row
staging register. A row that fills moves to the row write register and is
written in the next cycle. Row writes always win the buffer port, so the
register never waits. The whole row is written, including DWs above the write
position, which are free space. At the end of each TLP its end pointer is
written to the index.

``store_ready_o`` is low at a TLP boundary when the free space is below 134
DWs (sequence DW, 4-DW header, 128-DW payload and LCRC) or when 1,024 TLPs are
kept. It stays high for every later beat of a TLP, so a TLP once started is
always stored whole. Free space is counted from the start of the row that
holds the oldest kept TLP, because a whole-row write must never reach that
row.

4. Ack and Nak
==============

An Ack or Nak is taken from ``rx_acknak_i`` only in DL_Active. It is accepted
when its sequence number lies between ACKD_SEQ and the last stored TLP, both
included, and dropped otherwise. An accepted one that
acknowledges TLPs sets ACKD_SEQ at once, reads the end pointer of the
acknowledged TLP from the index and makes it the new tail in the following
cycle. A Nak then also requests a replay. Every purge, by an Ack or a Nak,
resets REPLAY_NUM and REPLAY_TIMER, as the PCI Express Base Specification
does for any acknowledgement that shows progress.

The count of unacknowledged TLPs (``unacked_q``) is kept in a register and
updated from the purged distance and the stored TLP end of the same cycle. The
stored end depends on the buffer room, so the four possible next counts are
summed beforehand and the stored end only selects one. The assertion
``a_unacked_count`` checks the count against the store's sequence number.

The Ack distance (the Ack's sequence number less ACKD_SEQ) is taken as an
unsigned 12-bit number and compared with ``unacked_q``, which never exceeds
the 1,024 TLPs of the index. The compare reads no sign, so it cannot wrap,
and an Ack or Nak from outside the window is dropped.

Every Ack and Nak of a beat is also checked on its own report in
``rx_acknak_slots_i``. One is a data link protocol error when its sequence
number lies outside that range, or when it lies below an earlier Ack or Nak of
the same beat that lies inside it, which is what taking them in slot order
would give. ``err_o`` (``err_cnt_t``) carries the number of such errors in the
beat. The purge and the replay request still follow the last one, as reported
on ``rx_acknak_i``.

5. Replay
=========

A requested replay starts once the index read of the last purge is done,
TLPs remain unacknowledged and the state is DL_Active. It starts from ``tail_q`` and ACKD_SEQ + 1. The
reader reads the end pointers of the TLPs in order, fetches the buffer rows
from the tail on into a window of four rows and cuts each TLP out of the DW
stream with a funnel shift. A row that is still in the staging register is
copied from there. A row in the write register is read after its write. The
stream carries the TLPs unchanged with ``sop`` at DW 0 of each first beat and
``eop_pos`` at its LCRC.

A row copied from the staging register is only part full, and TLPs stored
after the copy land in the same row. The slot that holds such a row is kept
live: it copies the staging register in every cycle while the row is staged,
and takes the whole row from the row write register in the cycle the row
moves there. Without this, a TLP stored during a replay into a row the reader
had already copied would be replayed from stale DWs, with the right length
but a wrong sequence DW, header and LCRC.

The replay covers every TLP that is completely stored when the reader reaches
it, including one that the transmit data link has stored but not yet handed
to its packer. The transmit data link drops its own copy of such a TLP when
the replayed one is taken (see the transmit data link description, section
3), so the TLP goes out once in the replay and not again as new.
``replay_active_o`` falls when the last TLP has been taken and no complete
TLP is left to read.

A start or stop resets the reader with priority over every other update, so
the reader's fetch, index and hand-over enables leave it out. This keeps the
sequence subtract and the Ack window compare off the slot count path, at the
cost of a spare buffer or index read in that cycle whose data is dropped.

The length of each TLP is taken when its end pointer is read from the index,
as the end less the end of the TLP before it (or less ``tail_q`` for the
first TLP of a replay), and it is queued with the end pointer. The realign
stage counts the DWs left in the TLP down from that length in a register
(``remain_q``), with a flag for a last beat, so no subtract of the read
pointer from the end pointer stands in front of the hand-over decision. The
assertions ``a_remain_same`` and ``a_last_beat_same`` check that the count
and the flag equal what the subtract gives. The output data register loads
whenever the output is free, not only on a hand-over, because its data is
never read while ``replay_valid_o`` is low.

Built alone, the unit meets 360 MHz with a netlist slack of +137.7 ps and a
layout estimate of +167.4 ps (``make synth-unit UNIT=replay``). The worst path
starts at ``rx_acknak_i``, which sees a third of the period outside the unit,
and runs through the purge and the index grant to the reader's descriptor
sequence (25 levels). Implementation, section 3, gives the paths before and
after the retiming.

A Nak or an expiry during a replay restarts it from the new tail at the next
TLP boundary. The TLP being handed over is finished first and no other starts
until the restart. While a replay runs, the space and index entries from its
first TLP on stay kept even if Acks purge them, because the reader may still
read them.

The following table gives REPLAY_NUM and REPLAY_TIMER.

================== =========================================================
Event              Action
================== =========================================================
Replay start or    REPLAY_NUM + 1 unless ``lphy_recovery_i`` is high. From 3
restart            it rolls over to 0, pulses ``retrain_req_o`` and
                   ERR_REPLAY_ROLL, and the replay still runs
Purge              REPLAY_NUM and REPLAY_TIMER to 0
Timer counting     While TLPs are unacknowledged, no replay is active,
                   ``lphy_recovery_i`` is low and the state is DL_Active.
                   It is held, not cleared, in every other cycle
Timer expiry       After ``cfg_i.replay_timeout`` counting cycles. Pulses
                   ERR_REPLAY_TO, requests a replay and starts the next
                   interval from 0
================== =========================================================

A replay start does not touch REPLAY_TIMER. After a Nak that purges nothing,
the count therefore resumes where it stood once the replay ends. A
``cfg_i.replay_timeout`` of 0 stops the count and no expiry occurs.

6. Errors and status
====================

The following table gives the outputs that report.

=================== =========================================================
Output              Meaning
=================== =========================================================
ERR_REPLAY_TO       One-cycle pulse on each timer expiry
ERR_REPLAY_ROLL     One-cycle pulse on each REPLAY_NUM rollover
ERR_DLPE            Count of the Acks and Naks of a beat that fail the check
``retrain_req_o``   One-cycle pulse on each REPLAY_NUM rollover
``drained_o``       No TLP unacknowledged and no replay active
=================== =========================================================

7. Containment and reset
========================

A replay under way stops when the state leaves DL_Active, and a replay owed
then waits, so no replay starts or continues after DL_Up has fallen. While
``ctm_i.active`` is high every stored TLP is discarded (ACKD_SEQ
follows the last stored TLP), any replay stops and Acks and Naks are
ignored, so ``drained_o`` rises. ``ctm_i.clear`` returns every pointer,
ACKD_SEQ, REPLAY_NUM and REPLAY_TIMER to their reset values.

8. Decisions where the plan is silent
=====================================

The following table lists them.

============================== ===============================================
Case                           Decision
============================== ===============================================
``cfg_i.replay_timeout`` of 0  Timer disabled
REPLAY_TIMER during a replay   Held at its value and resumed when the
                               replay ends
Ack and expiry in one cycle    The expiry still occurs and the purge clears
                               the count
Nak that acknowledges every    No replay. A replay in progress stops at the
stored TLP                     next TLP boundary
Several Naks before a restart  One restart and one REPLAY_NUM step
============================== ===============================================

9. Cover points
===============

The following table gives the cover points.

========================= ===================================================
Cover point               Event
========================= ===================================================
``cov_replay_seq_wrap``   A replay starts whose TLPs run from 4095 or before
                          to 0 or after
``cov_replay_nak_mid``    A Nak is accepted while a replay is active
``cov_replay_num_roll``   REPLAY_NUM rolls over
``cov_replay_full``       A TLP waits because the buffer or the index is full
========================= ===================================================
