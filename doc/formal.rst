=================
Formal Proofs
=================

Five parts of the design are proved with SymbiYosys on the RTL itself: the
transmit credit gate of one flow control type (``frp_tx_queue_credit``), the
sequence window, Ack/Nak rule, index order and tail pointer of the replay
unit (``frp_replay``), the entry life cycle of the outbound tracker
(``frp_ob_tracker_table``), the posted order of the inbound bridge
(``frp_ib_bridge_wr`` with ``frp_ib_bridge_rd``) and the flush bound of the
containment sequencer (``frp_regs_ctm``). Each proof instantiates the design
in a harness under ``dv/formal/``. The harness holds an independent reference
of the protocol state, the assumptions on the inputs and the properties.
``make formal`` runs every proof into ``build/formal/``, two at a time, and
then every harness in simulation with random stimulus. Both steps are
defined in ``dv/formal/formal.mk`` (``formal-proof`` and ``formal-sim``), and
a failure in either fails the target.

The proofs read the design with the Yosys SystemVerilog front end, which
takes immediate assertions only. The harness therefore carries every
property twice: as an immediate assertion under ``FORMAL`` for the proof and
as a concurrent assertion otherwise for simulation. The design's own
concurrent assertions are turned off in the proofs (``FRP_NO_ASSERT``) and are
on in the harness simulations.

Sizes are set by parameter where the module has one (the containment
sequencer). The replay unit, the tracker table and the bridge take their
sizes from the shared package, so their proofs read a copy of the package
that ``formal.mk`` makes in the build folder with the sizes below narrowed.
The RTL files are read unchanged, and the make step fails if a size is not
found in the package. The harness simulations run at full size.

The following table gives the narrowed sizes.

================  ===========  ========  ======================================
Package constant  Full size    Proofs    Read by
================  ===========  ========  ======================================
``REPLAY_BYTES``  32,768       1,024     Replay tail and wrap jobs
``REPLAY_TLPS``   1,024        16        Replay tail and wrap jobs
``TAGS``          256          4         Tracker and tracker order jobs
``M_WR_OUT``      128          4         Posted order and bound jobs
``STAMP_W``       12           6         Posted order, bound and tracker order jobs
================  ===========  ========  ======================================

The tracker proof with 8 entries and the posted order proof with 12-bit
stamps did not finish their induction step in several minutes, so the sizes
above were cut until each proof fits the time of ``make formal``.

The receive buffer sizes are parameters of ``frp_root_port`` and
``frp_rx_buf`` (Receive Buffers, section 4.1), but no proof reads the
receive buffers, and none of the sizes above is one of theirs. The copy
therefore stays. Replay, the tracker table and the bridge keep their sizes
in the package, because turning them into parameters would change three
units that are laid out whole and signed off. ``STAMP_W`` is shared by the
receive buffers, the bridge, the tracker and the transmit queues, and is
not a parameter either. The posted order and bound jobs take their queue
bound from the package's ``PQ_HDRS`` (64), capped at 2^(STAMP_W-4). The cap
is 4 in the proofs, below both the full 64 and the reduced 16 posted
headers, so the proofs are the same for both sizes.

1. Credit Gate
==============

1.1 Harness
-----------

``frp_formal_credit`` drives every input of one credit gate freely at full
width (8-bit header and 12-bit data counters). A reference model follows the
flow control rules of the PCI Express Base Specification (section 2.6.1) with
counters four bits wider than the design's. It keeps the total credits
advertised by the partner and the total consumed, for headers and for data,
and an infinite flag per field. The initial credits set the totals, a legal
UpdateFC advances the advertised total by its modular step, and a consume adds
one header credit and ``need_data_i`` data credits. Because the properties use
only the difference of two wide totals, they hold for any length of run.

The following table gives the assumptions.

=====================================  ===========================================================
Assumption                             Reason
=====================================  ===========================================================
Reset in the first cycle               Start from the reset state
``consume_i`` only with ``ok_o``       The transmit queues consume only a granted TLP
``need_data_i`` up to 256              Largest TLP of 1,024 DW
=====================================  ===========================================================

Every other input, including ``clear_i``, ``dl_up_i``, ``init_valid_i``, the
UpdateFC kind and values, is free in every cycle. UpdateFCs that fail the
checks of the unit's flow control rules, and passing UpdateFCs that lower the
limit, are also generated. The harness drives the first UpdateFC slot only,
so the choice of the last passing UpdateFC among the slots of one beat is not
covered by the proof.

1.2 Properties
--------------

The following table gives the properties. Gaps are the advertised total minus
the consumed total, for finite fields.

==========================  ======================================================================
Property                    Statement
==========================  ======================================================================
``p_hdr_within``            A header consumed while ``ok_o`` is high leaves the header gap at 0 or
                            more
``p_data_within``           Data consumed while ``ok_o`` is high leaves the data gap at 0 or more
``p_hdr_within_update``     A header consumed beside a passing UpdateFC leaves the header gap
                            under the new limit at 0 or more
