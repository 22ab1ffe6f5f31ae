==========================================
Model Checking of the Data Link Protocol
==========================================

The Ack/Nak protocol and the data link pipelines are checked with two
explicit-state Murphi models, run by rumur before the replay logic is written.
``dv/murphi/acknak_link.m`` holds the messages model and
``dv/murphi/dl_pipeline.m`` the cycle-by-cycle pipeline model. A third model,
``dv/murphi/vc1_negotiation.m``, checks the flow control negotiation of VC1
(section 9). ``make model`` builds each into ``build/model/`` and runs each
under a 300 s limit. It runs outside CI. The rules in sections 3 and 9.4 were
settled while the models were written and are part of the data link
specification.

1. Messages Model
=================

Two data link layers, A and B, are joined by a link that carries packets in
both directions. Each direction is a FIFO that never reorders. The link can
deliver the packet at its head, deliver it and keep a copy (a repeat), drop
it, or corrupt it. A corrupted TLP arrives as a TLP that fails its LCRC, and a
corrupted DLLP is discarded by its receiver. Each layer has a transmitter with
NEXT_TRANSMIT_SEQ, ACKD_SEQ, a replay buffer ring, a replay pointer and
REPLAY_NUM, and a receiver with NEXT_RCV_SEQ, NAK_SCHEDULED and one request
flag each for Ack and Nak. A transmitter can also send a nullified TLP.

REPLAY_TIMER expiry is a nondeterministic event, enabled while the replay
buffer holds a TLP. The AckNak latency timer is an Ack that the receiver may
send at any time while an Ack is requested, so Acks are coalesced over any
number of accepted TLPs. A REPLAY_NUM rollover requests a retrain. The retrain
happens at once and loses every packet in flight in both directions.

A packet that a state does not expect is an error. This covers an Ack or Nak
outside the outstanding window and a TLP delivered out of order.

The model sizes are given in the following table.

=========================  ========  ===========================================
Parameter                  Value     Note
=========================  ========  ===========================================
Sequence number width      3 bits    window rules as for 12 bits, half is 4
First sequence number      6         both sides, so the wrap falls mid-run
TLPs sent by A             5         sequence numbers 6, 7, 0, 1, 2
TLPs sent by B             1         B acknowledges and also sends one TLP
Replay buffer              3 TLPs    equal to the sequence window of 3
Link depth                 1         packets in flight per direction
REPLAY_NUM                 2 bits    rollover after four replays
=========================  ========  ===========================================

The protocol does not change under a rotation of the sequence space, so
starting at 6 instead of 0 loses nothing and puts the sequence wrap, with a
replay spanning it, within five TLPs.

2. Pipeline Model
=================

The pipeline model is one data link layer of this block, clocked one beat at
a time, against an atomic partner. The LPHY beat carries two packet ends per
beat instead of four, which is the smallest size at which TLPs in one beat
meet in the sequence stage. Each clock evaluates the stages from the output
back, so each stage reads the registers as they were before the edge.

On the receive side, a beat passes a CRC stage, which stands for both CRC
stages and reads no protocol state, and then the sequence stage. The sequence
stage checks the lanes in order. A lane expects NEXT_RCV_SEQ plus the number
of TLPs accepted in earlier lanes of the same beat. NEXT_RCV_SEQ is read and
written in this stage only, and nothing bypasses it. Ack and Nak DLLPs in the
beat go to the replay unit from the same stage, in lane order.

On the transmit side, sequence assignment hands a TLP to the LCRC stage, which
stands for both LCRC stages. The next stage writes the replay index entry and
the row staging register, and hands the TLP to the packer. The replay buffer
is a single-port RAM of whole rows, written from the row staging register when
a row fills. A replay reads one TLP per beat from the RAM, through the index.
Acks purge the index. A Nak or a REPLAY_TIMER expiry (a nondeterministic input
of the clock) starts a replay while the transmit queues keep offering TLPs.

The model sizes are given in the following table.

