==========================================
Root Port Register Map
==========================================

1. Register Port
================

The registers sit on an APB4 slave with a 12-bit byte address and 32-bit
registers at word-aligned offsets. Every access completes with ``pready``
high in its access phase, so there are no wait states. Read data is taken in
the setup phase and returned in the access phase. A write takes effect at the
end of its access phase.

Writes honour ``pstrb``. A byte lane whose strobe is low is left unchanged,
and a write with every strobe low changes nothing. ``pprot`` is ignored. An
access to an offset that no register occupies, or to an address that is not
word aligned, completes with ``pslverr`` high, returns zero on a read and
changes nothing. Writes to read-only registers and read-only fields are
ignored without an error, and reserved bits read as zero.

The following table defines the access types used below.

======  ===============================================================
Type    Behaviour
======  ===============================================================
RW      Read and write.
RO      Read only.
W1C     Reads the status. Writing 1 clears the bit, writing 0 has no
        effect. A new event in the same cycle as the clear wins.
WO      Write only. Writing 1 has the stated effect for one cycle. The
        field reads as 0.
RC      Read only. A write with the strobe of any byte of the field
        set clears the whole field, and a field whose strobes are all
        low is left unchanged. The events of the clearing cycle count
        from zero in ``ERR_COUNT`` and ``VC_DISCARD`` and are lost in
        ``CTM_COUNT``.
RRC     Read only, cleared by a read. A read returns the field and
        clears it. Events of the cycle in which the read data is taken
        (the setup phase) count from zero in the cleared field, so no
        event is lost or returned twice. Writes are ignored.
======  ===============================================================

All 64-bit values are split into a LO register holding bits [31:0] and a HI
register holding bits [63:32] at the next offset. The two halves are written
separately and take effect one at a time, so software must program a window
while no traffic uses it.

2. Summary
==========

The following table lists every register. Offsets not listed are unmapped.

=============  ======================  ===========  =====================================
Offset         Name                    Reset        Function
=============  ======================  ===========  =====================================
0x000          ``ID``                  0x00465250   Block identification
0x004          ``VERSION``             0x00010001   Register map version
0x010          ``CTRL``                0x0000221F   Modes, containment release, retrain
0x014          ``ROOT_ID``             0x00000000   Completer ID of this port
0x018          ``LINK_STATUS``         0x00000000   Data link and containment state
0x01C          ``CTM_COUNT``           0x00000000   Containment counters
0x020          ``ACK_LATENCY``         0x00000080   AckNak latency timer, cycles
0x024          ``REPLAY_TIMEOUT``      0x00000400   REPLAY_TIMER limit, cycles
0x028          ``FC_RESEND``           0x00000100   InitFC resend interval, cycles
0x02C          ``INIT_TIMEOUT``        0x00010000   DL_Init timeout, cycles
0x030          ``UPDFC_INTERVAL``      0x00001000   UpdateFC repeat interval, cycles
0x034          ``CPL_TIMEOUT``         0x00000400   Completion timeout, ticks
0x038          ``QUARANTINE``          0x00000004   Tag quarantine, ticks
0x03C          ``STARVE_LIMIT``        0x00000000   Posted starvation limit, ticks
0x040          ``MEM_BASE_LO``         0x00000000   Outbound memory window base
0x044          ``MEM_BASE_HI``         0x00000000
0x048          ``MEM_LIMIT_LO``        0xFFFFFFFF   Outbound memory window limit
0x04C          ``MEM_LIMIT_HI``        0x000000FF
0x050          ``MEM_OFFSET_LO``       0x00000000   Outbound memory address offset
0x054          ``MEM_OFFSET_HI``       0x00000000
0x058          ``IO_BASE_LO``          0x00000000   Outbound I/O window base
0x05C          ``IO_BASE_HI``          0x00000200
0x060          ``IO_LIMIT_LO``         0x0000FFFF   Outbound I/O window limit
0x064          ``IO_LIMIT_HI``         0x00000200
0x068          ``ECAM_BASE_LO``        0x00000000   ECAM window base
0x06C          ``ECAM_BASE_HI``        0x00000100
0x070          ``ECAM_BUS``            0x00000110   ECAM bus count, secondary bus
0x078          ``MSI_BASE_LO``         0xFEE00000   Inbound MSI window base
0x07C          ``MSI_BASE_HI``         0x00000000
0x080          ``MSI_LIMIT_LO``        0xFEEFFFFF   Inbound MSI window limit
0x084          ``MSI_LIMIT_HI``        0x00000000
0x088          ``DISCARD_COUNT``       0x00000000   TLPs discarded with the link or by
                                                    containment
