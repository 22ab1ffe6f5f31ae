=======================
Link Control Datasheet
=======================

1 Design
========

Link control (``frp_link_ctrl``) is the data link control and management state machine of the PCI Express Base Specification (Data Link Layer, Data Link Control and Management State Machine). It is one module with the states of ``dl_state_e``: DL_Inactive, FC_INIT1 and FC_INIT2 (together DL_Init) and DL_Active. DL_Up is high only in DL_Active. Beside it runs the flow control machine of VC1 (section 3), which negotiates the VC1 credits while VC0 is in DL_Active. The unit also owns the InitFC request towards the transmit data link, the partner's initial credits of both VCs, the outbound payload limits, the DL_Init timeout and the link-disable output.

LinkUp passes through an input register, and every decision uses the registered copy. ``dl_state_o`` is the state register itself and ``dl_up_o`` is a separate register loaded with the next state's decode, so the two always agree.

2 Normal Operation
==================

2.1 State Transitions
---------------------

The following table gives every transition. Teardown conditions are checked first and win over the others.

==============  ==============  ===================================================================
From            To              Condition
==============  ==============  ===================================================================
DL_Inactive     FC_INIT1        Rising LinkUp (registered copy low, then high) and link-disable low
FC_INIT1        FC_INIT2        FI1 set and no InitFC set in progress
FC_INIT2        DL_Active       FI2 set, one InitFC2 set sent, no set in progress, LinkUp pin high
any             DL_Inactive     LinkUp sampled low, ``ctm_i.active``, ``ctm_i.clear`` or second init timeout expiry
==============  ==============  ===================================================================

A set is in progress while ``initfc_req_o`` is high and the transmit data link has not yet pulsed ``initfc_sent_i``. Waiting for the set to end keeps the phase bit constant during a set. The teardown and the entry to FC_INIT1 use the registered copy of LinkUp, which lags the pin by a cycle. The entry to DL_Active also looks at the pin, so DL_Up never rises in the cycle after LinkUp has fallen.

2.2 InitFC Requests
-------------------

In FC_INIT1 and FC_INIT2 ``initfc_req_o`` requests one InitFC set at a time, with ``initfc_phase2_o`` high in FC_INIT2. The request stays high until ``initfc_sent_i`` pulses at the end of the set. A set starts ``cfg_i.fc_resend`` cycles after the previous one started, so with the transmit data link idle the sets leave the block exactly that far apart. The request is low for at least one cycle between sets, and a set that takes longer than the interval is followed by the next one after that cycle. On the change from FC_INIT1 to FC_INIT2 the request stays high, so the first InitFC2 set follows the last InitFC1 set directly. The request is low in DL_Inactive, and in DL_Active it serves only the VC1 sets of section 3.2.

2.3 Partner Credits and Flags
-----------------------------

In FC_INIT1 the first InitFC1 or InitFC2 received for each type (P, NP, Cpl) is recorded, and later ones are ignored. FI1 is set once all three types are recorded. In FC_INIT2, FI2 is set by any InitFC2, any UpdateFC, or ``rx_tlp_seen_i`` (a TLP with a good LCRC). On entry to DL_Active ``partner_fc_valid_o[VC0]`` pulses for one cycle and ``partner_fc_o[VC0]`` holds the recorded credits, with zero meaning infinite as received.

The partner may already be in FC_INIT2 or DL_Active while this side is in FC_INIT1. The following table gives how such traffic is handled.

================================  ==========================================================================
Received in FC_INIT1              Effect
================================  ==========================================================================
InitFC2 of a type                 Recorded as that type's initial credits, counts toward FI1
UpdateFC                          Ignored, does not set FI2
TLP                               Ignored by link control, dropped by the receive data link with no Ack or Nak
================================  ==========================================================================

Events seen in FC_INIT1 do not carry over into FI2. The partner repeats InitFC2 in FC_INIT2 and sends UpdateFCs in DL_Active, so FI2 is set once this side is in FC_INIT2.

Every InitFC1 and InitFC2 of VC0 received in FC_INIT1 or FC_INIT2 is checked, whether it is recorded or not. A finite header field above 128, a finite data field above 2048, or a finite posted or completion data field below 8 (one 128-byte TLP) gives an ``ERR_FCPE`` pulse one cycle later. The value is still recorded, and the transmit credit gate holds a value above half the range at half the range. Every InitFC of a beat is checked on its own report in ``rx_fc_slots_i``, and ``err_o`` (``err_cnt_t``) carries the number that failed, so that each DLLP is counted. ``ERR_FCPE`` is fatal by default, so the containment it starts takes the link down before any TLP is sent with such credits.

