======================================================
Formal Proofs of the Credit Gate and the Replay Window
======================================================

Two parts of the design are proved with SymbiYosys on the RTL itself: the
transmit credit gate of one flow control type (``frp_tx_queue_credit``) and
the sequence window, Ack/Nak rule and index order of the replay unit
(``frp_replay``). Each proof instantiates the design in a harness under
``dv/formal/``. The harness holds an independent reference of the protocol
state, the assumptions on the inputs and the properties. ``make formal`` runs
every proof into ``build/formal/`` and ``make formal-sim`` runs every harness
in simulation with random stimulus. Both targets are defined in
``dv/formal/formal.mk``.

The proofs read the design with the Yosys SystemVerilog front end, which
takes immediate assertions only. The harness therefore carries every
property twice: as an immediate assertion under ``FORMAL`` for the proof and
as a concurrent assertion otherwise for simulation. The design's own
concurrent assertions are turned off in the proofs (``FRP_NO_ASSERT``) and are
on in the harness simulations.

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
At most 2^(N+2) credits outstanding    Keeps the wide differences exact. The specification
                                       allows at most 2^(N-1), so the proof also covers a
                                       partner that over-advertises up to eight times that
=====================================  ===========================================================

Every other input, including ``clear_i``, ``dl_up_i``, ``init_valid_i``, the
UpdateFC kind and values, is free in every cycle. UpdateFCs that fail the
checks of the unit's flow control rules are also generated.

1.2 Properties
--------------

The following table gives the properties. Gaps are the advertised total minus
the consumed total, for finite fields.

=====================  ======================================================================
Property               Statement
=====================  ======================================================================
``p_hdr_within``       A header consumed while ``ok_o`` is high leaves the header gap at 0 or
                       more
``p_data_within``      Data consumed while ``ok_o`` is high leaves the data gap at 0 or more
``p_hdr_never_over``   The header gap is never negative
``p_data_never_over``  The data gap is never negative
``p_ok_sound``         ``ok_o`` is high only with the credits loaded and enough of both kinds
``p_gate_opens``       ``ok_o`` is high whenever every finite field has enough credit and the
                       credit left after the TLP is at most 2^(N-1)
``p_blocked``          ``blocked_o`` is high exactly when the credits are loaded and
                       ``ok_o`` is low
``p_fcpe``             ``fcpe_o`` equals the reference check: a nonzero value for an infinite
                       field, or a step of 2^(N-1) or more for a finite one, in an UpdateFC
                       taken while DL_Up is high and the credits are loaded
=====================  ======================================================================

The proof also proves eight lemmas (``l_*``), which state that the design's
limits and consumed counters equal the low bits of the wide totals, that the
loaded and infinite flags agree, and that a finite gap stays within the
assumed bound. With them the properties are one-step inductive.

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
depends on the index contents. A second job therefore uses the behavioural
array of the index wrapper and checks two further properties by bounded model
checking from reset.

==========================  ====================================================================
Property                    Statement
==========================  ====================================================================
``p_tail_behind_end``       (stored end - tail) mod 2^14 is at most 8,192 DWs
``p_tail_advances``         The tail moves forward by at most the distance to the stored end
==========================  ====================================================================

3. Results
==========

The following table gives the jobs and their results, as measured by
``make formal`` on a two-core machine. A job passes only when SymbiYosys
returns PASS. A failed assertion, an unknown result (a failed induction step),
an error or a time-out fails the target. An unbounded proof by k-induction
holds for every reachable state from reset, whatever the run length.

================  ============  =======================  ==================  ================  ======  ======
Group             File, task    Design and size          Engine              Depth             Time    Result
================  ============  =======================  ==================  ================  ======  ======
credit            credit.sby    Credit gate, 8 and       smtbmc, Yices       Unbounded         1 s     Pass
                                12 bits                                      (induction 4)
replay_window     replay.sby,   Replay unit, full size,  smtbmc, Bitwuzla    Unbounded         23 s    Pass
                  window        free RAM data                                (induction 3)
replay_tail       replay.sby,   Replay unit, full size,  smtbmc, Bitwuzla    Bounded, 12       63 s    Pass
                  tail          behavioural index                            cycles
================  ============  =======================  ==================  ================  ======  ======

4. Harness Simulation
=====================

``make formal-sim`` builds each harness with a random testbench
(``frp_formal_credit_tb``, ``frp_formal_replay_tb``) in Verilator with
``--assert`` and runs it on seeds 1 and 2. The concurrent forms of the
properties and lemmas, the environment rules as assumptions, and the
design's own assertions are all checked. The replay harness uses the
behavioural RAM models of the wrappers, so its data is real. A testbench ends
with an error if its stimulus missed a case.

