=================
TLP checker
=================

1 Design
========

The TLP checker (``frp_tlp_check``) sits between the receive data link and
the receive buffers. It takes the receive beat with up to five starts and five
ends, decides for every ending TLP which queue it belongs to and whether it is
kept, dropped or answered with UR, and passes the beat on unchanged two cycles
later. Every ending TLP is checked by its own header-rule instance
(``frp_tlp_check_rules``), so five TLPs can end in one beat at full rate. The
ECRC is computed over the data as it streams by ``frp_tlp_check_ecrc``.

Every TLP is given the VC that the TC/VC map assigns to its TC
(``frp_tc_vc`` with ``cfg_i.vc``), on ``rx_chk_o.sop_vc`` at its start and
``rx_chk_o.eop_vc`` at its end. The receive buffers file it under that VC.

The checker keeps only header-level rules. Checks that need the request of a
completion (tag, requester ID, byte count, lower address, status) run in the
outbound tracker, and firewall checks run in the inbound bridge.

2 Pipeline
==========

The following table lists the pipeline stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Start decode of Fmt and Type into ``sop_queue``, DW count of each
       ending TLP from its start and end positions, header rules, ECRC terms
       of every DW moved to the end of the beat, segment masks, ECRC residue
       of each end position
   * - 2
     - ECRC segment sums against the residue, error precedence, ``eop_drop``
       and ``eop_ur``, error pulses and header log

The ECRC needs a second stage, so ``rx_chk_o`` is two cycles behind
``rx_tlp_i`` where the architecture specification (section 7) budgets one.
The inbound write path grows by one cycle for this.

3 State
=======

The checker holds little state, given in the following table.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - ``open_q``
     - 1
     - a TLP is open across the beat boundary
   * - ``count_q``
     - 11
     - DWs of the open TLP received so far, saturating
   * - ``state_q``
     - 32
     - ECRC register of the open TLP at the end of the last beat
   * - ``open_vc_q``
     - 1
     - VC of the open TLP, found at its start

All four return to reset on ``ctm_i.clear``.

4 Rules
=======

Each rule below is applied to the header in ``eop_hdr`` of an ending TLP.
One error is reported per TLP, in the order malformed, ECRC, unsupported
request, poisoned.

.. list-table::
   :header-rows: 1

   * - Check
     - Condition
     - Result
   * - Undefined Fmt and Type
     - any prefix (Fmt 1xx), or a Fmt and Type pair outside the PCI Express
       Base Specification, section 2.2.1
     - malformed, drop
   * - Length against payload
     - DWs from start to end differ from header size plus Length (for TLPs
       with data) plus one DW when TD is set
     - malformed, drop
   * - Payload size
     - Length above the ``CTRL.mps`` setting (32, 64 or 128 DW) on a TLP
       with data
     - malformed, drop
   * - Traffic class
     - TC not mapped by the TC/VC map (``frp_tc_mapped`` with ``cfg_i.vc``),
       or a message with TC other than 0
     - malformed, drop
   * - 4 KB boundary
     - memory request whose address and Length cross a 4 KB boundary
     - malformed, drop
   * - Byte enables
     - Length 1 with Last BE not 0, or Length above 1 with First or Last BE 0
       (memory, I/O and configuration requests)
     - malformed, drop
   * - I/O and configuration
     - Length not 1, or Attr not 0
     - malformed, drop
   * - ECRC
     - TD set and the ECRC does not match
     - ECRC error, drop
   * - Non-posted requests from below
     - MRdLk, I/O, configuration, AtomicOps, deferrable memory write
     - UR, queued header-only with ``eop_ur``
   * - Messages
     - routing by address, by ID or reserved (110 and 111), Vendor_Defined
       Type 0, a code that is not taken from below, or MsgD other than
       Vendor_Defined Type 1
     - UR, drop
   * - Vendor_Defined Type 1
     - message routed to the root, broadcast, local or gathered
     - drop without error
   * - Poisoned
     - EP set on a memory write or MsgD
     - poisoned, drop

A 4-DW header with an address below 4 GiB is accepted. Completions pass to the
tracker queue with EP and status untouched. The message codes taken from
below are LTR, PM_PME, PME_TO_Ack, the eight INTx codes, ERR_COR,
ERR_NONFATAL and ERR_FATAL.

Each rule instance asserts that the setting never holds a reserved code,
that a TLP with data above the setting is malformed for each of the three
settings, that one above 128 DW is malformed whatever the setting, and that
one within the setting that passes the other rules is not malformed. The
cover point ``cov_rules_over_setting_below_512`` records a TLP refused at a
setting of 128 or 256 bytes that 512 bytes would have passed.

4.1 VC of a TLP
---------------

The VC is found from the TC of the start DW and the map in the cycle the
start arrives. The end of a TLP is given the VC of its start, also when the
TLP spans beats, so its payload and its header are always filed under one
VC. An unmapped TC gives VC0, and such a TLP is dropped as Malformed. The map
can change only while VC1 is disabled, but ``VC_CTRL.vc1_en`` can be set
while a TLP is being received, and a TC present in both maps then moves to
VC1 between the start and the end. Such a TLP stays on VC0.

``vc1_tlp_seen_o`` is high for one cycle, the cycle after ``rx_tlp_i``,
when at least one TLP that ended in the beat with ``eop_ok`` has VC1. Link
control uses it as the FI2 event of VC1. It is raised for a TLP that the
rules then drop, because the TLP was still sent on VC1.

5 ECRC
======

The ECRC is the reflected CRC-32 of the link CRC (polynomial 0xEDB88320, seed
all ones, result inverted) over the header and data, with Type bit 0 and EP
counted as 1. It is sent low byte first in the DW after the payload, so a
good TLP leaves the register at the residue 0xDEBB20E3. The seed is applied by
complementing the first header DW.

Every DW is multiplied in stage 1 by the CRC matrix that moves it to the end
of the beat. In stage 2 a TLP is the XOR of its DWs under a mask, plus the
carried state of the TLP open at the beat start moved over one full beat. A
TLP ending at DW e is compared with the residue moved over 31 - e DWs, so no
inverse shift is needed. All matrices and the residue table are constants
computed at elaboration. The residue of each end is looked up in stage 1 and
registered, so the stage 2 compare starts from flops and the header log
path behind it stays short.

6 Errors
========

Errors are reported only for TLPs that the data link accepted (``eop_ok``)
and not while ``ctm_i.active`` is high. The following table lists the
outputs.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``err_o[ERR_MALFORMED]``
     - number of malformed TLPs that ended in the beat
   * - ``err_o[ERR_ECRC]``
     - number of TLPs with a bad ECRC that ended in the beat
   * - ``err_o[ERR_UR]``
     - number of unsupported requests that ended in the beat
   * - ``err_o[ERR_POISONED]``
     - number of poisoned posted requests that ended in the beat
   * - ``hdr_log_o``
     - the first TLP of the beat with an error, its error and header
   * - ``vc1_tlp_seen_o``
     - a TLP accepted by the data link ended on VC1 (section 4.1)

``err_o`` holds a count of up to five per error type (``err_cnt_t``), so
every TLP with an error counts, however many end in one beat.

7 Decisions
===========

The following choices were made where the architecture specification is
silent:

* The checker has two stages, so that the ECRC fits the clock.
* Posted MsgD other than Vendor_Defined Type 1 is answered UR and dropped.
* Only ``cfg_i.mps`` and ``cfg_i.vc`` are read. They are used directly in
  stage 1 without a register of their own, so a TLP ending in the cycle of a
  change is checked against the new value.