``p_data_within_update``    Data consumed beside a passing UpdateFC leaves the data gap under the
                            new limit at 0 or more
``p_hdr_never_over``        The header gap is never negative
``p_data_never_over``       The data gap is never negative
``p_ok_sound``              ``ok_o`` is high only with the credits loaded and enough of both kinds
``p_gate_opens``            ``ok_o`` is high whenever no UpdateFC arrives, every finite field has
                            enough credit and the credit left after the TLP is at most 2^(N-1)
``p_gate_opens_update``     The same beside an UpdateFC that passes the checks and leaves every
                            finite field that the TLP needs at least its old gap
``p_blocked``               ``blocked_o`` is high exactly when the credits are loaded and
                            ``ok_o`` is low
``p_fcpe``                  ``fcpe_o`` equals the reference check: a nonzero value for an infinite
                            field, or a step of 2^(N-1) or more for a finite one, in an UpdateFC
                            taken while DL_Up is high and the credits are loaded
==========================  ======================================================================

The proof also proves ten lemmas (``l_*``), which state that the design's
limits, consumed counters and available credits equal the low bits of the
wide totals and their difference, that the loaded and infinite flags agree,
and that a finite gap never exceeds 2^(N-1), which the clamp of the initial
values and the UpdateFC check keep. With them the properties are one-step
inductive.

2. Replay Window and Ack/Nak Rule
=================================

2.1 Harness
-----------

``frp_formal_replay`` instantiates ``frp_replay`` whole at its full size
(12-bit sequence numbers, 1,024 index entries, 8,192-DW buffer). The sizes of
the unit come from the shared package, so it cannot be narrowed by parameter.
The proof replaces both RAM wrappers with models whose read data is a fresh
free value every cycle (``dv/formal/ram/``), so the results hold for any
content of the buffer and the index.

The reference keeps NEXT_TRANSMIT_SEQ (counted at the last beat of each
stored TLP) and ACKD_SEQ. An Ack or Nak is taken in DL_Active outside
containment and is valid when it names ACKD_SEQ or an outstanding sequence
number. A valid one sets ACKD_SEQ, and containment sets ACKD_SEQ to the
newest stored TLP. The reference also counts the DW pointer of the store
stream and the TLPs stored since reset. For the index, one address is chosen
freely at the start, and the harness records the sequence number last written
to it. A read of that address must then find the TLP that the reader or the
purge asks for. Because the address is arbitrary, this holds for every
address. Replay passes are tracked from each start of the reader: the next
sequence number it must read, the first one, and the TLPs handed to the
transmit data link.

The following table gives the assumptions.

=====================================  ===========================================================
Assumption                             Reason
=====================================  ===========================================================
Reset in the first cycle               Start from the reset state
``sop`` on the first beat only         Store stream framing of the transmit data link
5 to 134 DWs per TLP                   Sequence DW, 3-DW header and LCRC at least, and the
                                       largest TLP that the buffer room reserves
Watched index address fixed            Chosen once, in the first cycle
=====================================  ===========================================================

Acks and Naks (any sequence number, any cycle), the data link state,
containment, recovery, the replay timeout, the replay port's ready and the
store stream's data are free.

2.2 Properties
--------------

The following table gives the properties.

=========================  ==================================================================
Property                   Statement
=========================  ==================================================================
``p_seq_window``           A new TLP is taken only while (NEXT_TRANSMIT_SEQ - ACKD_SEQ) mod
                           4096 is below 2048
``p_index_room``           A new TLP is taken only while fewer than 1,024 TLPs are
                           unacknowledged
``l_unacked``              The unit's registered count of unacknowledged TLPs equals
                           (NEXT_TRANSMIT_SEQ - ACKD_SEQ - 1) mod 4096, a lemma that the
                           induction of ``p_dlpe`` needs
``p_dlpe``                 ERR_DLPE pulses one cycle after exactly those Acks and Naks that
                           the reference finds invalid
``p_ackd_rule``            ACKD_SEQ of the unit equals the reference, so an invalid Ack or Nak
                           changes nothing
``p_purge_named``          A purge comes only from a valid Ack or Nak that acknowledges TLPs
``p_nak_named``            A replay is requested by a Nak only if the Nak is valid
``p_ackd_advances``        ACKD_SEQ moves forward by at most the number of TLPs outstanding
``p_ackd_behind_newest``   ACKD_SEQ never passes the newest stored TLP
``p_next_seq``             The unit's sequence count equals the TLPs stored
``p_index_write``          The index is written once per TLP, at its own sequence number
``p_stored_end``           The end of the last stored TLP equals the reference DW pointer
``p_index_end``            The end pointer written to the index is the end of that TLP
``p_purge_entry``          A purge reads the index entry of the TLP it acknowledges
``p_reader_order``         The reader reads the index in sequence order, one entry each
``p_reader_stored``        The reader reads only entries of TLPs already stored
``p_reader_entry``         Every entry the reader reads still holds the TLP it asks for
``p_pass_whole``           A replay that ends has read every stored TLP from its first one on
                           and handed each to the transmit data link exactly once