0x090          ``VC_CTRL``             0x00000100   VC1 enable, TC/VC maps
0x094          ``VC_ARB``              0x00000000   VC arbitration weights
0x098          ``VC1_SHARE``           0x00400020   Tracker entries and R beats kept for
                                                    VC1
0x09C          ``VC_STATUS``           0x00000010   VC1 negotiation state
0x0A0          ``VC_DISCARD``          0x00000000   Flow control DLLPs discarded for a VC
                                                    that is not in use
0x100          ``ERR_STATUS``          0x00000000   Error status, one bit per error
0x104          ``ERR_MASK``            0x00000000   Error mask
0x108          ``ERR_SEVERITY``        0x01040760   Severity of uncorrectable errors
0x10C          ``ROOT_STATUS``         0x00000000   Error messages received
0x110          ``HDR_LOG_CTRL``        0x00000000   First-error header log state
0x114          ``PME_STATUS``          0x00000000   PME status
0x118          ``INTX_STATUS``         0x00000000   INTx levels
0x120 + 4*k    ``HDR_LOG_DW<k>``       0x00000000   Logged header DW k (k = 0 to 3)
0x180 + 4*e    ``ERR_COUNT<e>``        0x00000000   Counter of error e (e = 0 to 24)
0x200 + 32*n   ``FW<n>_BASE_LO``       see 7        Firewall window n base (n = 0 to 15)
0x204 + 32*n   ``FW<n>_BASE_HI``       see 7
0x208 + 32*n   ``FW<n>_LIMIT_LO``      see 7        Firewall window n limit
0x20C + 32*n   ``FW<n>_LIMIT_HI``      see 7
0x210 + 32*n   ``FW<n>_CTRL``          see 7        Firewall window n enables
=============  ======================  ===========  =====================================

The reset values give a working port with no programming.

3. Identification, Control and Status
=====================================

3.1 ID (0x000)
--------------

The ID register holds the ASCII string ``FRP`` as a constant.

=======  ======  ======  ===========  ================================
Bits     Field   Type    Reset        Meaning
=======  ======  ======  ===========  ================================
31:0     id      RO      0x00465250   Block identifier
=======  ======  ======  ===========  ================================

3.2 VERSION (0x004)
-------------------

The version register identifies this register map, version 1.1.

=======  ======  ======  ======  ================================
Bits     Field   Type    Reset   Meaning
=======  ======  ======  ======  ================================
31:16    major   RO      0x0001  Incremented on an incompatible change
15:0     minor   RO      0x0001  Incremented on a compatible addition
=======  ======  ======  ======  ================================

3.3 CTRL (0x010)
----------------

The control register holds the operating modes and two command bits.

=======  ==================  ======  ======  ==============================================
Bits     Field               Type    Reset   Meaning
=======  ==================  ======  ======  ==============================================
0        tag10_en            RW      1       Outbound requests use 10-bit tags
1        ro_en               RW      1       Relaxed Ordering is honoured
2        ido_en              RW      1       ID-Based Ordering is honoured
3        cfg_ur_ones         RW      1       A configuration read completed with UR,
                                             a reserved status or CRS returns all
                                             ones with OKAY
4        auto_restart        RW      1       Containment ends by itself once drained
5        fatal_msg_contain   RW      0       A received ERR_FATAL message starts
                                             containment
10:8     mrrs                RW      2       Max_Read_Request_Size code for outbound
                                             reads (0 = 128 B to 5 = 4096 B, 6 and 7
                                             reserved)