2.4 Outbound Payload Limit
--------------------------

``tx_mps_o[VC0]`` (``tx_mps_t``) gives the largest payload of an outbound VC0 TLP of each kind as an ``mps_e`` code. The ``posted`` field goes to the outbound tracker, which splits AXI writes at it, and the ``cpl`` field goes to the inbound bridge, which splits completions at it. Each field is the smaller of ``cfg_i.mps`` and the largest payload that fits in the recorded initial data credits of its kind (posted for ``posted``, completion for ``cpl``), as the following table gives.

===============================  ===========
Recorded data credits            Fits
===============================  ===========
0 (infinite), or 32 and above    ``MPS_512``
16 to 31                         ``MPS_256``
1 to 15                          ``MPS_128``
===============================  ===========

Values from 1 to 7 are an FCPE and still give ``MPS_128``. ``tx_mps_o[VC1]`` follows the same table from the VC1 credits (section 3.3). Both fields are registered. They read ``MPS_128`` from the cycle in which DL_Up falls, while DL_Up is low, and in the first cycle of DL_Active, so a user never sees the credits of an earlier link. In DL_Active they follow a change of ``cfg_i.mps`` one cycle later. The users sample the limit once for each request.

3 VC1 Flow Control
==================

3.1 States
----------

The VC1 machine holds the states of ``vc_state_e`` and shows its state register on ``vc1_state_o``. VC_INIT1 and VC_INIT2 are the VC1 FC_INIT1 and FC_INIT2, and VC_READY is the negotiated state. The following table gives every transition. The return to VC_OFF is checked first and wins over the others.

==========  ==========  ==========================================================================================
From        To          Condition
==========  ==========  ==========================================================================================
VC_OFF      VC_INIT1    ``cfg_i.vc.vc1_en`` set, and DL_Active in this cycle and the next
VC_INIT1    VC_INIT2    FI1 of VC1 set and no InitFC set in progress
VC_INIT2    VC_READY    FI2 of VC1 set, one VC1 InitFC2 set sent in VC_INIT2, no set in progress, LinkUp pin high
any         VC_OFF      ``cfg_i.vc.vc1_en`` clear, or DL_Active left at this edge
==========  ==========  ==========================================================================================

VC1 therefore starts in the cycle after DL_Active is entered at the earliest, whichever of the enable and DL_Active comes last, and it leaves at the same edge as DL_Active for every teardown of section 4 (LinkUp loss, containment, link-disable). A cleared enable takes VC1 to VC_OFF at the next edge. VC1 has no timeout and waits in VC_INIT1 for as long as the partner sends no VC1 InitFC. A VC1 that is still enabled negotiates again after the next entry to DL_Active.

The register block takes its read data in the APB setup phase, one cycle after the write that set or cleared the enable can have ended. It therefore reads ``vc1_status_o`` rather than the state register. ``vc1_status_o`` is ``VC_OFF`` in every cycle in which the first row's condition does not hold, ``VC_INIT1`` in the cycle in which VC_OFF is left, and the state register otherwise. A read of ``VC_STATUS`` right after the enable write thus returns FC_INIT1, and one right after a disable returns zero. The later transitions are shown a cycle after they are decided, as ``vc1_state_o`` shows them.

3.2 InitFC Requests
-------------------

VC0 sends InitFC sets only in DL_Init and VC1 only in DL_Active, so the two share ``initfc_req_o``, its resend counter and the rules of section 2.2. ``initfc_vc_o`` is ``VC1`` while VC1 is in VC_INIT1 or VC_INIT2 and ``VC0`` otherwise, and ``initfc_phase2_o`` is high in FC_INIT2 and in VC_INIT2. A change of either machine's state restarts the resend counter. Because VC1 starts a cycle after DL_Active is entered, the last VC0 set has ended and the request has been low for one cycle when the first VC1 InitFC1 set is requested. On the change from VC_INIT1 to VC_INIT2 the request stays high, as it does for VC0. A return to VC_OFF drops the request at once.

3.3 Partner Credits and Flags
-----------------------------

In VC_INIT1 the first InitFC1 or InitFC2 of VC1 received for each type on ``rx_fc_i[VC1]`` is recorded, and FI1 of VC1 is set once all three types are recorded. An UpdateFC of VC1 in VC_INIT1 is ignored. In VC_INIT2, FI2 of VC1 is set by an InitFC2 or UpdateFC of VC1, or by ``vc1_tlp_seen_i`` (a TLP that the data link accepted and whose TC maps to VC1). Events seen in VC_INIT1 do not carry over. The recorded credits are cleared in VC_OFF.