``p_drained``              ``drained_o`` is high exactly when nothing is unacknowledged and no
                           replay runs
=========================  ==================================================================

The proof also proves ten lemmas (``l_*``) on the store framing, the DW
pointer, the bounds of the window, the reader's sequence number, its TLPs in
flight and the watched entry. Together the properties state that nothing in
the index is lost or duplicated. Each stored sequence number is written once,
purged at most once because ACKD_SEQ only advances, and read once per replay
pass in order.

2.3 Tail Pointer
----------------

Whether a purge keeps the tail at or behind the end of the newest stored TLP
depends on the index contents. Two further jobs therefore use the
behavioural array of the index wrapper and the narrowed package (1,024-byte
buffer of 256 DWs, 16 index entries), so that a short run from reset takes
the tail past the end of the buffer. The ``tail`` job checks the two
properties below by bounded model checking, without the properties of
section 2.2, which the ``window`` job proves at full size. The ``wrap``
job covers ``c_tail_wrap``, a tail that has passed the end of the buffer by
purges alone, with no containment since reset. SymbiYosys fails that job if
the cover is not reached within its depth, and it is reached at step 11,
inside the 12 steps of the ``tail`` job.

==========================  ====================================================================
Property                    Statement
==========================  ====================================================================
``p_tail_behind_end``       (stored end - tail) mod 2^PTR_W is at most the buffer size in DWs
``p_tail_advances``         The tail moves forward by at most the distance to the stored end
==========================  ====================================================================

An unbounded proof of the tail was not found. A purge loads the tail from the
index entry that it acknowledges, so an inductive invariant must order every
pair of index entries in the window, which k-induction cannot state over the
index.

3. Outbound Tracker Entries
===========================

3.1 Harness
-----------

``frp_formal_tracker`` instantiates the tracker table with 4 entries. One
index is chosen freely at the start and watched. The harness follows its life
cycle as the unit document gives it: an allocation, then an outcome, the
request leaving or being discarded (``np_done``) and the R or B side taking
the result, and then the quarantine. It counts the coarse ticks from the
cycle in which all three had happened. An outcome is taken from the
completion stage or the timeout scan, which the ports do not show apart, so
the harness reads both inside the table.

The following table gives the assumptions.

=====================================  ===========================================================
Assumption                             Reason
=====================================  ===========================================================
Reset in the first cycle               Start from the reset state
Configuration constant                 A changed quarantine would change the rule itself
Tick steps by 0 or 1 a cycle           The coarse timer
``alloc_i`` only with ``tag_avail_o``  The request path takes a tag only when one is offered
Acceptance tick is the current tick    The request path stamps each request as it is taken
``np_done`` for a busy entry that      The transmit queues report each request once
has not left
Taken only for a busy entry            The R and B sides walk live entries only
Watched index fixed                    Chosen once, in the first cycle
=====================================  ===========================================================

Completions (any header, tag, status and length), containment, clear, the
ring and the lookups are free. Containment makes every waiting entry time
out, and a completion can meet the timeout scan on the same entry in any
cycle.

3.2 Properties
--------------

The following table gives the properties.

========================  ======================================================================
Property                  Statement
========================  ======================================================================
``p_alloc_idle``          The watched index is never allocated while it is busy
``p_alloc_after_life``    An index used before is allocated again only after its outcome, its
                          request leaving and its result taken, and after ``quarantine`` ticks
                          have passed since then (at once for a quarantine of zero)
``p_one_outcome``         An entry gets at most one outcome per allocation, and never from
                          the completion stage and the timeout scan in one cycle
``p_serialized``          When the completion stage and the timeout scan act on one entry in one
                          cycle with its timeout due, the completion comes first: its outcome
                          stands, and without one the entry is done with SLVERR
``p_timeout_in_time``     Outside containment, an entry whose completion timeout is due gets its
                          outcome within TAGS cycles (4 in the proof, 256 at full size),
                          whatever completions arrive
========================  ======================================================================

The scan steps one entry every cycle and never waits for the completion
stage, so the bound of ``p_timeout_in_time`` holds whatever completions
arrive. The harness counts the cycles in which the watched entry has been due
without an outcome, and the lemma ``l_late`` ties that count to the distance
of the scan from the watched index. An earlier design held the scan whenever
the completion stage worked on the entry under it, and a stream of
completions with that entry's tag then held every timeout. Its
counterexample had index 0 still waiting ten cycles after its timeout, and
the harness simulation of that design fails the property under the
completion stream of section 7.

The first two properties give that an index in use or in quarantine is never
handed out. Every outcome marks the entry done, and an entry is freed only when
done, so each request that is freed had exactly one outcome. The proof also
proves nine lemmas (``l_*``): the watched index is held by exactly one of the
fresh counter, the free FIFO and a busy entry, the free FIFO and the busy
entries together hold no more indices than the fresh counter has handed
out, the table's flags follow the watched life cycle, a quarantine
started no earlier than the life cycle ended, and a due entry has waited no
longer than the scan has taken to come round to it.