14:12    mps                 RW      2       Max_Payload_Size code (0 = 128 B, 1 =
                                             256 B, 2 = 512 B). A write of a reserved
                                             code (3 to 7) leaves the field unchanged
16       release             WO      0       Ends a containment that is waiting for
                                             release
17       retrain             WO      0       Requests link retraining (see note)
=======  ==================  ======  ======  ==============================================

A write of ``release`` during a containment ends it once the drain is
complete, and a write outside a containment is ignored. The containment
sequencer reads ``auto_restart`` when the drain completes, so clearing it
during a containment holds that containment at the release step.

A release reaches the containment sequencer in the cycle after the access
phase of its write. An error reported to the register block reaches the
sequencer in the cycle in which it is reported, and ``err_fatal_o`` follows
two cycles later. If a containment trigger arrives in the same cycle as a
release, the trigger wins. Containment goes on, the trigger is counted in
``CTM_COUNT.retriggered``, and the release is void together with any release
written earlier in that containment. The containment then ends only on a
later release, whatever the value of ``auto_restart``.

``mps`` sets the largest payload of a TLP in both directions. Outbound
write TLPs and the completions formed for the partner's reads carry at most
this size, or less when the partner's initial data credits of that kind
cannot hold it (Interface Specification, section 4.2). A received TLP with
data whose Length is above it is Malformed. Software must change ``mps``
only while no TLP is in flight in either direction, for example before the
link comes up or while containment holds. The field holds the new value
from the cycle after the access phase of its write, and a TLP formed or
checked in the cycles around a change may follow either value. An outbound
write takes the limit once, when its address is decoded (Interface
Specification, section 5.2), and a received read takes it once, when its
header is decoded before its AR is raised on the AXI master (section 6.2),
so all TLPs of one request use one value.

A write of ``retrain`` pulses ``lphy_retrain_o`` while the link is in
DL_Active, and is ignored in every other state.

3.4 ROOT_ID (0x014)
-------------------

The root ID is the Completer ID placed in completions sent by this port.

=======  ========  ======  ======  ==============================================
Bits     Field     Type    Reset   Meaning
=======  ========  ======  ======  ==============================================
15:0     root_id   RW      0x0000  Bus, device and function number of this port
=======  ========  ======  ======  ==============================================

3.5 LINK_STATUS (0x018)
-----------------------

The link status register reflects the data link state and the containment
sequencer.

=======  ==========  ======  ======  ==============================================
Bits     Field       Type    Reset   Meaning
=======  ==========  ======  ======  ==============================================
1:0      dl_state    RO      0       0 DL_Inactive, 1 DL_Init in FC_INIT1,
                                     2 DL_Init in FC_INIT2, 3 DL_Active
2        dl_up       RO      0       DL_Up
3        link_idle   RO      0       LinkUp has been sampled low
4        ctm_active  RO      0       Containment is active
5        ctm_wait    RO      0       Containment has drained and waits for
                                     ``CTRL.release``
=======  ==========  ======  ======  ==============================================

3.6 CTM_COUNT (0x01C)
---------------------

The containment counters saturate at 0xFFFF.

=======  ===========  ======  ======  ==============================================
Bits     Field        Type    Reset   Meaning
=======  ===========  ======  ======  ==============================================
15:0     entered      RC      0       Containments started
31:16    retriggered  RC      0       Triggers that arrived while a containment was
                                      already active and were counted only
=======  ===========  ======  ======  ==============================================

3.7 DISCARD_COUNT (0x088)
-------------------------

The discard counters count TLPs that the block removes without passing them
on. Both fields saturate at 0xFFFF, and several discards in one cycle all
count. A read returns both fields and clears both.

=======  ===========  ======  ======  ==============================================
Bits     Field        Type    Reset   Meaning
=======  ===========  ======  ======  ==============================================
15:0     outbound     RRC     0       Outbound TLPs discarded with the link
31:16    inbound      RRC     0       Inbound posted TLPs discarded by containment
                                      before they were issued on the AXI master
=======  ===========  ======  ======  ==============================================

The outbound field adds one for each TLP of the following kinds:

- a TLP still in the transmit queues when DL_Up falls or containment flushes
  them, memory requests, completions and I/O and configuration requests alike;
- a TLP in the replay buffer, sent or not, or on its way from the transmit
  queues to the replay buffer, when containment discards them;
- a TLP of a posted memory write that is answered OKAY under the DL_Up fall
  rule of the interface specification (section 5.3) and that had not yet been
  passed to the transmit queues when DL_Up fell.

The inbound field adds one for each posted TLP (memory writes, MSIs and
messages) that was received and accepted by the data link but not yet issued
when containment started, and that containment discards. A write already
issued on the AXI master completes and is not counted.

4. Timers
=========

Every timer register holds an unsigned count in the low bits and reads zero
above its width. Data link timers count clock cycles. Transaction timers count
ticks of 1,024 cycles. The following table gives the width and the unit of
each field.

======  ==================  =======  ===========  ======  ===================================
Offset  Register            Bits     Reset        Unit    Meaning
======  ==================  =======  ===========  ======  ===================================
0x020   ``ACK_LATENCY``     15:0     128          cycle   Longest wait before an owed Ack
0x024   ``REPLAY_TIMEOUT``  15:0     1,024        cycle   REPLAY_TIMER expiry
0x028   ``FC_RESEND``       15:0     256          cycle   Gap between InitFC sets. 0 sends
                                                          the sets back to back
0x02C   ``INIT_TIMEOUT``    23:0     65,536       cycle   DL_Init time before a retrain
                                                          request, and again before a
                                                          link-disable. A load of 0 never
                                                          expires
0x030   ``UPDFC_INTERVAL``  15:0     4,096        cycle   Longest gap between UpdateFCs
                                                          (0 = 65,536)
0x034   ``CPL_TIMEOUT``     15:0     1,024        tick    Completion timeout (0 = off)
0x038   ``QUARANTINE``      15:0     4            tick    Time before a tag index is reused
0x03C   ``STARVE_LIMIT``    23:0     0            tick    Posted TLP credit wait that counts
                                                          as starvation (0 = off)
======  ==================  =======  ===========  ======  ===================================

All timer fields are RW.

A ``CPL_TIMEOUT`` of 0 turns the completion timeout off. An outbound request
then waits for its completions until they arrive or containment answers it
with SLVERR. A request times out when the ticks since its acceptance reach the
current value, so a write also applies to waiting requests, those taken while
it was 0 included.

``INIT_TIMEOUT`` starts when the link enters DL_Init. Its first expiry
requests a retrain and starts the timeout again, and a second expiry before
the link leaves DL_Init raises link-disable (Interface Specification, section
3.3). The timeout keeps running while the link retrains, so it must be set
longer than the longest retrain of the LPHY. A load of 0 gives a timeout that
never expires, and a later write of 0 does not affect a count already running.
A write that lands at a load edge first applies at the next load.
Each expiry sets the INIT_TO status bit and adds one to its counter. A DL_Init
that the retrain saves therefore counts one event, and one that ends in
link-disable counts two. No register field shows the escalation step, and
``LINK_STATUS.dl_state`` shows whether the link is still in DL_Init after a
first expiry.

``UPDFC_INTERVAL`` bounds the gap between two UpdateFCs of one type (P or NP)
at the LPHY transmit interface while DL_Up is high, no TLP is sent or
received and the LPHY is ready in every cycle. The transmit data link appends one DLLP to a beat per cycle, and
UpdateFC-P and UpdateFC-NP share it, so one type can repeat at most every
second cycle. The longest gap is therefore the larger of ``UPDFC_INTERVAL``
and 2 cycles, and a value of 1 acts as 2. A value of 0 is taken as 65,536
cycles, the longest interval, so the timed UpdateFCs never stop. Under traffic the
gap is at most ``UPDFC_INTERVAL`` + 145 cycles in which the LPHY is ready
(Interface Specification, section 4.4).

5. Address Windows
==================

Every window register of the following table is RW over all 32 bits, but
for bits [11:0] of ``MEM_OFFSET``, which read as zero because the offset is
applied in whole 4 KiB pages. A window is inclusive of its base and of its
limit byte.