Every InitFC1 and InitFC2 of VC1 in ``rx_fc_slots_i`` that arrives in VC_INIT1 or VC_INIT2 is checked with the rules of section 2.3 and counts in ``ERR_FCPE``. VC1 InitFCs that arrive in VC_OFF or VC_READY are not checked. Each slot is either VC0 or VC1, so one FCPE count covers both VCs.

``partner_fc_valid_o[VC1]`` pulses for one cycle in the first cycle of VC_READY, as ``partner_fc_valid_o[VC0]`` does on entry to DL_Active, because the transmit credit gates load their initial credits on the pulse. ``partner_fc_o[VC1]`` holds the recorded credits from then until VC1 returns to VC_OFF, and ``vc1_state_o`` equal to ``VC_READY`` gives the period in which they are valid.

``tx_mps_o[VC1]`` applies the table of section 2.4 to the recorded VC1 posted and completion data credits. It reads ``MPS_128`` outside VC_READY and in the first cycle of VC_READY.

3.4 Disable
-----------

The enable and ``vc1_idle_i`` are registered. When the enable reads clear after reading set and ``vc1_idle_i`` was low in the last cycle with the enable set, ``err_o`` carries one ``ERR_VC_DISABLE`` count in the next cycle. The idle report of that last cycle is used, so that no unit's reaction to the cleared bit can hide a busy VC1. Containment follows from the register block, whose severity for the error is fatal by default.

3.5 Ports
---------

The following table gives the ports that VC1 adds or widens.

======================  ======  ===============================  ===========================================================
Port                    Dir     Type                             Content
======================  ======  ===============================  ===========================================================
``rx_fc_i``             in      ``dl_fc_t [VCS][FC_TYPES]``      Last flow control DLLP of each VC and type in a beat
``rx_fc_slots_i``       in      ``dl_fc_slot_t [SLOTS]``         Every flow control DLLP of a beat, with its ``vc``
``vc1_tlp_seen_i``      in      ``logic``                        Accepted TLP whose TC maps to VC1, from the TLP checker
``vc1_idle_i``          in      ``logic``                        VC1 idle, the AND of the units' reports
``initfc_vc_o``         out     ``vc_e``                         VC of the requested InitFC set
``partner_fc_valid_o``  out     ``logic [VCS]``                  One-cycle pulse per VC when its credits take effect
``partner_fc_o``        out     ``fc_credit_t [VCS][FC_TYPES]``  Recorded initial credits of each VC
``tx_mps_o``            out     ``tx_mps_t [VCS]``               Payload limits of each VC
``vc1_state_o``         out     ``vc_state_e``                   State of the VC1 machine
``vc1_status_o``        out     ``vc_state_e``                   VC1 state for ``VC_STATUS``, enable and teardown applied
``err_o``               out     ``err_cnt_t``                    Adds ``ERR_VC_DISABLE``
======================  ======  ===============================  ===========================================================

4 Link Disable and Teardown
===========================

``lphy_link_disable_o`` rises on any of three triggers: LinkUp high in the first cycle after reset (or after ``ctm_i.clear``), the second DL_Init timeout expiry of one DL_Init period, and ``ctm_i.active``. It stays high while containment is active and until LinkUp has been sampled low, and it falls only in a cycle where the registered LinkUp is low. It is therefore never released while LinkUp is still high. ``link_idle_o`` is the inverse of the registered LinkUp.

Both LinkUp sample registers reset high. A link that is already up when reset ends is then not taken for a rising edge, and the block waits in DL_Inactive with link-disable high until the LPHY takes LinkUp down and up again.

The following table gives the response to each teardown event.

=============================  ================  =========================================================
Event                          Error pulse       Effect
=============================  ================  =========================================================
LinkUp lost in DL_Active       ``ERR_SURPRISE``  DL_Inactive, DL_Up low
LinkUp lost in DL_Init         none              DL_Inactive, recorded credits and flags cleared
Second DL_Init timeout expiry  ``ERR_INIT_TO``   DL_Inactive, link-disable raised
``ctm_i.active``               none              DL_Inactive, DL_Up low in the next cycle, link-disable
``ctm_i.clear``                none              Reset state, LinkUp checked as after reset
=============================  ================  =========================================================