3.3 Completion Order
--------------------

The order job (``tracker_order``) adds the completion order of the watched
entry to the same harness. The retired count is driven as the inbound bridge
moves it: it never moves backward, never passes an issue count that rises by
at most one a cycle, and never falls more than ``BEHIND_MAX`` (16 at 6-bit
stamps, a quarter of the range) behind it. A completion that writes a new
stamp into the watched entry has it at most ``AGED_MAX`` (20, the narrowed
``STAMP_AGE``) behind the retired count or ``AHEAD_MAX`` (22) ahead of it,
which is what the receive buffers and the bridge give (Receive Buffers,
section 5.2, and Inbound Bridge, section 2.4). The harness keeps the posted
TLPs that the entry's stamp still owes, a count that stops at zero and stays
exact however long the entry waits. Clear is held low, so the job covers
one run between clears, and completions, containment and the lookups are
otherwise free.

The following table gives the properties.

=====================  ======================================================================
Property               Statement
=====================  ======================================================================
``p_cpl_ordered``      The watched entry reads as ordered on the R side only when its stamp
                       owes no posted TLP
``p_cpl_released``     The watched entry reads as ordered on the R side whenever its stamp
                       owes no posted TLP, so it never waits for one received after it
=====================  ======================================================================

The job also proves three lemmas: the bridge's lead stays within
``BEHIND_MAX``, a count above zero equals the gap of the stamp with no
ordered flag, and an entry that owes nothing and has no flag has a retired
count at most ``BEHIND_MAX`` plus the cycles since past its stamp and is met
by the scan within TAGS cycles. With the entry's flag written as 0 on every
new stamp, as before the entry compare was added, a copy of the table fails
``l_passed`` three cycles from reset in a 30-cycle bounded run. Without the
lemmas, the same run reached 11 cycles in its 600 seconds with no failure of
``p_cpl_released``, whose failure needs the bridge's lead to build up over
about 16 cycles first. The job does not cover the receive buffers, whose
ageing it takes as given.

4. Inbound Posted Order
=======================

4.1 Harness
-----------

``frp_formal_posted`` instantiates the posted path (``frp_ib_bridge_wr``) and
the non-posted path (``frp_ib_bridge_rd``) of the inbound bridge, joined by
the retired count as in the unit, with four writes outstanding and 6-bit
order stamps. The harness numbers posted TLPs in arrival order from the
posted queue. A TLP taken while ``watch_i`` is high, when none is watched, is
followed to its end. A drop or a message ends at its issue, and a write ends
at its own B response, found by counting the B responses owed ahead of it,
because writes use one ID. Issue and the decision of stage B are read inside
the unit. The decode results of stage A (the kind and descriptor of a posted
TLP and the descriptor of a non-posted request) are cut to free values in the
proof, so the properties hold whatever the decode gives.

For the request in each stage of the read path the harness keeps two counts
that stop at zero: the posted TLPs received before the request and not yet
taken from the posted queue, and those not yet retired. It also notes whether
the watched TLP came before the request. The counts are set from the stamp
when the request is taken and then follow the takes and the retired count,
so they stay exact however long the request waits and however far its
stamp falls behind. A request may wait for any number of cycles.

The following table gives the assumptions.

========================================  ========================================================
Assumption                                Reason
========================================  ========================================================
Reset in the first cycle                  Start from the reset state
``block_i`` held until ``flush_i``        Containment ends with a clear
B only for a write whose AW was taken     AXI write response rule
An arriving request's stamp at most       The posted queue holds 64 headers
min(64, 2^(STAMP_W-4)) ahead of the
posted TLPs taken
An arriving request's stamp fewer than    The receive buffers age the stamps of waiting requests
2^(STAMP_W-1) - 2 behind the posted TLPs  (Receive Buffers, section 5.1). This is 30 in the proof
taken                                     and 2,046 at full size, where the buffers give at most
                                          1,284
The write path bound (order job only)     Proved by the bound job
========================================  ========================================================

No bound is assumed on the time a request waits in stage A or B, nor on the
posted TLPs that pass it there. The number of posted TLPs issued behind a
write owed a B is not assumed either. The unit stops issuing at
``P_BEHIND_MAX`` (2^(STAMP_W-2)) posted TLPs behind the retired count, and
the bound job (task ``bound`` of ``posted.sby``) proves on the same harness,
with the same environment, that the FIFO of writes owed a B holds their
numbers in issue order, that none is older than the retired count and that
the retired count stays within ``P_BEHIND_MAX`` of the issue count. The order
job takes these four lemmas as given and proves the properties below.

Headers, the firewall and MSI windows, the payload limit, DL_Up and every
ready are free.

4.2 Properties
--------------

The following table gives the properties. A TLP is done at its B response,
its drop or the issue of its message.

==========================  ======================================================================
Property                    Statement
==========================  ======================================================================
``p_retired_behind``        The retired count never passes a posted TLP that is not done
``p_msi_fenced``            An MSI is never issued while an earlier posted TLP is not done
``p_msg_fenced``            A message is never passed on while an earlier posted TLP is not done
``p_read_ordered``          A read is never issued while a posted TLP received before it is not
                            done
