==========================
frp_root_port Known Issues
==========================

1 Failing Tests
===============

The following tests fail on the current design. They stay in the suite and are listed in ``dv/tests/known_failures.txt``, which marks them as expected failures so that ``make test`` reports them without failing.

- ``test_tl_mixed.tiny_credits_both_ways``: with the partner advertising one posted header, 16 posted data credits and one non-posted header, and traffic in both directions at once, the block's transmit side stops after some TLPs and the cycle watchdog expires. The same credits with outbound traffic only pass (``test_dl_traffic.tiny_partner_credits``). The cause is not found. It breaks the requirement that nothing deadlocks when the partner withholds credits, so it must be fixed before a release.

2 Missed Targets
================

The following targets of the requirements are not met. Each figure names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Required
     - Best figure
     - Measured by
   * - Setup timing of the whole design at 360 MHz, slow corner
     - 0 ps or more
     - -43.6 ps on 3 endpoints in the outbound write path, after two attempts (the first gave -415 ps on 115 endpoints)
     - ``make synth``
   * - Hold timing after layout (link control, the one unit laid out)
     - 0 ps or more
     - -87 ps at the slow corner, -1.8 ps at the fast corner, 4 endpoints
     - ``make pnr-unit UNIT=link_ctrl``
   * - Line and branch coverage of every unit
     - 90%
     - 97.9% of lines and 96.3% of branches in total, but 89.5% of the receive data link's lines (constant functions of its package that run only at elaboration) and 87.7% of the inbound bridge's branches
     - ``make coverage``
   * - Cover points of the test plan in the RTL
     - collected
     - none: the RTL has no cover properties, and the partner's cover points are printed per test only
     - ``make coverage``

3 Weaknesses
============

The following weaknesses were found by tests, proofs, synthesis or reasoning and are not fixed.

- A completion with a stale or unknown tag still takes completion ring space behind valid data, because its tag is checked only after the ring commit. The tracker charges the space against its ring credit, but a stream of such completions can take space promised to admitted reads, and a valid completion can then be refused and end in a completion timeout. A completion refused for lack of space is dropped with no error.
- A partner that advertises more than half the data counter range outstanding through UpdateFCs that each advance less than half the range is not flagged as a flow control protocol error. TLPs with data of that type then stay blocked, and only the starvation timer reports it for posted TLPs. The credit assertion of the transmit queue also fires in that case.
- The receive data link gives one error pulse per error kind per beat, so when several TLPs or DLLPs of one beat have the same error the counters count one.
- Two units raising the same error bit in one cycle also count once.
- During containment, write beats still owed for AXI writes already issued on the master go out with no strobes, so such a write can land only in part.
- A read split into several TLPs can return OKAY beats followed by error beats in one burst. AXI allows per-beat responses.
- The outbound write path decodes up to three bursts ahead. A burst decoded before DL_Up falls is still sent and answered OKAY, outside containment. This was reasoned from the design and not tested.
- The inbound firewall needs a request to fit inside one window. Two adjacent windows do not combine.
- The IDO rule of the transmit arbiter looks at every queued posted TLP, younger ones included. This is safe but stricter than the ordering rules require.
- The transmit queue drops ``tx_tlp`` valid in the middle of a TLP when containment starts. The transmit data link tolerates this, which was checked by reading the design only.
- ``MEM_OFFSET`` bits [11:0] are ignored.
- The test that injects a poisoned completion at its timeout cannot tell the two outcomes apart from the response alone, because both give SLVERR. It relies on one response per read and on the error counters.
- With 8-bit tags a stale completion after its index has been reused cannot be told from a valid one. This is a limit of 8-bit tags.
- Several source files exceed the guideline of about 600 lines (``frp_ob_tracker_wr_req.sv``, ``frp_ob_tracker_rdata.sv``, ``frp_tx_queue.sv``), though their logic is close to it.
- The unit testbenches of the data link start their functional tests from zero initial values. Only their random-initial-state tests start from random values.
- The scoreboard does not yet allow for TLPs that were in a replay buffer when the link went down, so LinkUp loss is tested under light traffic only.
- No test drives ``lphy_recovery_i`` together with a REPLAY_NUM rollover, and the retrain pulse on rollover is checked only by reasoning.
- The protocol model's counterexample (a replay reading a row that is still being staged) has a directed top-level test for its first step only, a replay of one unacknowledged sub-row TLP after the replay timer expires (``test_regs_ctm.timer_replay_timeout``). Its second step, a further TLP completing the same row after the replay, has no top-level test.
- The formal proof of the replay tail pointer is bounded at 12 cycles from reset, far short of a buffer wrap. Replay data and realignment are not proved, and no liveness property is proved.
- The configuration tests do not cover ``FC_RESEND``, ``UPDFC_INTERVAL``, ``QUARANTINE``, ``STARVE_LIMIT``, ``cfg_ur_ones``, and the ECRC, receiver overflow, flow control and Data Link Protocol errors through the register map.

4 Not Built or Not Run
======================

The following parts of the requirements are not built or were not run.

- The data link feature exchange and scaled flow control are not implemented. The advertised credits fit the unscaled fields.
- Placement and routing was run for link control only. No other unit and not the whole design was laid out, and the equivalence check of a routed netlist, the gate-level simulation of a synthesized netlist and the start from unknown values of a netlist were not run.
- Mutants of units other than the receive and transmit data link are in the table but do not gate CI, because those units have no testbench of their own.
- The top-level tests run in CI on Verilator only. The simulator named in ``tools/`` runs the data link tests through ``make sim-top``, outside CI.
- The Verilator build with the ASAP7 macro models was not linted, because the project has no simulation models of the macros in that configuration.