=========================  ========  ===========================================
Parameter                  Value     Note
=========================  ========  ===========================================
Sequence number width      3 bits    half is 4
First sequence number      7         the wrap falls between the two TLPs
Packet ends per beat       2         four in the design
TLPs sent by this block    2
TLPs sent by the partner   2         both can end in one beat
Replay index               2 TLPs
Replay buffer RAM          2 rows    of 2 TLPs each, one TLP per slot
REPLAY_NUM                 1 bit     rollover after two replays, counted only
=========================  ========  ===========================================

3. Rules Decided
================

The models needed the following rules, which the data link RTL must follow.
Sequence arithmetic is modulo 4096 in the design and modulo 8 in the models.

==  ==========================================================================
#   Rule
==  ==========================================================================
1   The AckNak_Seq_Num of an Ack or Nak is NEXT_RCV_SEQ - 1 as it stands when
    the DLLP is formed, not when it was requested.
2   A Nak request goes out before an Ack request. Sending a Nak clears a
    pending Ack request, because the Nak acknowledges the same TLPs.
3   An accepted TLP advances NEXT_RCV_SEQ, clears NAK_SCHEDULED and requests an
    Ack. A Nak request that is still pending stays and goes out under rule 1.
4   A TLP whose sequence number differs from the expected one by
    (expected - seq) mod 4096 <= 2048 is a duplicate. It is dropped and an Ack
    is requested. NAK_SCHEDULED does not change.
5   A TLP with a bad LCRC or a receive-error flag, and a TLP ahead of the
    expected sequence number, is dropped and counted. A Nak is requested and
    NAK_SCHEDULED set only when NAK_SCHEDULED was clear. With NAK_SCHEDULED
    set, the TLP is dropped with no Nak.
6   A nullified TLP (receive-error flag set and LCRC equal to the inverse of
    the computed one) is discarded with no Ack, no Nak and no error.
    NEXT_RCV_SEQ and NAK_SCHEDULED do not change. A nullified TLP whose LCRC is
    neither value falls under rule 5.
7   An Ack or Nak is valid when (n - ACKD_SEQ) mod 4096 is less than
    (NEXT_TRANSMIT_SEQ - ACKD_SEQ) mod 4096, that is, n is ACKD_SEQ or names
    an outstanding TLP. Any other value is dropped as a Data Link Protocol
    Error.
8   A valid Ack or Nak purges every entry up to n. Only a purge that advances
    ACKD_SEQ resets REPLAY_NUM and restarts REPLAY_TIMER. An Ack naming
    ACKD_SEQ has no effect.
9   A Nak starts a replay from the oldest entry left after its purge. A Nak
    that leaves the buffer empty starts no replay and does not count in
    REPLAY_NUM.
10  REPLAY_NUM increments once for every replay start, by Nak or by timer,
    including a restart in the middle of a replay. Its rollover from 3 to 0
    requests a retrain, and the replay goes ahead.
11  REPLAY_TIMER runs while the replay buffer holds a TLP, also during a
    replay. It restarts at every replay start. An expiry in the middle of a
    replay restarts the replay from the oldest entry.
12  An Ack in the middle of a replay purges as usual. The replay continues at
    the oldest entry that is still unacknowledged and ends when it has sent
    the newest entry or the buffer is empty.
13  A Nak in the middle of a replay purges and restarts the replay from the
    new oldest entry at the next TLP boundary.
14  A replay request stops sequence assignment at once. TLPs already past
    sequence assignment go on through the LCRC stages, are written to the
    index and the replay buffer and are transmitted. The replay starts at the
    first TLP boundary after the LCRC stages are empty and includes them.
15  The index entry of a TLP is written in the cycle that the TLP goes to the
    packer, so an Ack or Nak can never name a TLP that the index lacks.
16  When a replay starts with a part-filled row in the row staging register,
    that row is written to the RAM as it stands, in the cycle the replay
    starts, and the first replay read follows in the next cycle. The staging
    register keeps the row image, and the row is written again when it fills.
    A replay reads only the RAM. Because rule 14 stops sequence assignment
    first, no other row write meets a replay read.