``p_read_taken``            A read is never issued before every posted TLP received before it
                            has been taken from the posted queue
``p_read_released``         A request in stage B that owes no posted TLP is ordered, so a read
                            waits for nothing but the AR register and the descriptor queue
``p_read_stays_ordered``    A request that has become ordered stays ordered while it is held in
                            stage A, when it moves to stage B, and while it is held in stage B
==========================  ======================================================================

The order job also proves 23 lemmas (``l_*``): the pipeline holds the TLPs
taken and not issued, the FIFO of writes owed a B holds the watched write in
its place, the watched TLP stays in range of the issue count, the retired
count moves only forward and never past the issue count, and for each stage
of the read path a count above zero equals the gap of the stamp, a kept
ordered flag means nothing is owed, a request that owes nothing either keeps
the flag or sees it from the compare, and the watched TLP before a request
keeps it owing. The bound job proves seven (``l_pending``, ``l_aw_owed``,
``l_fifo``, ``l_retired``, ``l_behind_flag``, ``l_write_recent`` and
``l_write_sorted``). Both jobs use the Bitwuzla solver, because the induction
step of the order job with the read path counts did not finish within the
time limit with Yices.

The harness holds the inbound bridge alone, so completions to the root's
own reads are outside it. The tracker entry's side of their order is proved
by the order job of section 3.3. The completion queue's stamp ageing in the
receive buffers is in no proof and is checked by assertions in simulation
(Receive Buffers, section 5.2). The transmit queue's order marks are
likewise outside every proof.

5. Containment Flush
====================

5.1 Harness
-----------

``frp_formal_ctm`` instantiates the containment sequencer with its default
settle time of four cycles and 3-bit counters, so that they saturate. A flush
model stands for the units behind ``drained_i``: the number of responses owed
at the trigger is free up to six, and they leave at one beat per cycle in
which the fabric is ready (section 9 of the interface specification).

The following table gives the assumptions. The cycle of the trigger is
cycle 0.

========================================  ========================================================
Assumption                                Reason
========================================  ========================================================
Reset in the first cycle                  Start from the reset state
At most six responses owed, at most       Narrowed sizes. The fabric may stall the responses
four stall cycles in one drain
``drained_i`` low while a response is     A unit with work left is not drained, except that it can
owed, from cycle 3 on                     still report drained before it has seen ``active``
``drained_i`` high from three cycles      The units settle after the last response
after the last response
``link_idle_i`` high from cycle 12        The partner takes LinkUp down after link-disable
========================================  ========================================================

Triggers, releases, ``auto_restart_i`` and the counter clear are free in
every cycle.

5.2 Properties
--------------

The following table gives the properties. R is the number of responses owed
at the trigger and S the number of stall cycles in the drain.

========================  ======================================================================
Property                  Statement
========================  ======================================================================
``p_enter``               A trigger outside containment starts the drain in the next cycle
``p_flush_bound``         The drain ends no later than cycle max(5, R + S + 4, 12) + 1, so the
                          flush takes at most R + S + 5 cycles once the link is idle
``p_drain_ends``          The drain ends exactly in the cycle after the settle time has passed,
                          no response is owed, and ``drained_i`` and ``link_idle_i`` are high
``p_restart``             The drain ends straight in a clear when a release is written in that
                          cycle or was written since the last clash, or when
                          ``auto_restart_i`` is set and no clash has occurred, with no clash
                          in that cycle. It ends in the release wait otherwise
``p_release_ends``        The release wait ends exactly in the cycle after a release, written
                          then or since the last clash, meets ``drained_i`` and
                          ``link_idle_i`` with no clash in that cycle
``p_clear``               ``ctm_o.clear`` is high for one cycle exactly when containment ends
``p_entered``             ``entered_o`` counts the containments, saturating
``p_retriggered``         ``retriggered_o`` counts the triggers during containment, saturating
``p_trigger_wins``        A release and a trigger in one cycle leave containment running
                          (interface specification, section 11)
========================  ======================================================================

A clash is a cycle in which a release and a trigger meet during
containment. The trigger wins, so the release of that cycle and any release
before it are void, and the containment then ends only on a later release.
The flush bound is unchanged by clashes, because a clash in the cycle in
which the drain completes sends the sequencer to the release wait. The proof
also proves eight lemmas (``l_*``) that tie the harness time to the settle
counter and the owed responses, and the harness's record of releases and
clashes to the sequencer's.

6. Results
==========

The following table gives the jobs and their results, as measured by
``make formal`` on a two-core share of a loaded machine, and for
``tracker_order`` by its own job target (``make formal-job-tracker_order``). A job passes only
when SymbiYosys returns PASS. A failed assertion, an unknown result (a failed
induction step), an error or a time-out of 600 seconds fails the target. An
unbounded proof by k-induction holds for every reachable state from reset,
whatever the run length. A cover job fails unless every cover is reached
within its depth. A known job, which holds only a property known to fail,
passes only when that property fails and is reported without failing the
target. No job is known to fail on this design. Two jobs run at a time.