======  =================  ======================  ==============================================
Offset  Register           Reset (64-bit value)    Meaning
======  =================  ======================  ==============================================
0x040   ``MEM_BASE``       0x0000_0000_0000_0000   First AXI slave address sent as memory TLPs
0x048   ``MEM_LIMIT``      0x0000_00FF_FFFF_FFFF   Last AXI slave address sent as memory TLPs
0x050   ``MEM_OFFSET``     0x0000_0000_0000_0000   Added to the AXI address to form the PCI
                                                   address
0x058   ``IO_BASE``        0x0000_0200_0000_0000   First AXI slave address sent as I/O TLPs
0x060   ``IO_LIMIT``       0x0000_0200_0000_FFFF   Last AXI slave address sent as I/O TLPs
0x068   ``ECAM_BASE``      0x0000_0100_0000_0000   Base of the ECAM window
0x078   ``MSI_BASE``       0x0000_0000_FEE0_0000   First inbound address treated as an MSI
0x080   ``MSI_LIMIT``      0x0000_0000_FEEF_FFFF   Last inbound address treated as an MSI
======  =================  ======================  ==============================================

The ECAM bus register sizes the ECAM window at 1 MiB per bus.

=======  ==============  ======  ======  ==============================================
Bits     Field           Type    Reset   Meaning
=======  ==============  ======  ======  ==============================================
7:0      ecam_buses      RW      16      Number of buses in the ECAM window.
                                         0 gives no ECAM window
15:8     secondary_bus   RW      1       Bus number directly below this port. Bus
                                         numbers above it are sent as Type 1.
=======  ==============  ======  ======  ==============================================

An inbound memory write whose start address lies within the MSI window is
issued only after every posted TLP received before it has retired.

6. Errors
=========

6.1 Error Numbers and Classes
-----------------------------

Every error has a number e, which is its bit in ``ERR_STATUS``,
``ERR_MASK`` and ``ERR_SEVERITY`` and the index of its ``ERR_COUNT``
register. The class of each error is fixed. Correctable errors raise
``err_cor_o``. Uncorrectable errors raise ``err_nonfatal_o`` or
``err_fatal_o`` according to their severity, and a fatal one starts
containment. Counted errors set their status bit and count but signal
nothing. The three message errors record an error message received from
below and raise the output of the message's own severity.

The following table lists the errors.

====  ==================  =============  ==========  =============================================
e     Name                Class          Severity    Event
====  ==================  =============  ==========  =============================================
0     BAD_TLP             correctable    --          Bad LCRC, receive error on a TLP or sequence
                                                     gap
1     BAD_DLLP            correctable    --          Bad DLLP CRC or receive error on a DLLP
2     REPLAY_TO           correctable    --          REPLAY_TIMER expiry
3     REPLAY_ROLL         correctable    --          REPLAY_NUM rollover
4     DUP_TLP             counted        --          Duplicate TLP dropped
5     DLPE                uncorrectable  fatal       Ack or Nak for an unsent sequence number
6     SURPRISE            uncorrectable  fatal       LinkUp lost in DL_Active
7     INIT_TO             counted        --          DL_Init timeout expiry, the first and
                                                     the second of a DL_Init
8     RX_OVERFLOW         uncorrectable  fatal       TLP beyond the advertised credits
9     FCPE                uncorrectable  fatal       Flow control protocol error
10    MALFORMED           uncorrectable  fatal       Malformed TLP
11    ECRC                uncorrectable  non-fatal   ECRC error
12    POISONED            uncorrectable  non-fatal   Poisoned TLP received
13    UR                  uncorrectable  non-fatal   Unsupported request, firewall miss included
14    UNEXP_CPL           uncorrectable  non-fatal   Unexpected completion
15    CPL_TIMEOUT         uncorrectable  non-fatal   Completion timeout
16    CPL_UR_CA           counted        --          Completion received with UR, CA or a
                                                     reserved status, or with CRS for a
                                                     memory or I/O request