17  The sequence stage checks the TLPs of one beat in lane order against
    NEXT_RCV_SEQ plus the TLPs accepted in earlier lanes, and writes
    NEXT_RCV_SEQ once per beat. A bad lane does not change the expected value
    of the lanes after it.
18  A new TLP is assigned a sequence number only while
    (NEXT_TRANSMIT_SEQ - ACKD_SEQ) mod 4096 < 2048 and an index entry is free.
19  A retrain loses every packet on the wire. The data link state is kept,
    and the replay timer recovers the lost TLPs.
==  ==========================================================================

4. Properties
=============

Both models check the properties in the following table. A cover that is
never reached fails the run, like an error.

=============================  ===============================================
Property                       Form
=============================  ===============================================
Exactly-once, in order         On acceptance, the TLP's index at its sender
                               equals the receiver's delivered count
NEXT_RCV_SEQ                   Equals the first sequence number plus the
                               delivered count
No Ack or Nak for an unsent    Rule 7, checked by the receiver of every Ack
TLP                            and Nak (error)
Nothing purged early           Every TLP purged from a replay buffer has been
                               delivered
Replay buffer contents         Holds exactly the outstanding sequence
                               numbers, oldest first
Replay pointer                 Stays inside the filled part of the buffer
Index and RAM (pipeline)       A replay never reads a RAM row that was not
                               written, and never overflows the index
Deadlock                       No state without an enabled rule, other than
                               the finished state (rumur, stuck mode)
Liveness                       From every reachable state, a state in which
                               every TLP is delivered and acknowledged can be
                               reached (rumur ``liveness``)
Covers (messages)              Replay spanning the wrap, Nak in the middle of
                               a replay, REPLAY_NUM rollover, bad TLP with
                               NAK_SCHEDULED set
Covers (pipeline)              Two TLPs accepted in one beat, bad lane before
                               a good one, Nak while a TLP is past sequence
                               assignment, Nak in the middle of a replay,
                               replay across the wrap, REPLAY_NUM rollover
=============================  ===============================================

Deadlock uses rumur's stuck mode, because a finished run has only its idle
rule left. The liveness property also rules out a livelock in which the
timer replays for ever while nothing is delivered. Every path to the finished
state relies on the link delivering some packets, so the property holds for a
link that is not lossy for ever.

5. Results
==========

The following figures were measured by ``make model`` (the ``model`` target of
``dv/murphi/model.mk``). The machine was shared with other jobs during the
run, so the times vary by about a third from run to run.

================  ==========  ========  ======================================
Model             States      Time (s)  Result
================  ==========  ========  ======================================
acknak_link       4,053,931   160       no error, all covers reached, live
dl_pipeline       5,698,288   173       no error, all covers reached, live
================  ==========  ========  ======================================

6. What the Models Leave Out
============================

The models were cut down to finish within the limit. The following are not
checked.

* The messages model runs one packet in flight per direction. A depth of two
  was stopped after 200 s with 29 million states explored and the queue still
  growing. Side B sends one TLP, so the wrap and the full window are
  reached only by the TLPs from A to B. The two directions interact only
  through the shared wire and the retrain, and each direction's packets keep
  their order, so the missing cases are delays and losses that the depth-one
  link already covers for the A-to-B flow.
* The pipeline model sends two TLPs each way, so the index and the sequence
  window never fill there. Three each way was stopped after 200 s with 32
  million states explored. The window and buffer-full stalls are checked in
  the messages model only.
* The pipeline model has no nullified TLPs, no pure drop of a lane (a lane is
  corrupted instead) and no repeats. These are checked in the messages model.
  Its REPLAY_NUM is one bit, because its rollover only counts there.
* The pipeline model has two packet ends per beat instead of four, and one
  register each for the two CRC stages and the two LCRC stages.
* Neither model has credits, DLLPs other than Ack and Nak, the DLCMSM, link
  down, error counters or the data contents of TLPs. A TLP is its index.
