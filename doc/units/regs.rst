==========================================
Registers and Containment (``regs``)
==========================================

1. Design
=========

The register unit holds the APB4 register map, the error status, masks,
severities and counters, the first-error header log, and the containment
sequencer. Every configuration field reaches the other units as ``cfg_o``,
which changes only on a register write. Every offset, field, access type and
reset value is given in the Root Port Register Map and in the software
register header.

The following table lists the modules.

=====================  =========================================================
Module                 Function
=====================  =========================================================
``frp_regs``           APB access, configuration registers, firewall windows,
                       read mux, command pulses
``frp_regs_err``       Error status, mask, severity, counters, root status,
                       header log, PME and INTx status, output levels
``frp_regs_ctm``       Containment sequencer and its counters
``frp_regs_pkg``       Register offsets, select structs and the address decode
                       functions of both register modules
=====================  =========================================================

2. Register Access
==================

``apb_pready`` is low during reset and is high from the first clock after
the synchronized reset releases, so every later transfer completes in its
access phase. Read data and ``apb_pslverr`` are registered in the setup
phase and held for the access phase, which keeps the read mux off the output
path. A transfer whose setup phase fell in reset waits one access cycle with
``apb_pready`` low and takes its read data in that cycle. Writes take
effect on the clock edge that ends the access phase, and a unit sees the new
value of ``cfg_o`` from the following cycle. ``apb_pslverr`` is raised for an
unmapped or unaligned address and for a ``VC_CTRL`` write refused under
section 5. ``apb_pprot`` is not checked.

``frp_regs`` and ``frp_regs_err`` each apply one decode function of the
register package to two addresses. The read decode takes the bus address,
and its result is registered with the read data in the setup phase. The
write decode takes the setup-phase address held in a register, so the write
path to the configuration registers and the error counters starts at a
flip-flop and not at the APB address port.

A write of a reserved code (3 to 7) to ``CTRL.mps`` leaves the field
unchanged while the other CTRL fields take the written value. Assertions
check that the field never holds the reserved code 3 and that it is stable
after such a write.

Command bits are registered before they act. ``CTRL.release`` reaches the
sequencer and ``CTRL.retrain`` reaches link control (``retrain_o``) one cycle
after the write, and a write of 1 to ``PME_STATUS.pme`` pulses
``pme_clear_o`` in the cycle after the write.

3. Errors
=========

``err_vec_i`` carries one-cycle pulses from the units that raise an error at
most once a cycle, and ``err_cnt_i`` a count per error from link control, the receive data
link, replay, the transmit queues, the TLP checker and the receive buffers. Any report sets its status bit in the next cycle,
and every report is added to its counter in the next cycle, whatever the
mask, so two units raising one error in the same cycle add two. A counter
saturates at 0xFFFF, and a write with a strobe set in bytes 0 or 1 clears it
and counts the events of the same cycle from zero. Status bits
of root messages also set ``ROOT_STATUS``. The levels ``err_cor_o``,
``err_nonfatal_o`` and ``err_fatal_o`` are registered ORs of the unmasked
status bits of each class, so they follow a status change by one cycle.

The containment trigger is taken from the reports, not from the status
register, so a fatal status bit left set does not start a second containment,
and changing a mask or severity never starts one by itself. The trigger is
any of the following in one cycle:

- an unmasked uncorrectable error whose severity bit is 1;
- ``ERR_SURPRISE``, whatever its mask;
- an unmasked ``ERR_MSG_FATAL`` while ``CTRL.fatal_msg_contain`` is set.

The header log captures the first valid ``hdr_log`` input while its valid bit
is clear. The TLP checker has priority over the outbound tracker, and the
tracker over the inbound bridge, when several log in one cycle. The logged
DWs are stored as received and byte-swapped on read, so software sees header
byte 0 in bits [31:24].

4. Containment Sequencer
========================

The sequencer has three states. The following table gives them.

============  ===============================================  ===============================
State         ``ctm_o.active``                                 Leaves when
============  ===============================================  ===============================
IDLE          0                                                a trigger arrives
DRAIN         1                                                at least four cycles have
                                                               passed, ``drained_i`` and
                                                               ``link_idle_i`` are high
RELEASE       1                                                a release has been written
                                                               and ``drained_i`` and
                                                               ``link_idle_i`` are high
============  ===============================================  ===============================