17    AXI_M               uncorrectable  non-fatal   SLVERR or DECERR on the AXI master
18    STARVE              uncorrectable  fatal       Posted TLP held past ``STARVE_LIMIT``
19    MSG_COR             message        --          ERR_COR message received
20    MSG_NONFATAL        message        --          ERR_NONFATAL message received
21    MSG_FATAL           message        --          ERR_FATAL message received
22    NULLIFIED           counted        --          Nullified TLP received
23    VC_UNMAPPED         uncorrectable  non-fatal   AXI slave memory request whose TC is
                                                     unmapped or maps to VC1 before VC1 is
                                                     negotiated
24    VC_DISABLE          uncorrectable  fatal       ``VC_CTRL.vc1_en`` cleared while VC1 is
                                                     not idle
====  ==================  =============  ==========  =============================================

The output levels are formed from the status and mask registers as follows.

==================  =====================================================================
Output              Asserted while any unmasked status bit of these errors is set
==================  =====================================================================
``err_cor_o``       correctable errors, MSG_COR
``err_nonfatal_o``  uncorrectable errors with severity 0, MSG_NONFATAL
``err_fatal_o``     uncorrectable errors with severity 1, MSG_FATAL
``contain_o``       none (it follows ``LINK_STATUS.ctm_active``)
==================  =====================================================================

6.2 ERR_STATUS (0x100), ERR_MASK (0x104) and ERR_SEVERITY (0x108)
-----------------------------------------------------------------

The three registers have one bit per error at bit e. The following table
gives their fields.

=========  =================  ======  ============  ===============================================
Register   Bits               Type    Reset         Meaning
=========  =================  ======  ============  ===============================================
STATUS     24:0               W1C     0             The error has occurred since the bit was cleared
MASK       24:0               RW      0             The error sets status and counts but neither
                                                    signals nor starts containment
SEVERITY   5, 6, 8 to 15,     RW      0x01040760    1 = fatal, 0 = non-fatal
           17, 18, 23, 24
SEVERITY   other bits         RO      0             Class has no severity
=========  =================  ======  ============  ===============================================

Containment starts on the first of these events:

- an unmasked uncorrectable error whose severity bit is 1;
- SURPRISE, whatever its mask and severity;
- an unmasked MSG_FATAL while ``CTRL.fatal_msg_contain`` is set.

6.3 ERR_COUNT (0x180 + 4*e)
---------------------------

Each error has a 16-bit counter that adds every event of its error and
saturates at 0xFFFF. Several events in one cycle all count: up to four bad,
nullified or duplicate TLPs or four bad DLLPs ending in one receive beat, up
to five malformed, ECRC, poisoned or unsupported TLPs checked in one beat, and
the same error reported by two parts of the block in one cycle. Masked errors
are counted too. A write to the counter clears it, and events of the same
cycle are counted from zero. The status bit is set once for any number of
events in a cycle.

=======  ======  ======  ======  ==============================================
Bits     Field   Type    Reset   Meaning
=======  ======  ======  ======  ==============================================
15:0     count   RC      0       Number of events of error e
=======  ======  ======  ======  ==============================================

6.4 First-Error Header Log (0x110, 0x120 to 0x12C)
--------------------------------------------------

The header log captures the header of the first TLP that caused a logged
error and then holds it until software re-arms it. The logged errors are
MALFORMED, ECRC, POISONED, UR and UNEXP_CPL. A completion that raises
CPL_UR_CA (UR, CA, CRS for a memory or I/O request, or a reserved status)
does not load the log, because the completer has reported the error of its
request. When several units log in the same cycle, the TLP checker wins over
the outbound tracker and the tracker over the inbound bridge.

=======  ======  ======  ======  ==============================================
Bits     Field   Type    Reset   Meaning
=======  ======  ======  ======  ==============================================
0        valid   W1C     0       A header is held. Clearing it re-arms the log.
12:8     error   RO      0       Error number e of the logged header
=======  ======  ======  ======  ==============================================