* REPLAY_TIMER and the AckNak latency timer have no values. Any expiry order
  is allowed, which covers every timer setting.

7. Counterexamples and Directed Tests
=====================================

One counterexample was found while the models were written. The following
table gives it with its fix and the directed test that the top-level suite
gets from it.

==  ======================  ======================  ============================
#   Counterexample          Fix                     Directed test
==  ======================  ======================  ============================
1   One TLP is sent and     Rule 16. The replay     Stimulus: with the partner
    not acknowledged.       start writes the part-  holding all Acks, send one
    REPLAY_TIMER expires.   filled staging row to   TLP of less than one row
    The replay reads the    the RAM before the      (3-DW read) and let
    RAM row of that TLP,    first replay read.      REPLAY_TIMER expire. Repeat
    which is still only in                          with a second TLP sent
    the row staging                                 after the replay so that it
    register, and replays                           completes the same row.
    stale data.                                     Expected: each replay
                                                    carries the TLP bytes and
                                                    LCRC first sent, and the
                                                    partner's transaction layer
                                                    receives each TLP once.
==  ======================  ======================  ============================

8. Planted Faults
=================

To show that the properties can fail, each model was run once on a copy with
a deliberate test bug planted in it. The bugs are not in the project. The
following table gives the faults and what the checker reported.

============  ================================  ==============================
Model         Deliberate test bug               Result
============  ================================  ==============================
acknak_link   Receiver accepts a TLP without    error "TLP delivered out of
              comparing it to NEXT_RCV_SEQ      order or twice" after 3 rules
acknak_link   Receiver delivers a nullified     invariant "nothing delivered
              TLP                               before it was sent" fails
                                                after 2 rules
dl_pipeline   Sequence stage advances           invariant "NEXT_RCV_SEQ
              NEXT_RCV_SEQ by one per beat      follows delivery" fails after
              instead of by the accepted count  3 rules
============  ================================  ==============================

9. VC1 Negotiation Model
========================

The VC1 negotiation model has this block (side 0) and a partner (side 1),
both with VC0 in DL_Active at the start. Either side can set its VC1 enable at
any step. Each side then runs VC1 FC_INIT1 and FC_INIT2 as the Interface
Specification, section 12.2, gives, sends VC1 TLPs within the credits it has
recorded, frees its own VC1 receive queue at any time and returns the freed
credits in UpdateFC DLLPs. The resend of InitFC sets and the UpdateFC timer
are nondeterministic, so every interval setting is covered.

Each direction has a DLLP channel and a TLP channel, both FIFOs. The DLLP
channel can deliver, deliver and keep a copy (a repeat), or lose the DLLP at
its head. A DLLP with a bad CRC is discarded by its receiver and is the same
as a loss. The TLP channel stands for the data link with replay, so it
neither loses nor repeats while LinkUp holds. The two channels are separate,
so a TLP can arrive ahead of the DLLPs sent before it, as it does when those
DLLPs are lost and sent again. A LinkUp loss empties every channel and both
receive queues and takes both sides back to VC1 not in use. LinkUp then
rises again and each side enters DL_Active on its own, at any later step.

The partner may send VC1 TLPs as soon as it has recorded this block's
InitFC1 of every type, in VC1 FC_INIT2 as well as once negotiated. This
covers a partner that follows the base specification and waits for the end
of FC_INIT2, and also the partner of finding V3 of the design review. This
block sends VC1 TLPs and VC1 UpdateFCs only once negotiated. The partner may
send UpdateFCs from its FC_INIT2. The receive side of this block is open from
the start of VC1 FC_INIT1. Of the partner only an open receive side in
FC_INIT2 is required, which is the weakest a partner can have.

9.1 Sizes
---------

The model sizes are given in the following table.

=========================  ========  ===========================================
Parameter                  Value     Note
=========================  ========  ===========================================
Flow control types         2         type 0 carries the TLPs, type 1 stands for
                                     the other types and is only recorded