The DL_Init timeout counts ``cfg_i.init_timeout`` cycles from the entry into FC_INIT1 and spans both FC_INIT stages. ``init_timer_q`` is loaded on that entry and counts down to an expiry in the cycle in which it holds 1. The first expiry of a DL_Init period sets ``init_retrained_q``, loads the timer again and pulses ``lphy_retrain_o``, and the state, the recorded credits and the InitFC requests carry on unchanged. A second expiry with ``init_retrained_q`` set is a teardown and raises link-disable. ``init_retrained_q`` is cleared whenever the next state is outside DL_Init, so every DL_Init period starts again from a first expiry. A value of zero disables the timeout. The following table gives what each expiry does.

==============  ================  =======================================================================
Expiry          Error pulse       Effect
==============  ================  =======================================================================
First           ``ERR_INIT_TO``   ``lphy_retrain_o`` pulse, timer loaded again, state kept
Second          ``ERR_INIT_TO``   Teardown to DL_Inactive, link-disable raised
==============  ================  =======================================================================

The timeout does not fire in a cycle where LinkUp is already sampled low, nor while ``init_pending`` is high. That signal is high in FC_INIT2 while FI2 is set, one InitFC2 set has been sent and the LinkUp pin is high, so that the entry to DL_Active waits only for ``set_idle``. The timer then holds at 1 instead of passing to 0, which would mean a timeout that never expires, and the entry takes place when the set ends. If the LinkUp pin falls during the hold, the expiry fires at that edge and the registered LinkUp tears the block down at the next. Containment in DL_Init is a teardown, which clears the timer and ``init_retrained_q``, so no later expiry follows. When containment starts in the cycle of a first expiry the teardown also suppresses the retrain pulse, and the expiry is still counted. ``lphy_recovery_i`` does not reach the unit, so the timer keeps running while the link retrains.

``lphy_retrain_o`` is a registered one-cycle pulse for each ``retrain_req_i`` pulse received in DL_Active and for each first DL_Init timeout expiry.

``dl_up_fall_o`` is high in the last cycle of DL_Active before DL_Up falls, that is while the state is DL_Active and containment is active, the containment clear is high or the registered LinkUp is low. It is combinational from registers, so that the transmit data link can empty its pipeline at the same edge at which DL_Up falls.

5 Timing
========

The following table gives the latencies that follow from the registers on each path, counted in clock edges after the input changes.

=====================================  ======  ============================================
Path                                   Cycles  Stages
=====================================  ======  ============================================
LinkUp falling to ``dl_up_o`` falling  2       input register, state and DL_Up registers
``ctm_i.active`` to ``dl_up_o`` low    1       state and DL_Up registers
LinkUp falling to ``dl_up_fall_o``     1       input register
Error pulses after their cause         1       error register
Init timeout expiry to retrain pulse   1       retrain register
Init timeout expiry to link-disable    1       link-disable register
``cfg_i.mps`` to ``tx_mps_o``          1       payload limit register
DL_Active entry to VC_INIT1            1       VC1 state register
Enable cleared to VC_OFF               1       VC1 state register
Enable change to ``vc1_status_o``      0       combinational from registers
Enable cleared to ``ERR_VC_DISABLE``   1       error register
=====================================  ======  ============================================

The requirement is 4 cycles from LinkUp falling to DL_Up falling. No project test target measures these latencies yet.

6 Assertions
============

The module carries concurrent assertions that DL_Up matches DL_Active, that ``dl_up_fall_o`` is high exactly in the cycle before DL_Up falls, that the partner credits are given only on entry to DL_Active with FI1 set, that the InitFC request is high only in DL_Init, that ``initfc_sent_i`` comes only with a request, that FC_INIT1 is entered only on a rising LinkUp, that link-disable falls only after LinkUp was sampled low, and that DL_Up is low in the cycle after containment starts. For the DL_Init timeout they check that a first expiry gives a retrain pulse of exactly one cycle and keeps the state in DL_Init, that the escalation step is set only in DL_Init, that no expiry fires while the entry to DL_Active is pending, that the timer does not leave 1 while DL_Init continues without an expiry, and, against a record of the retrain port kept for the assertions alone, that a second expiry comes only after a retrain pulse of the same DL_Init period and that each period sees at most one such pulse. For the payload limit they check that both fields read ``MPS_128`` while DL_Up is low and in the first cycle of DL_Active, never exceed the setting of the cycle before, fit in the recorded finite data credits of their kind whenever above ``MPS_128``, and never hold the reserved code.