=============  =============  ==========================  ==================  ================  ======  ===========
Job            File, task     Design and size             Engine              Depth             Time    Result
=============  =============  ==========================  ==================  ================  ======  ===========
replay_tail    replay.sby,    Replay unit, 1,024-byte     smtbmc, Bitwuzla    Bounded, 12       352 s   Pass
               tail           buffer, 16 index entries                        cycles
replay_window  replay.sby,    Replay unit, full size,     smtbmc, Bitwuzla    Unbounded         159 s   Pass
               window         free RAM data                                   (induction 3)
replay_wrap    replay.sby,    As replay_tail              smtbmc, Bitwuzla    Cover, 12 cycles  51 s    Pass
               wrap                                                           (reached at 11)
credit         credit.sby     Credit gate, 8 and          smtbmc, Yices       Unbounded         2 s     Pass
                              12 bits                                         (induction 4)
tracker        tracker.sby,   Tracker table, 4 entries    smtbmc, Yices       Unbounded         38 s    Pass
               proof                                                          (induction 2)
tracker_order  tracker.sby,   As tracker, 6-bit stamps,   smtbmc, Yices       Unbounded         16 s    Pass
               order          clear held low                                  (induction 2)
posted         posted.sby,    Posted and non-posted       smtbmc, Bitwuzla    Unbounded         242 s   Pass
               order          paths, 4 writes, 6-bit
                              stamps
posted_bound   posted.sby,    As posted, write path       smtbmc, Bitwuzla    Unbounded         110 s   Pass
               bound          bound lemmas only
ctm_flush      ctm.sby,       Containment sequencer,      smtbmc, Yices       Unbounded         3 s     Pass
               flush          settle 4, 3-bit counters                        (induction 2)
=============  =============  ==========================  ==================  ================  ======  ===========

``make formal`` also runs the equivalence proof of mutant row m44 last (``formal-mutants``, Verification, section 7.3). Its job ``pack_m44`` holds the transmit packer and a copy with the row applied on the same inputs from reset and proves by induction that their outputs and next register values are equal in every reachable state (smtbmc with Bitwuzla, unbounded, induction 1, 50 s in its own run). A failure or an undecided result fails the target.

``make formal`` took 181 seconds in all, with the simulator builds taken
from the compiler cache. With the cache off, the harness simulations alone
took 249 seconds, beside four proofs run for a check, so a first run stays
near 7 minutes. The machine was shared with other work, so every time is an
upper figure. After the release fix of the containment sequencer the whole
target passed in 315 seconds, on a machine running about 28 jobs on eight
cores, with ``ctm_flush`` taking 3 seconds. A run of the same design under a
load of about 36 jobs took 914 seconds, 501 of them in the replay tail job.
The times in the table are from the run after the timeout scan change, which
took 826 seconds in all beside a build of the whole design in the simulator.
The same target on that design without the build beside it passed in 343
seconds, with the tracker proof taking 20 seconds.

The posted and posted_bound rows were measured in this revision, after the unbounded read order, by the single-job targets of ``dv/formal/formal.mk`` on a loaded machine. With the machine quieter the same jobs took 27 s and 6 s. Yices did not finish the induction step of the posted job in 10 minutes after that change, so both posted jobs use Bitwuzla.

7. Harness Simulation
=====================

``make formal`` builds each harness with a random testbench
(``frp_formal_credit_tb``, ``frp_formal_replay_tb``, ``frp_formal_ctm_tb``,
``frp_formal_tracker_tb``, ``frp_formal_posted_tb``) in Verilator with
``--assert`` and runs it on seeds 1 and 2 (the ``formal-sim`` step). The
concurrent forms of the properties and lemmas, the environment rules as
assumptions, and the design's own assertions are all checked, at full size.
The replay harness uses the behavioural RAM models of the wrappers, so its
data is real. A testbench ends with an error if its stimulus missed a case.

The credit testbench keeps the partner within the specification's limit of
2^(N-1) outstanding credits, because the design's own assertions
``a_txq_credit_hdr_within`` and ``a_txq_credit_data_within`` assume it (see
section 9). The replay testbench runs quiet periods without Acks that fill
the buffer and all 1,024 index entries, and about 85,000 TLPs per run, so the
sequence numbers wrap many times. The tracker testbench ticks the coarse
timer every 8 cycles, withholds completions from the watched index in every
other stretch of 4,096 cycles so that it also times out, and contains now and
then. In every fourth stretch it sends a completion with the watched tag in
every cycle, all with a wrong Requester ID except one that matches, timed to
reach the completion stage as the scan visits the entry with its timeout due.
The run fails unless such meetings happen, some of them with a completion
that leaves the read open, and unless timeouts are taken during the streams.
The posted testbench holds B responses back for up to 350 cycles at a time
and watches a new TLP as soon as the last one is done. The containment
testbench counts the clashes and those that fall after the drain is
complete.