``ctm_o.active`` rises in the cycle after the trigger. When DRAIN is left with
``CTRL.auto_restart`` set, or after a release has been written, the sequencer
returns to IDLE at once. Otherwise it
waits in RELEASE, where ``LINK_STATUS.ctm_wait`` is set. On the return to IDLE,
``ctm_o.clear`` is high for one cycle and ``ctm_o.active`` is low in that same
cycle. ``contain_o`` equals ``ctm_o.active``.

The drain check is held off for four cycles after entry, because a unit can
still report drained in the cycle in which it takes its last TLP, before it
has seen ``active``. A release written before the drain completes is
remembered and acts once the drain completes. A release written outside
containment is ignored.

``drained_i`` is the AND of the drained outputs of the units. During
containment the outbound tracker takes AXI slave addresses only in open
cycles, each of which follows a cycle in which the tracker reported drained
(Outbound Tracker, section 7). Once the other units have drained and
``link_idle_i`` is high, the next cycle in which the tracker reports drained
ends the drain, so the requests of at most one open cycle are still being
answered at that point. After a request of B beats taken in open cycle O, the
tracker reports drained again in cycle O + B + 7 for a write and O + B + 9 for
a read, with every W beat of the write offered from cycle O + 3 on and the
response ready inputs high. When the other units have drained by then,
``ctm_o.active`` is low from cycle O + B + 10 at the latest. The end of
containment at the ports, with this term, is given in the Interface
Specification (section 9).

A trigger while ``ctm_o.active`` is high, or in the cycle in which the
sequencer leaves for IDLE, is counted in ``CTM_COUNT.retriggered`` and
otherwise ignored. The error itself is still recorded in status and counted.

A write to ``CTM_COUNT`` clears ``entered`` when a strobe of bytes 0 or 1 is
set and ``retriggered`` when a strobe of bytes 2 or 3 is set. A cleared field
drops the count of the same cycle.

A trigger in the same cycle as a release during containment wins. The
sequencer does not leave in that cycle, drops the release and any release
remembered before it, and sets ``manual_q``. While ``manual_q`` is set the
drain ends in RELEASE whatever ``CTRL.auto_restart`` says, so only a later
release ends the containment. A clash in the cycle in which the drain
completes therefore moves the sequencer to RELEASE, and the drain never
lasts longer because of a clash. ``manual_q`` clears in IDLE.

5. Virtual Channel Registers
============================

``VC_CTRL``, ``VC_ARB`` and ``VC1_SHARE`` drive ``cfg_o.vc``. The maps of
``VC_CTRL`` hold TC0 in the VC0 map and out of the VC1 map, whatever is
written. A ``VC_CTRL`` write that is accepted while ``cfg_o.vc.vc1_en`` is
set and whose merged value would change either map is refused: it completes
with ``apb_pslverr`` high and changes no field, the enable included. The
refusal is decided in the setup phase from the address, the write data and
the strobes, which APB holds from then on, and it is registered with the
address hit, so it adds nothing to the output path. An assertion checks that
the maps never change while VC1 is enabled.

A write that clears ``vc1_en`` while VC1 is not idle is the VC_DISABLE
error. Link control raises it on its ``err_o`` (link control datasheet,
section 3.4), and this unit counts it like any other report. The error is
fatal at reset, so it starts containment, which covers both VCs because
every unit reports drained only once its VC1 state is empty as well. The
enable stays clear, because containment does not change the configuration. ``ERR_VC_UNMAPPED`` is raised
by the outbound tracker and is non-fatal at reset.

``VC_STATUS`` is read from the inputs. The following table gives its fields.

=================  ==================================================
Field              Source
=================  ==================================================
``vc1_ready``      ``vc1_state_i`` is ``VC_READY``
``vc1_pending``    ``vc1_en`` is set and ``vc1_state_i`` is not
                   ``VC_READY``
``vc1_state``      ``vc1_state_i``
``vc1_idle``       ``vc1_idle_i``, the AND of the units' VC1 idles
=================  ==================================================

Read data is taken in the setup phase, which can be the cycle right after
the write that changed ``vc1_en``. Link control therefore gives
``vc1_state_i`` with the enable and the exit from DL_Active already applied
(link control datasheet, section 3.1), so the fields agree with ``vc1_en`` in
every cycle. Assertions check that the fields read zero whenever ``vc1_en``
is clear, and that the state is not ``VC_OFF`` while ``vc1_en`` is set in
DL_Active with LinkUp sampled high and no containment.

``VC_DISCARD`` adds ``vc_discard_i``, the flow control DLLPs of one receive
beat discarded by the receive data link, and saturates at 0xFFFF. A write
with a strobe set in bytes 0 or 1 clears it, and the discards of that cycle
count from zero as in ``ERR_COUNT``.