``HDR_LOG_DW0`` to ``HDR_LOG_DW3`` hold header DWs 0 to 3 in the byte order
of the PCI Express Base Specification header diagrams, with header byte 0 in
bits [31:24]. A 3-DW header reads zero in ``HDR_LOG_DW3``. The DW registers
are RO. They and the error field keep their value after ``valid`` is cleared
until the next capture.

6.5 ROOT_STATUS (0x10C)
-----------------------

Root status records error messages received from below. Its bits are set
whether or not the matching message error is masked.

=======  ===============  ======  ======  ==============================================
Bits     Field            Type    Reset   Meaning
=======  ===============  ======  ======  ==============================================
0        cor_rcvd         W1C     0       ERR_COR received
1        nonfatal_rcvd    W1C     0       ERR_NONFATAL received
2        fatal_rcvd       W1C     0       ERR_FATAL received
=======  ===============  ======  ======  ==============================================

6.6 PME_STATUS (0x114) and INTX_STATUS (0x118)
----------------------------------------------

PME status and the INTx levels come from the message unit.

=============  =======  ======  ======  ======  ==============================================
Register       Bits     Field   Type    Reset   Meaning
=============  =======  ======  ======  ======  ==============================================
PME_STATUS     0        pme     W1C     0       A PM_PME message is pending (``pme_o``)
INTX_STATUS    3:0      intx    RO      0       INTA to INTD levels, INTA in bit 0
=============  =======  ======  ======  ======  ==============================================

Writing 1 to ``PME_STATUS.pme`` sends a one-cycle clear to the message
unit, which then drops ``pme_o`` and the bit.

7. Inbound Firewall
===================

Sixteen windows, n = 0 to 15, are placed at 0x200 + 32*n. An inbound memory
request is allowed only if every byte it touches lies in one enabled window
that permits its direction. Base and limit have a granularity of 4 KiB, and
the limit is inclusive of its whole 4 KiB page.

The following table gives the registers of window n.

=======  =================  ======  =====================  ======================  ===================================
Offset   Register           Bits    Type                   Reset, window 0         Reset, windows 1 to 15
=======  =================  ======  =====================  ======================  ===================================
+0x00    ``FWn_BASE_LO``    31:12   RW (11:0 RO, 0x000)    0x00000000              0x00000000
+0x04    ``FWn_BASE_HI``    31:0    RW                     0x00000000              0x00000000
+0x08    ``FWn_LIMIT_LO``   31:12   RW (11:0 RO, 0xFFF)    0xFFFFFFFF              0x00000FFF
+0x0C    ``FWn_LIMIT_HI``   31:0    RW                     0xFFFFFFFF              0x00000000
+0x10    ``FWn_CTRL``       2:0     RW                     0x00000007              0x00000000
=======  =================  ======  =====================  ======================  ===================================

The control register of each window holds three enables.

=======  ==========  ======  ==============================================
Bits     Field       Type    Meaning
=======  ==========  ======  ==============================================
0        enable      RW      The window is in use
1        read_en     RW      Memory reads may hit the window
2        write_en    RW      Memory writes, MSI writes included, may hit
                             the window
=======  ==========  ======  ==============================================

A write that misses is dropped and reported as UR with its header logged.
A read that misses is answered with a UR completion and reported the same
way. Offsets +0x14 to +0x1C of each window are unmapped.

8. Virtual Channels
===================

The block has two virtual channels. VC0 is always in use. VC1 is in use
while ``VC_CTRL.vc1_en`` is set, and it then negotiates its own credits
with the partner once VC0 is in DL_Active (interface specification, section
12). Each TLP carries a traffic class (TC), and the two maps of ``VC_CTRL``
assign it to a VC. TC t belongs to VC1 when ``vc1_en`` is set and bit t of
``tc_map_vc1`` is set, else to VC0 when bit t of ``tc_map_vc0`` is set, and
is unmapped otherwise. TC0 always belongs to VC0. At reset both maps hold
TC0 only, so the block behaves as a single-channel port until software
changes them.

8.1 VC_CTRL (0x090)
-------------------

The VC control register holds the VC1 enable and the two TC/VC maps.