The following table gives the results of ``make formal``.

=========  ======  ========  ====================================================================  ======
Harness    Seed    Cycles    Cases reached                                                         Result
=========  ======  ========  ====================================================================  ======
credit     1       200,000   99,072 consumes, 11,100 of them beside a passing UpdateFC, 47,493      Pass
                             blocked cycles, 616 FCPE
credit     2       200,000   98,054 consumes, 11,184 of them beside a passing UpdateFC, 48,936      Pass
                             blocked cycles, 518 FCPE
replay     1       200,000   84,901 TLPs, 1,056 invalid Acks/Naks, 108 whole replay passes         Pass
replay     2       200,000   82,154 TLPs, 812 invalid Acks/Naks, 124 whole replay passes           Pass
ctm        1       200,000   4,663 containments, 934 drains ended at the bound, 107 release and    Pass
                             trigger clashes, 21 of them with the drain complete
ctm        2       200,000   4,686 containments, 977 drains ended at the bound, 115 clashes, 19    Pass
                             with the drain complete
tracker    1       200,000   Index 8 reused 281 times, 156 completion and 136 timeout outcomes,    Pass
                             30,230 quarantines, 11 clears, 57 completions met the due scan (1
                             then timed out), 6 timeouts under a completion stream
tracker    2       200,000   Index 14 reused 286 times, 147 completion and 146 timeout outcomes,   Pass
                             30,676 quarantines, 6 clears, 49 completions met the due scan (3
                             then timed out), 21 timeouts under a completion stream
posted     1       200,000   5,108 watched TLPs, 3,806 watched writes answered, 425 MSIs and 538   Pass
                             messages behind one, 12,650 reads
posted     2       200,000   5,058 watched TLPs, 3,746 watched writes answered, 438 MSIs and 541   Pass
                             messages behind one, 12,451 reads
=========  ======  ========  ====================================================================  ======

The posted rows are from the harness before the unbounded read order. The harness now holds ``arready`` low for 30,000 to 40,000 cycles at a time, sends stamps that arrive already aged and runs 300,000 cycles. It passes on seeds 1 and 2, with 2 and 3 reads passed by a whole stamp range, and with the old stamp compare put back it fails ``p_read_stays_ordered``.

Every testbench also ran on seeds 1 and 2 in the simulator named in
``tools/`` and passed with the same kind of summary. That run is not part of
``make formal``, and its command belongs with the other simulator commands
(``make formal-sim-tool``).

8. Checks of the Harnesses
==========================

To show that the properties can fail, deliberate test bugs were applied to
copies of the RTL, never to the design, and each copy was run through its
proof once by hand. They are not part of ``make formal``. The following table
gives them.

=================================  ========================================  =========================
Deliberate test bug (on a copy)    Change                                    Outcome
=================================  ========================================  =========================
Header gate off by one             ``hdr_room <= HDR_HALF`` to ``<``         Passes (see below)
Data gate far too loose            Data room limit raised to F80h            ``p_ok_sound`` fails
FCPE step check off by one         ``> HDR_HALF`` to ``>=``                  ``p_fcpe`` fails
Infinite data field unchecked      Nonzero check removed                     ``p_fcpe`` fails
Data credits never consumed        ``data_used_q`` kept                      ``l_data_used`` fails
UpdateFC outside DL_Up             ``dl_up_i`` term removed                  ``p_fcpe`` fails
Zero data bypass removed           ``need_data_i == 0`` term removed         Passes (see below)
Grant beside UpdateFC unchecked    ``slot_fits`` term removed from           ``p_hdr_within_update``
                                   ``ok_o``                                  fails
Lower header limit ignored         Header limit compare tied to 1            ``p_hdr_within_update``
                                                                             fails
Grant charged to the offer         ``update_rest`` not used                  ``l_data_avail`` fails
Gate shut by every UpdateFC        Grant held low in every cycle of an       ``p_gate_opens_update``
                                   UpdateFC of the type                      fails
Ack one past the newest accepted   ``ack_dist <= unacked + 1``               ``p_purge_named`` fails
ERR_DLPE never raised              Error bit tied to 0                       ``p_dlpe`` fails
Reader skips an entry              Index read address steps by 2             Induction fails
Replay starts one TLP late         Start at ACKD_SEQ + 2                     Induction fails
Index room one too large           ``kept_tlps <= 1024``                     Induction fails
Room ignores a running replay      Keep from ACKD_SEQ + 1 always             Induction fails
Index room check removed           ``kept_tlps`` term removed                Induction fails
Settle one cycle short             ``settled`` at ``SETTLE_CYC - 1``         ``l_settle`` fails
Drain end ignores link idle        ``link_idle_i`` term removed from done    ``p_drain_ends`` fails
Early release forgotten            Release not kept in the drain step        ``l_release`` fails
Release wins over a trigger        ``!clash`` removed from the drain exit    ``p_trigger_wins`` and
                                                                             ``p_restart`` fail
Clash ignored under auto restart   ``manual_q`` term removed from the        ``p_restart`` fails
                                   drain exit