VC1 receive queue          2 TLPs    each side, the credits it advertises
VC1 TLPs per side          3         over the whole run, across the loss
DLLP channel depth         2         per direction
TLP channel depth          2         per direction
LinkUp losses              1         at any step
=========================  ========  ===========================================

Credits are counted in TLPs of one type, with counters wide enough for the
whole run, so no counter wraps.

9.2 Properties
--------------

The model checks the properties in the following table. A cover that is
never reached fails the run, like an error.

=============================  ===============================================
Property                       Form
=============================  ===============================================
No TLP without credits         A side sends a VC1 TLP only while the receiver
                               has VC1 in use and within the credits that the
                               receiver has allocated (error), and a TLP never
                               arrives at a full receive queue (error)
Every TLP accepted             A VC1 TLP never arrives at a side whose VC1
                               receive side is not open (error)
Exactly once, in order         A TLP never arrives behind one already
                               received (error)
Credit accounting              The credits the sender holds, the TLPs in
                               flight and the receiver's queue never exceed
                               the queue (invariant), and no UpdateFC grants
                               more than the queue (error)
Negotiation order              This block is negotiated only while the
                               partner is past FC_INIT1 (invariant)
Negotiation                    From every reachable state, a state with both
                               sides enabled and negotiated can be reached
                               (rumur ``liveness``)
Progress of TLPs               From every reachable state, a state with
                               every TLP sent and every receive queue empty
                               can be reached (rumur ``liveness``)
Deadlock                       No state without an enabled rule (rumur,
                               stuck mode)
Covers                         TLP received in VC1 FC_INIT1 and setting FI2,
                               LinkUp loss in each VC1 state, partner
                               negotiated while this block is in FC_INIT2,
                               repeated InitFC1 in FC_INIT2, one side enabled
                               and the other not, UpdateFC raising the limit,
                               FC_INIT1 ending on a type other than the last
                               of a set
=============================  ===============================================

The LinkUp losses are counted, because a loss restarts every negotiation and
would otherwise be a way out of any stuck state for the two liveness
properties. After the last loss, a path to the negotiated state must exist
without one. Every such path relies on the channel delivering some DLLPs, so
the properties hold for a channel that stops losing DLLPs at some point.

9.3 Results
-----------

The following figures were measured by ``make model`` (the ``model`` target
of ``dv/murphi/model.mk``), with the machine shared with other jobs. Two runs
of the same model took 127 s and 99 s.

================  ==========  ========  ======================================
Model             States      Time (s)  Result
================  ==========  ========  ======================================
vc1_negotiation   3,535,684   99        no error, all covers reached, live
================  ==========  ========  ======================================

9.4 Rules Decided
-----------------

The model needed the following rules. Rules 20, 21 and 24 are in the
Interface Specification, section 12.2, and rule 22 is in its section 12.5.
Rule 23 is not stated there.

==  ==========================================================================
#   Rule
==  ==========================================================================
20  The VC1 receive side is open from the first cycle of VC1 FC_INIT1. A
    partner that has recorded this block's InitFC1 can send VC1 TLPs while
    its own InitFC1 has not yet reached this block.
21  An InitFC2 of VC1 received in VC1 FC_INIT1 records its type like an
    InitFC1. A partner whose InitFC1 of one type was lost may already be in
    FC_INIT2 and sends no more InitFC1, so without this rule both sides wait
    for ever.
22  VC1 UpdateFCs are sent on a timer while VC1 is negotiated, and not only
    when credits are returned. Without the timer a lost UpdateFC stops VC1
    traffic for ever. The timer also ends the partner's VC1 FC_INIT2 when this
    block's last InitFC2 was lost and no VC1 TLP follows. An
    ``UPDFC_INTERVAL`` of 0 is taken as 65,536 cycles, so the timer always
    runs.
23  VC1 FC_INIT1 starts with the VC1 receive queues empty, because the
    InitFC1 advertises them whole. After a LinkUp loss the queues must be
    emptied, as containment does, before VC1 negotiates again.