The following table gives the inputs that VC1 adds.

==================  ================  ===========================================
Input               Type              Meaning
==================  ================  ===========================================
``vc1_state_i``     ``vc_state_e``    VC1 state for ``VC_STATUS``
``vc1_idle_i``      1 bit             Nothing of VC1 is held in any unit
``vc_discard_i``    3 bits            Flow control DLLPs discarded in this cycle
==================  ================  ===========================================

6. Discard Counters
===================

``DISCARD_COUNT`` holds two saturating 16-bit counters. The outbound counter
adds ``discard_queue_i``, ``discard_replay_i`` and ``discard_tracker_i``,
and the inbound counter adds ``discard_rx_buf_i`` and ``discard_bridge_i``.
Each input is a count of TLPs discarded in that cycle, so several discards in
one cycle all count. The following table gives the sources.

=======================  ==========================================================
Input                    TLPs counted
=======================  ==========================================================
``discard_queue_i``      Queue heads popped while flushing and TLP ends dropped at
                         the formatter output while flushing
``discard_replay_i``     Stored TLPs that containment drops
``tx_handed_i``,         TLP ends passed to the transmit data link less those
``tx_stored_i``          stored in the replay buffer, added at the containment
                         clear, which drops the TLPs held between the two
``discard_tracker_i``    At the DL_Up fall, TLPs of posted writes already answered
                         OKAY that had not been passed to the transmit queue
``discard_rx_buf_i``     Posted headers flushed from the receive buffers in
                         containment
``discard_bridge_i``     Posted TLPs in the bridge's decode and issue stages, not
                         yet issued, when containment blocks them
=======================  ==========================================================

The read data of ``DISCARD_COUNT`` is taken in the setup phase like every
read, and the counters are cleared in the same cycle, so the discards of that
cycle are the first of the new count.

7. State
========

The following table lists the state of the unit.

===========================  =================  =========================================
State                        Size               Reset
===========================  =================  =========================================
Configuration (``cfg_o``)    2,408 bits         documented reset values
Status, mask, severity       3 x 25 bits        0, 0, 0x1040760
Error counters               25 x 16 bits       0
Root status                  3 bits             0
Header log                   1 + 5 + 128 bits   valid and error reset, header data only
Containment                  state, counters    IDLE, 0
Discard counters             2 x 16 bits        0
VC discard counter           16 bits            0
===========================  =================  =========================================

8. Decisions and Limits
=======================

The following decisions were taken where the plan was silent.

- The error classes (correctable, uncorrectable, counted, message) are fixed in
  hardware. Only uncorrectable errors have a programmable severity.
- ``ERR_VC_DISABLE`` has a single source, link control, so that a busy
  disable counts once and triggers containment once. Assertions check that
  the counter adds at most one a cycle and never in two cycles running, and
  that a report comes only within two cycles of the write that cleared the
  enable.
- The reports of all units are summed per error before the counter add, so
  the counter path holds a small adder tree (at most four pulses and six
  counts of up to seven) ahead of the 16-bit saturating add. The inbound bridge still
  spreads its own coincident reports over later cycles, because it reports a
  single bit.
- The outbound tracker counts the TLPs that the last beat of a write owed
  OKAY would still have made by the rules of its segment search, applied to
  the whole remaining beat at once. The two must be changed together, and no
  assertion ties them.
- A discard count adds the TLPs that the source unit drops. Posted TLPs that
  containment drops between the data link and the posted header queue, if
  any, are not counted.

9. Verification
===============

The unit is tested at the top level with the rest of the block. The verification plan gives the tests. ``test_regs_design.ctm_release_meets_fatal_error`` times a release write to land in the cycle of a fatal error and checks ``contain_o`` against the containment model of ``frp_model.containment`` in every cycle. ``test_regs_design.discard_count_link_drop`` holds the LPHY transmit side not ready, loses LinkUp and checks the outbound discard count against the TLPs of the writes answered OKAY.

Cover points record each containment state entered (``cov_ctm_enter_drain``, ``cov_ctm_enter_release``, ``cov_ctm_enter_idle``), each error recorded (``g_cov_err[e].cov_err_recorded`` for e = 0 to 24) and each error reported more than once in one cycle (``g_cov_err[e].cov_err_several``). The Verilator coverage data merges the 25 instances of each per-error point into one, so the coverage summary cannot show which errors were recorded.