Scan held by the completion stage  ``scan_q`` held while the stage works on  ``l_late`` fails
                                   its entry
Timeout beside a final completion  ``s_cpl_outcome`` term removed from       ``p_one_outcome`` fails
                                   ``s_timeout``
Timeout response wins a meeting    Completion writes SLVERR when the scan    ``p_serialized`` fails
                                   is on its entry
Quarantine ignored                 Quarantine term removed from ``s_free``   ``l_freed`` fails
Freed before the result is taken   ``taken_q`` term removed from ``s_free``  ``l_freed`` fails
Timeout of an answered entry       ``!done_q`` term removed from             ``p_one_outcome`` fails
                                   ``s_timeout``
Retired count is the issue count   ``retired_q <= issued_q``                 ``p_retired_behind`` fails
Retired one past the oldest write  ``oldest + 1``                            ``p_retired_behind`` fails
MSI not fenced                     MSI term removed from ``wait_fence``      ``p_msi_fenced`` fails
Message not fenced                 Message term removed from ``wait_fence``  ``p_msg_fenced`` fails
Read order check removed           ``ordered`` tied to 1                     ``p_read_ordered`` and
                                                                             ``p_read_taken`` fail
Tail one beat ahead                ``tail_q <= index_rend + BEAT_DWS``       ``p_tail_advances`` fails
=================================  ========================================  =========================

The five replay bugs from "Reader skips an entry" on, and every bug of the
containment, tracker and posted order proofs, are found by a failed induction
step (result UNKNOWN, which fails the target), because a counterexample from
reset needs more cycles than the base case covers. The three room bugs need
over 1,000 stored TLPs to show. The two containment bugs on lemmas also fail
``l_settle`` and ``l_release`` by bounded model checking to 14 cycles from
reset, and the tail bug fails at step 4 of the bounded check. One further
change, the data room limit raised by one, passed. It
cannot be observed, because a TLP needs at most 256 data credits. The header
gate off by one and the removed zero data bypass pass as well. The proof
bounds a finite gap by 2^(N-1), and under that bound the header room is
never above 2^(N-1) and the data room of a TLP without data is the gap
itself, so neither change can be observed. With the earlier bound of
2^(N+2) both failed in the induction step only.

The MSI bug first passed, because the harness then told an MSI by the fence
it waits on, which the bug removes. The harness now tells MSIs and messages
by their kind in stage B.

9. Limits
=========

The following table lists what the proofs do not cover.

================================  ==================================================================
Item                              Status
================================  ==================================================================
Tail pointer                      Bounded to 16 cycles from reset on the narrowed buffer. The tail
                                  passes the end of the buffer within that depth, but a wrap of the
                                  whole pointer range (512 DWs) is not reached. The harness
                                  simulation checks it over whole runs at full size
Replay data                       The RAM data is free in the proofs, so the realignment and the
                                  content of replayed TLPs are not proved. The unit tests and the
                                  harness simulation cover them
Replay start and progress         No liveness is proved. A replay that is requested is not shown
                                  to start or end, and REPLAY_TIMER and REPLAY_NUM are not checked
Narrowed sizes                    The replay tail, tracker and posted order proofs read a copy of
                                  the package with the sizes of the table at the top. The replay
                                  window and credit proofs run at full size, and every harness
                                  simulation runs at full size
Tracker progress                  Proved for the completion timeout only (``p_timeout_in_time``).
                                  The quarantine and the free of an entry are not given a bound
Tracker configuration             Held constant in the proof. A quarantine changed while entries are
                                  in quarantine is not covered
Posted order and stamp range      The proof takes arriving stamps as the receive buffers age them
                                  (Receive Buffers, section 5.1). The ageing is checked by
                                  ``a_rxb_np_stamp_recent`` in simulation, not proved
Bridge decode                     Cut to free values in the posted order proof. The firewall, the
                                  MSI window and the request split are not proved
Containment flush                 The flush model stands for the units behind ``drained_i``. The
                                  proof shows that the sequencer ends the drain within the bound and
                                  never early, not that the units drain in time, which the top-level
                                  containment tests measure. The model owes only the responses of
                                  the trigger, so the term of the Interface Specification (section
                                  9) for requests taken in an open cycle is not in the proof
Internal signals                  The lemmas and several properties read internal signals: ACKD_SEQ
                                  and the purge and reader requests of the replay unit, the outcome
                                  writes, scan pointer, flags and free FIFO of the tracker table,
                                  the issue, kind and write FIFO of the posted path, and the settle
                                  counter of the sequencer, because the ports do not show them
Design assertions                 Off in the proofs. On in the harness simulations
Partner over-advertising          A partner that keeps more than 2^(N-1) credits outstanding through
                                  legal UpdateFCs gets no ERR_FCPE. No credit is over-consumed
                                  (proved), but TLPs with data of that type stay blocked, and
                                  ``a_txq_credit_data_within`` fails in simulation. This is a known
                                  issue of the unit
================================  ==================================================================