The credit testbench keeps the partner within the specification's limit of
2^(N-1) outstanding credits, because the design's own assertions
``a_txq_credit_hdr_within`` and ``a_txq_credit_data_within`` assume it (see
section 6). The replay testbench runs quiet periods without Acks that fill
the buffer and all 1,024 index entries, and about 85,000 TLPs per run, so the
sequence numbers wrap many times.

The following table gives the results of ``make formal-sim``.

=========  ======  ========  ===============================================================  ======
Harness    Seed    Cycles    Cases reached                                                    Result
=========  ======  ========  ===============================================================  ======
credit     1       200,000   113,268 consumes, 25,288 blocked cycles, 498 FCPE                 Pass
credit     2       200,000   114,077 consumes, 24,488 blocked cycles, 580 FCPE                 Pass
replay     1       200,000   88,018 TLPs, 950 invalid Acks/Naks, 136 whole replay passes      Pass
replay     2       200,000   81,418 TLPs, 851 invalid Acks/Naks, 150 whole replay passes      Pass
=========  ======  ========  ===============================================================  ======

Both testbenches also ran once in the simulator with seed 1 and passed. That
run is not part of ``make formal-sim``, and its command belongs with the other
simulator commands (see ``tools/``).

5. Checks of the Harnesses
==========================

To show that the properties can fail, deliberate test bugs were applied to
copies of the RTL, never to the design, and each copy was run through its
proof once by hand. They are not part of ``make formal``. The following table
gives them.

=================================  ========================================  =========================
Deliberate test bug (on a copy)    Change                                    Outcome
=================================  ========================================  =========================
Header gate off by one             ``hdr_room <= HDR_HALF`` to ``<``         ``p_gate_opens`` fails
Data gate far too loose            Data room limit raised to FF80h           ``p_ok_sound`` fails
FCPE step check off by one         ``>= HDR_HALF`` to ``>``                  ``p_fcpe`` fails
Infinite data field unchecked      Nonzero check removed                     ``p_fcpe`` fails
Data credits never consumed        ``data_used_q`` kept                      ``l_data_used`` fails
UpdateFC outside DL_Up             ``dl_up_i`` term removed                  ``p_fcpe`` fails
Zero data bypass removed           ``need_data_i == 0`` term removed         ``p_gate_opens`` fails
Ack one past the newest accepted   ``ack_dist <= unacked + 1``               ``p_purge_named`` fails
ERR_DLPE never raised              Error bit tied to 0                       ``p_dlpe`` fails
Reader skips an entry              Index read address steps by 2             Induction fails
Replay starts one TLP late         Start at ACKD_SEQ + 2                     Induction fails
Index room one too large           ``kept_tlps <= 1024``                     Induction fails
Room ignores a running replay      Keep from ACKD_SEQ + 1 always             Induction fails
Index room check removed           ``kept_tlps`` term removed                Induction fails
=================================  ========================================  =========================

The last five bugs are found by a failed induction step (result UNKNOWN,
which fails the target), because a counterexample from reset needs more
cycles than the base case covers. The three room bugs need over 1,000 stored
TLPs to show. One further change, the data
room limit raised by one, passed. It cannot be observed, because a TLP needs
at most 256 data credits.

6. Limits
=========

The following table lists what the proofs do not cover.

================================  ==================================================================
Item                              Status
================================  ==================================================================
Tail pointer                      Checked to 12 cycles from reset only, which is far short of a
                                  buffer wrap. The harness simulation checks it over whole runs
Replay data                       The RAM data is free in the proofs, so the realignment and the
                                  content of replayed TLPs are not proved. The unit tests and the
                                  harness simulation cover them
Replay start and progress         No liveness is proved. A replay that is requested is not shown
                                  to start or end, and REPLAY_TIMER and REPLAY_NUM are not checked
Narrowed sizes                    The replay unit takes its sizes from the shared package, so all
                                  its proofs run at full size
Internal signals                  The replay lemmas and several properties read internal signals of
                                  ``frp_replay`` (ACKD_SEQ, the purge and reader requests), because
                                  the ports do not show them
Design assertions                 Off in the proofs. On in the harness simulations
Partner over-advertising          A partner that keeps more than 2^(N-1) credits outstanding through
                                  legal UpdateFCs gets no ERR_FCPE. No credit is over-consumed
                                  (proved), but TLPs with data of that type stay blocked, and
                                  ``a_txq_credit_data_within`` fails in simulation. This is a known
                                  issue of the unit
================================  ==================================================================