For VC1 they check that VC_READY is entered only from VC_INIT2 with FI2 of VC1 set, a VC1 InitFC2 set sent and no set in progress, that VC1 is in VC_OFF whenever the state is not DL_Active or the registered enable is clear, that ``partner_fc_valid_o[VC1]`` is high only in VC_READY with FI1 of VC1 set, that the recorded VC1 credits do not change in VC_READY, that the request of each VC is high only in its own DLCMSM states, that a busy disable counts once, that ``vc1_status_o`` leaves VC_OFF in the cycle in which the machine's start condition holds, reads VC_OFF whenever the enable is clear and otherwise differs from the state register only by the state taken at the next edge, and that ``tx_mps_o[VC1]`` reads ``MPS_128`` outside VC_READY and in its first cycle and otherwise keeps to the setting and the VC1 credits. The assertion on the InitFC request allows the VC1 states beside DL_Init, and the one on ``initfc_sent_i`` requires a request in the VC1 states as well.

The following table gives the cover points.

==================================  ====================================================
Cover point                         Event
==================================  ====================================================
``cov_init1_initfc2``               An InitFC2 received in FC_INIT1
``cov_init1_updatefc``              An UpdateFC received in FC_INIT1
``cov_init1_tlp``                   A TLP with a good LCRC received in FC_INIT1
``cov_init2_link_lost``             LinkUp sampled low in FC_INIT2
``cov_enter_inactive``              DL_Inactive entered from another state
``cov_enter_init1``                 FC_INIT1 entered
``cov_enter_init2``                 FC_INIT2 entered
``cov_enter_active``                DL_Active entered
``cov_init_retry``                  First init timeout expiry with its retrain pulse
``cov_init_give_up``                Second init timeout expiry
``cov_init_entry_held``             Init timer held at 1 for an open InitFC2 set
``cov_active_after_hold``           DL_Active entered with the init timer at 1
``cov_active_after_retry``          DL_Active entered after a first init timeout expiry
``cov_init_link_lost_after_retry``  LinkUp sampled low after a first init timeout expiry
``cov_mps_posted_256``              Posted payload limit of 256 bytes in DL_Active
``cov_mps_posted_below``            Posted payload limit below the setting in DL_Active
``cov_vc1_enter_init1``             VC_INIT1 entered
``cov_vc1_enter_init2``             VC_INIT2 entered
``cov_vc1_enter_ready``             VC_READY entered
``cov_vc1_ready_torn_down``         VC_OFF entered from VC_READY
``cov_vc1_init_torn_down``          VC_OFF entered from VC_INIT1 or VC_INIT2
``cov_vc1_fi2_by_tlp``              FI2 of VC1 set by a VC1 TLP
``cov_vc1_disable_busy``            Enable cleared while VC1 was not idle
``cov_vc1_fcpe``                    FCPE counted while VC1 negotiates
==================================  ====================================================

7 Unit Tests
============

The link control unit tests (``dv/unit/link_ctrl``, run by ``dv/tests/test_unit_dl.py``) drive the unit with a partner that sends the flow control DLLPs of both VCs and a stand-in for the transmit data link that takes each InitFC set with random gaps. A model of the VC1 rules of section 3 reads the recorded trace and checks, in every cycle, the VC1 state, the VC and phase of the InitFC request, the VC1 partner credits and their pulse, the VC1 payload limit, and the FCPE and VC disable counts. The sets of one VC1 phase are also checked to start ``cfg_i.fc_resend`` cycles apart. The following table lists the tests.

=======================================  ================================================================================
Test                                     Case
=======================================  ================================================================================
``test_link_ctrl_vc1_bringup``           Enable set before LinkUp, in DL_Init and in DL_Active, partner VC1 early or late
``test_link_ctrl_vc1_partner_in_init2``  Partner sends only VC1 InitFC2, which counts for FI1 and FI2
``test_link_ctrl_vc1_fi2_by_tlp``        Partner sends InitFC1 only, VC_INIT2 waits, a VC1 TLP ends it
``test_link_ctrl_vc1_no_partner``        No VC1 DLLP from the partner, VC1 stays in VC_INIT1 with VC0 in DL_Active
``test_link_ctrl_vc1_disabled``          VC1 DLLPs and TLPs with VC1 disabled change nothing
``test_link_ctrl_vc1_teardown``          LinkUp loss, containment and a cleared enable in each VC1 state, busy or idle
``test_link_ctrl_vc1_fcpe``              Bad VC1 initial credits, several per beat, in and outside VC1 negotiation
``test_link_ctrl_vc1_payload_limit``     VC1 payload limit over the settings and VC1 data credits
=======================================  ================================================================================

The VC0 behaviour of the unit is tested at the top level only.