=======  ===========  ======  ======  ==============================================
Bits     Field        Type    Reset   Meaning
=======  ===========  ======  ======  ==============================================
0        vc1_en       RW      0       VC1 is in use
8        tc_map_vc0   RO      1       TC0 belongs to VC0
15:9     tc_map_vc0   RW      0       TC1 to TC7 that belong to VC0
16       tc_map_vc1   RO      0       TC0 never belongs to VC1
23:17    tc_map_vc1   RW      0       TC1 to TC7 that belong to VC1
=======  ===========  ======  ======  ==============================================

The maps can change only while VC1 is disabled. A write that is accepted
while ``vc1_en`` is set and would change either map completes with
``pslverr`` high and changes no field, ``vc1_en`` included. Software
therefore writes the maps and then sets ``vc1_en``, or does both in one
write. A map written while VC1 is disabled applies to every TLP accepted
after the write.

Clearing ``vc1_en`` while VC1 is idle takes VC1 out of use at once. VC1 is
idle when no VC1 TLP is queued for transmission or unacknowledged, no VC1
request is outstanding in the tracker, and nothing received on VC1 is held
in the receive buffers or the inbound bridge. Its credit state is cleared,
``VC_STATUS`` returns to zero and its TCs become unmapped. Clearing
``vc1_en`` while VC1 is not idle is the VC_DISABLE error, which is fatal by
default and starts containment. The bit stays clear after the restart.

8.2 VC_ARB (0x094)
------------------

The arbitration register gives the weight of each VC in the transmit
arbiter and in the inbound bridge's AXI issue, as TLPs per round minus one.

=======  =============  ======  ======  ==============================================
Bits     Field          Type    Reset   Meaning
=======  =============  ======  ======  ==============================================
5:0      vc0_weight     RW      0       VC0 takes ``vc0_weight`` + 1 TLPs per round
21:16    vc1_weight     RW      0       VC1 takes ``vc1_weight`` + 1 TLPs per round
=======  =============  ======  ======  ==============================================

A weight change takes effect from the next turn of its VC.

8.3 VC1_SHARE (0x098)
---------------------

The share register gives the tracker entries and the owed R beats that are
kept for VC1 while ``vc1_en`` is set. VC0 requests are then admitted only
within the rest, and VC1 requests within the whole (interface
specification, section 12.6). With VC1 disabled the shares have no effect.

=======  =============  ======  ======  ==============================================
Bits     Field          Type    Reset   Meaning
=======  =============  ======  ======  ==============================================
8:0      entries        RW      32      Tracker entries kept for VC1, 0 to 256
24:16    beats          RW      64      Owed R beats kept for VC1, 0 to 448
=======  =============  ======  ======  ==============================================

A value above 256 acts as 256 and a value above 448 as 448. A change
applies to the next request admitted.

8.4 VC_STATUS (0x09C)
---------------------

The VC status register gives the state of VC1 flow control.

=======  =============  ======  ======  ==============================================
Bits     Field          Type    Reset   Meaning
=======  =============  ======  ======  ==============================================
0        vc1_ready      RO      0       VC1 has completed FC_INIT2 and may transmit
1        vc1_pending    RO      0       Negotiation Pending: ``vc1_en`` is set and
                                        VC1 has not completed FC_INIT2
3:2      vc1_state      RO      0       0 not in use, 1 FC_INIT1, 2 FC_INIT2,
                                        3 negotiated
4        vc1_idle       RO      1       VC1 is idle (section 8.1)
=======  =============  ======  ======  ==============================================

8.5 VC_DISCARD (0x0A0)
----------------------

The VC discard counter counts received flow control DLLPs (InitFC1, InitFC2
and UpdateFC) with a good CRC whose VC ID is 2 to 7, or is 1 while
``vc1_en`` is clear. Such a DLLP is discarded without any other effect and
raises no error. Several discards in one receive beat all count, and the
counter saturates at 0xFFFF.

=======  ======  ======  ======  ==============================================
Bits     Field   Type    Reset   Meaning
=======  ======  ======  ======  ==============================================
15:0     count   RC      0       Flow control DLLPs discarded
=======  ======  ======  ======  ==============================================