24  A LinkUp loss takes VC1 of both sides back to not in use, and neither
    side sends a VC1 TLP on credits recorded before it. A side that kept its
    VC1 credits over the loss would send into queues that the other side has
    emptied, before that side has advertised them again.
==  ==========================================================================

9.5 What the Model Leaves Out
-----------------------------

The following are not checked by the VC1 model.

* VC0 DL_Init, the Ack/Nak protocol and replay. VC0 is DL_Active or not, and
  the TLP path of DL_Active delivers every TLP once and in order, which the
  messages model checks.
* Clearing ``vc1_en``. The idle check, the VC_DISABLE error and a later enable
  are not modelled. A side that disables VC1 while the partner stays
  negotiated cannot negotiate again without a LinkUp loss, because a
  negotiated partner ignores InitFC1, so software must disable VC1 at both
  sides before it enables it again (base specification, VC Enable).
* The third flow control type, which is recorded like type 1, and data
  credits, infinite credits, the FCPE checks and counter wrap.
* Flow control DLLPs of VC 2 to 7 and of a disabled VC1, which are discarded
  with no effect on the state that the model holds.
* More than one LinkUp loss in the checked run. A copy with two losses and
  one slot per channel direction was run once by hand (741,208 states, 31 s,
  no error), which reaches a negotiation after two restarts. It is not part of
  ``make model``.
* The TC/VC maps and the order of VC1 TLPs against VC0 TLPs.
* Timer values. The InitFC resend and the UpdateFC timer fire at any step.

9.6 Counterexamples and Directed Tests
--------------------------------------

Each rule of section 9.4 was found as a counterexample on a copy of the model
with the rule taken out, by setting its constant (``RX_OPEN_INIT1``,
``INITFC2_INIT1``, ``TIMED_UPDATEFC``, ``FLUSH_AT_LOSS`` or ``TEARDOWN_BOTH``)
to false in the copy. Each copy was run again on the final model and failed
as the table gives. The following table gives them with the directed
test that the top-level suite gets from each. They are the deliberate test
bugs of this model and are not in the project.

==  =======================  =========================  ================================================
#   Rule taken out           Result                     Directed test
==  =======================  =========================  ================================================
2   Rule 20, the receive     error "VC1 TLP refused by  ``test_vc_negotiation.vc1_tlps_in_fc_init1``:
    side opens in FC_INIT2   its receiver" after 8      the partner's VC1 InitFC1 corrupted, and the
                             rules                      partner sends VC1 writes from its FC_INIT2 with
                                                        VC0 traffic running
3   Rule 21, InitFC2         liveness "both sides       ``test_vc_negotiation.vc1_init1_lost``: every
    ignored in FC_INIT1      negotiated" violated       VC1 InitFC1 of one type from the partner dropped
4   Rule 22, UpdateFCs only  liveness "every VC1 TLP    ``test_vc_negotiation.vc1_updatefc_lost``: the
    on a credit return       sent and freed" violated   block's VC1 UpdateFC-P lost while the partner's
                                                        VC1 writes need twice the VC1 credits, and
                                                        ``test_vc_negotiation.vc1_block_initfc2_lost``:
                                                        every VC1 InitFC2 of the block dropped at the
                                                        partner, which then needs a VC1 UpdateFC
5   Rule 23, receive queues  invariant "credits in      ``test_vc_negotiation.vc1_linkloss_negotiated``:
    kept over a LinkUp loss  flight stay within the     LinkUp loss with VC1 writes held at the AXI
                             receive queue" after 16    master, then VC1 writes up to the VC1 credits
                             rules
6   Rule 24, the partner     error "VC1 TLP sent        ``test_vc_negotiation.vc1_linkloss_negotiated``:
    keeps its VC1 state      without credits that the   the block's VC1 writes wait on withheld VC1
    over a LinkUp loss       receiver advertised"       credits at the loss, and the partner checks
                             after 13 rules             that no VC1 TLP comes before its new InitFC1
==  =======================  =========================  ================================================
