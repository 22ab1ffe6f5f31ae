==============================
Inbound Bridge (``ib_bridge``)
==============================

1. Design
=========

The inbound bridge carries TLPs received from the link onto the 1024-bit AXI4
master. Posted memory writes become write bursts, memory reads become read
bursts, and the read data is formed into completions for the transmit
queues. A 16-window firewall decides which requests may reach the fabric.
Messages are passed to the message unit in posted order, and the bridge
keeps the count of retired posted TLPs that orders reads and outbound
completions behind earlier writes (architecture specification, section 3.5).

Each virtual channel has its own posted path, non-posted path and
completion former, fed by its own receive queues. The two VCs are separate
ordering domains, and they meet only at the AXI address channels, the W
channel, the shared limits of 128 writes and 128 reads outstanding, and the
completion output to the transmit queues (section 4). With VC1 disabled its
paths stay empty and the VC0 paths behave and time exactly as in the
single-channel bridge. The following table lists the modules.

===========================  ==========================================================
Module                       Function
===========================  ==========================================================
``frp_ib_bridge``            Top, one set of the modules below per VC, AXI address and
                             response routing, completion merge, error merge, drain
``frp_ib_bridge_wr``         Posted header pipeline, firewall, AW register, B,
                             retired count, messages
``frp_ib_bridge_wdata``      Payload rotation to the address lane, write strobes, W,
                             shared by both VCs
``frp_ib_bridge_rd``         Non-posted header pipeline, firewall, ordering, AR
                             register
``frp_ib_bridge_descq``      RAM FIFO of non-posted descriptors, 128 entries
``frp_ib_bridge_cpl``        R beat buffer, completion splitting and headers
``frp_ib_bridge_arb``        Weighted round robin between the VCs for AW and for AR
``frp_ib_bridge_pkg``        Descriptors, header helpers, firewall compare
===========================  ==========================================================

Every transaction uses 128-byte beats (AxSIZE 7) in INCR bursts, AxCACHE
0b0010 (normal, non-cacheable, non-bufferable) and AxPROT 0b010. VC0 traffic
uses AWID 0 and ARID 0, VC1 traffic AWID 1 and ARID 1, and ``m_axi_awuser``
and ``m_axi_aruser`` carry the TC of the TLP. The non-bufferable attribute is
chosen so that a B response means the write has reached its target, which
the MSI fence relies on. One ID per VC returns the read data of each VC in
request order, so no reorder buffer is needed.

The following table lists the ports that are per VC or new with VC1. Every
other port is as in the Interface Specification.

=====================  =========  ==========================================  =============================
Port                   Direction  Type                                        Meaning
=====================  =========  ==========================================  =============================
``tx_mps_i``           in         ``mps_e [VCS]``                             Completion payload limit of
                                                                              each VC
``pq_*``, ``npq_*``    in/out     ``[VCS]`` valid, ready, ``rx_req_t``        Posted and non-posted queues
``pqd_*``              in/out     ``[VCS]`` valid, ready, ``payload_beat_t``  Posted payload queues
``ib_cpl_ready_i``     in         ``[VCS]``                                   Completion queue ready of
                                                                              each VC
``ib_cpl_o``           out        ``tx_req_t``                                ``vc`` names the request's VC
``p_retired_o``        out        ``[VCS][STAMP_W]``                          Retired posted count of each
                                                                              VC
``m_axi_awuser``,      out        3 bits                                      TC of the TLP
``m_axi_aruser``
``vc1_idle_o``         out        1 bit                                       Nothing of VC1 in the bridge
=====================  =========  ==========================================  =============================

2. Posted Path
==============

2.1 Pipeline
------------

A posted header passes through two stages before the AW register. The
following table gives the stages from the cycle in which ``pq_valid_i`` is
seen with ``pq_ready_o`` high.

=====  ===============  ============================================================
Cycle  Stage            Work
=====  ===============  ============================================================
0      A                Header registered from the posted queue
1      A to B           Decode, address and length, 4 KiB check, firewall, MSI
                        window compare, burst length, write descriptor
2      B                Issue decision, AW register loaded, descriptor pushed
3      AW               ``m_axi_awvalid`` high
=====  ===============  ============================================================

``pq_ready_o`` is formed from registered state only, so no AXI ready reaches
the receive buffers combinationally. A header is taken in every cycle in which
either stage is empty, which is two headers in three cycles while the AXI side
keeps up. A 256-byte write occupies the W channel for two or three beats, so
the header rate is not the limit.

2.2 Write Data
--------------

Each posted TLP with a payload pushes a descriptor into a four-entry queue,
whether its payload is written or discarded. The data engine rotates the
payload-aligned input so that payload DW 0 lands in the beat lane of the
start address (``addr[6:2]``). Output beat k is made of input beat k and the
tail of input beat k-1, and the last output beat can need no new input beat.
Strobes are 0xF for every DW of the TLP except the first and last, which take
the first and last byte enables, and a one-DW write takes its first byte
enables only. Data bytes with a clear strobe are driven as zero. W beats pass
through a two-entry FIFO so that ``m_axi_wready`` does not reach
``pqd_ready_o`` combinationally.

A legal TLP never crosses a 4 KiB boundary and carries at most 512 bytes, so
every write is a single burst of at most five beats. A posted TLP that does
cross a page reaches the bridge only if the checker missed it, and it is then
treated as a firewall miss.

The descriptor queue and the W channel are shared by both VCs. A descriptor
carries the VC of its TLP, and the data engine reads the payload from that
VC's payload queue, so the W beats follow the AW order across both VCs.

2.3 Decisions
-------------

The following table gives the outcome of each posted TLP in stage B.

=========================================  ============  ================================
Posted TLP                                 Outcome       Waits for
=========================================  ============  ================================
Memory write, firewall hit, not MSI        AW and W      AW register, descriptor space,
                                                         fewer than 128 writes
                                                         outstanding in both VCs, the
                                                         VC arbiter's grant
Memory write, firewall hit, in MSI window  AW and W      as above, and no write of its
                                                         VC outstanding
Msg or MsgD                                ``msg_o``     no write of VC0 outstanding
Poisoned, or queued with ``ur`` set        dropped       descriptor space and grant if it
                                                         has a payload
Firewall miss, page crossing, other type   dropped, UR   as above
=========================================  ============  ================================

A write is outstanding from the cycle its AW is loaded until its B response.
Messages are TC0, so they only ever arrive on VC0. The MSI window is tested on the address of the first DW. The firewall and
MSI windows are read from a registered copy of ``cfg_i`` inside the bridge,
so a register write takes effect one cycle after it reaches ``cfg_i``.

2.4 Retirement
--------------

Posted TLPs of each VC are numbered in arrival order. The number of every
write is pushed into the VC's 128-entry FIFO when its AW is loaded and popped
by its B response, which arrives in AW order because every write of the VC
has the VC's ID. The retired count is
the number at the head of that FIFO, or the number of posted TLPs issued when
the FIFO is empty. A dropped TLP or a message that follows an unfinished write
therefore never advances ``p_retired_o`` past that write, and retirement is in
arrival order without a done list to scan. ``p_retired_o`` is registered and
lags the B response by one cycle.

Drops and messages do not wait for B responses, so without a bound the issue
count could run a whole stamp range ahead of a write still owed its B, and the
stamp compare of the read path would wrap. Stage B therefore issues no posted
TLP while ``P_BEHIND_MAX`` (a quarter of the stamp range, 1,024) or more
posted TLPs have been issued behind the retired count. With the 64 posted
headers that can be queued and the two in the stages, at most 1,090 posted
TLPs are received and not retired. The stall only acts when a B response is
held for 1,024 posted TLPs, so the write latency and throughput are
unchanged.

3. Non-Posted Path
==================

3.1 Pipeline and Ordering
-------------------------

Non-posted headers pass through the same two stages as posted headers. Stage
A decodes the request, checks the firewall for reads and plans the first
completion. Stage B holds a memory read until it is ordered and the AR
register is free. Every other request goes straight into the descriptor
queue. Requests leave stage B in arrival order, so a read held by the
ordering rule also holds the requests behind it.

A request is ordered once ``p_retired_o`` has reached its stamp, which is the
count of posted TLPs received before it. The compare is a signed 12-bit
difference and is exact only while the retired count lies within 2,048 of
the stamp. It is therefore made in every cycle in both stages, from the cycle
after the header is taken, and a request that is found ordered keeps an
ordered flag until it leaves stage B. A request that is not yet ordered owes
at least one posted TLP, so its stamp is at most 1,090 ahead of the retired
count. The retired count moves by at most 1,024 in a cycle and never passes
the received count, so the first compare that finds it ordered sees a gap
well below 2,048. The receive buffers hand over a stamp no more than 1,280
behind their posted count, however long the request waited in their queue
(Receive Buffers, section 5.1), so the first compare of a request that
arrives ordered is also exact. A read then issues once every posted TLP
received before it has retired, however many posted TLPs pass it while it
waits, for example while ``m_axi_arready`` is held low.

A read waits only for the posted TLPs of its own VC. A VC1 read therefore
passes VC0 writes whose B responses the fabric holds, and a VC0 read still
waits for them.

Each request, read or not, takes one descriptor in its VC's 128-entry FIFO,
held in a one-read one-write RAM with a two-entry output buffer. The two
FIFOs together hold at most 128 descriptors, which bounds the reads in flight
at 128 for both VCs. When one place is left and both VCs have a request in
stage B, the place goes to the VC named by a turn flag, which passes to the
other VC each time the last place is taken. Each VC's room therefore depends
only on registered state.

3.2 Completions
---------------

Completions of one read leave in address order and carry at most the
completion payload limit of the read's VC in ``tx_mps_i`` each (128, 256 or
512 bytes). The first
completion runs from the start address to the next address aligned to the
limit, and each later one carries the limit or the remainder. Every
completion but the last therefore ends on a 64-byte RCB boundary. The limit
is copied into a register of the bridge and sampled once for each read, in
stage A, and the descriptor carries it to the completion former, so all
completions of a read follow one value. A change of the limit reaches reads
decoded from the second cycle after it. Byte Count is the number of
bytes still to be returned including the completion, and Lower Address is the
low seven bits of the address of its first enabled byte (PCI Express Base
Specification, section 2.3.1.1). Completer ID is ``cfg_i.root_id``, and
Requester ID, Tag (10 bits), TC and the attributes are copied from the
request, and ``ib_cpl_o.vc`` is the request's VC.

A completion spans at most four R beats because it never crosses an address
aligned to its limit. Each VC has its own former, and an R beat goes to the
former of its RID. The former waits until all of them are in its four-entry R buffer,
checks their responses and only then sends the header. This lets one header
carry the status of the whole completion. The payload is rotated from the
address lane to lane 0 on the way out. ``m_axi_rready`` is low while the
buffer of the VC named by ``m_axi_rid`` is full, so a stalled completion
output of one VC stalls only the beats of that VC's ID, as far as the fabric
lets beats of the other ID pass.

The former spends one cycle on each request and one on each completion header
besides its data beats, so a stream of 512-byte completions runs at four beats
in five cycles, and a stream of 128-byte completions at one beat in two
cycles.

3.3 Unsupported Requests
------------------------

The following table gives the completion for each request that is not read
from the fabric.

==============================================  ==========  ==========  =============
Request                                         Status      Byte Count  Lower Address
==============================================  ==========  ==========  =============
Memory read, queued with ``ur`` set             UR          as SC       as SC
Memory read, firewall miss or page crossing     UR          as SC       as SC
Locked memory read                              UR (CplLk)  as SC       as SC
Any other non-posted request                    UR          4           0
==============================================  ==========  ==========  =============

4. Virtual Channels
===================

4.1 AXI Issue
-------------

Each VC has its own AW and AR registers, and at most one AW and one AR
register is loaded at a time. A register is loaded only in a cycle in which
no register of its channel holds an address that the fabric has not taken,
so the AW order is the order in which stage B issued and the W beats follow
it through the shared descriptor queue. Stage B of each VC asks for the
channel once its TLP has met every rule of sections 2.3 and 3.1, and the VC
arbiter grants one of the two asks in the same cycle, so the arbiter adds no
cycle to the write or read path. A posted TLP with a payload asks even when
it is dropped, because it takes a place in the descriptor queue. A TLP
without a payload (a message) and a non-posted request that is not a read
issue without a grant.

The arbiter is a weighted round robin with the weights of ``VC_ARB``, one
instance for AW and one for AR. The VC whose turn it is wins while it asks.
Its turn ends after ``cfg_i.vc.weight[vc]`` + 1 grants, or at once when it
does not ask and the other VC does, and that grant then counts as the first
of the other VC's turn. A round starts with a turn of VC0, or with a grant
after a turn of VC1 in which VC1 did not ask, and the weights are sampled
then, so a weight change applies from the next round. The turn is kept over
cycles in which neither VC asks, because a VC asks only while the AW or AR
registers are free, and the grants of a busy channel come with gaps. Because
a VC only asks when its head may issue, neither VC ever waits on the other's
held head.

The 128 writes outstanding are shared by both VCs. A write is issued only
while fewer than 128 writes of both VCs together await their B response, and
one compare of the sum is enough because only one VC loads its AW register in
a cycle. B and R responses are routed to their VC by ``m_axi_bid`` and
``m_axi_rid``.

4.2 Completion Merge
--------------------

The two completion formers share the ``ib_cpl`` and ``ib_cd`` outputs. A
header is offered for a VC whose ready in ``ib_cpl_ready_i`` is high, so a
VC0 completion whose queue cannot take it (VC0 completion credits withheld)
never stops a VC1 completion. When both VCs can hand a header over, they take
turns. When no VC can, the header of VC0 is offered if it has one. A header
that is offered but not taken may therefore be withdrawn in favour of the
other VC, and ``ib_cpl_valid_o`` depends on ``ib_cpl_ready_i`` in the same
cycle. The header of one VC is held stable until it is taken.

The payload stream ``ib_cd`` has no VC of its own and follows the headers
taken. One VC owns it at a time. The owner keeps it until the payloads of all
of its headers taken have ended, and the header of the other VC with data is
taken only at such a boundary with no beat on offer. A header without data
can be taken at any time. While ``VC_CTRL.vc1_en`` is set a beat is offered
only after its header has been taken, so the transmit queues always know the
VC of a beat. While it is clear every beat belongs to VC0 and may be taken
ahead of its header, as in the single-channel bridge.

4.3 VC1 Idle
------------

``vc1_idle_o`` is high while no VC1 TLP is in the header stages, no VC1 write
awaits its B response or its W beats, no VC1 descriptor is queued or being
formed into completions, and no VC1 completion or R beat is held. Link
control and the register unit use it for the disable check of
``VC_CTRL.vc1_en``.

5. Errors
=========

The following table gives the reaction to each error.

=====================================  ===========================================  ===========
Event                                  Action                                       Report
=====================================  ===========================================  ===========
Posted write outside the firewall      dropped, retired                             UR, header
Non-posted request refused here        UR completion                                UR, header
Request queued with ``ur`` set         dropped or UR completion                     none
SLVERR on any beat of a completion     that completion sent as CA without data,     AXI_M, once
                                       rest of the read discarded                   per read
DECERR without SLVERR in a completion  as above with UR status                      AXI_M, once
                                                                                    per read
SLVERR or DECERR on a B response       write retired                                AXI_M
=====================================  ===========================================  ===========

Completions already sent for earlier parts of the read stand. When several
paths report the same error in one cycle, the later reports are held and sent
in following cycles so that the error counters stay exact. When several paths
log in one cycle, the header of the VC0 posted path wins, then VC0 non-posted,
VC1 posted and VC1 non-posted. The firewall applies to both VCs alike.

6. Containment
==============

While ``ctm_i.active`` is high the queues are not read and the header stages
are emptied. An AW or AR already loaded is completed. A posted TLP counts as
issued once stage B has pushed its AW and its write descriptor, which happens
in one cycle and never while ``ctm_i.active`` is high. The W beats of every
issued write are sent with their full data and strobes, read from the posted
payload stream as in normal operation, and the write retires on its B
response. A TLP still in stage A or B at entry is discarded and never reaches
the AXI master, so fabric memory sees every write either whole or not at all.

The payload of an issued write is never lost to the containment flush of the
receive buffers, because their posted reader takes every payload job as soon
as it is queued and holds up to four jobs beside the one it reads (Receive
buffers, section 4). A job that waits behind four held jobs and the
active one belongs to a TLP that stage B has not issued, since the write
descriptor queue holds four entries. Payload beats of TLPs that were never
issued may still arrive during containment. Once no write descriptor is left
they are accepted and dropped, so the posted reader empties and the receive
buffers report drained.

R beats of issued reads are taken and dropped, completions waiting on the
transmit queue are withdrawn, and no new completion or message is formed. ``drained_o`` is high when no header,
descriptor, outstanding write, owed R beat or output is left. ``ctm_i.clear``
returns every register to its reset value, the retired count included. While
``dl_up_i`` is low the queues are not read and stage B issues nothing, so no
AW or AR rises on the AXI master after DL_Up has fallen. An AW or AR already
loaded and the W beats of issued writes still finish. The top drives
``dl_up_i`` low one cycle before DL_Up falls, from the fall warning of link
control, because the AW and AR registers load one cycle after stage B issues.
A TLP held in stage B is then discarded by the containment that follows.

``m_axi_bready`` and ``m_axi_rready`` are low during reset. Each is gated by a
flop that sets in the first clock after the synchronized reset releases, so
the bridge takes no response while its state is held in reset.

7. State and Storage
====================

The following table lists the main state.

==================================  ===================  ====================
State                               Size                 Storage
==================================  ===================  ====================
Outstanding write numbers           2 x 128 x 12 bits    flops
Non-posted descriptors              2 x 128 x 94 bits    1R1W RAM wrapper
Write descriptors                   4 x 39 bits          flops
W output FIFO                       2 x 1153 bits        flops
R beat buffers                      2 x 4 x 1026 bits    flops
Completion output registers         2 x (cpl + beat)     flops
Previous payload beat               1024 bits            flops
==================================  ===================  ====================

8. Verification
===============

The unit is tested at the top level with the rest of the block. The verification plan gives the tests. The posted order proof covers the posted path and the ordering of reads (Formal Verification, section on the inbound posted order).

The following table lists the assertions of the read ordering, the completion split and the VCs.

==============================  ==========================================================================
Assertion                       Property
==============================  ==========================================================================
``a_rd_ar_ordered``             A read is pushed to AR only when ordered
``a_rd_a_stays_ordered``        A request ordered in stage A stays ordered while it is held there
``a_rd_b_takes_ordered``        A request ordered when it moves to stage B is ordered there
``a_rd_b_stays_ordered``        A request ordered in stage B stays ordered until it issues
``a_cpl_payload_limit``         A completion with data carries at most the limit its read sampled
``a_cpl_rcb_end``               A completion with data that is not the last of its read ends on a
                                64-byte boundary
``a_ib_aw_one``,                At most one AW and one AR register is loaded
``a_ib_ar_one``
``a_ib_awid_vc``,               An address on ID v belongs to VC v, which holds it
``a_ib_arid_vc``
``a_ib_aw_tc_vc1``,             A VC1 address carries a TC of the VC1 map while VC1 is enabled
``a_ib_ar_tc_vc1``
``a_wr_b_id``, ``a_cpl_r_id``   A B or R beat reaches only the VC of its ID
``a_ib_wr_out_max``,            At most 128 writes and 128 reads are outstanding over both VCs
``a_ib_rd_out_max``
``a_ib_msg_vc0``                No message comes from VC1
``a_ib_cpl_vc``                 A completion offered carries the VC of its former
``a_arb_onehot``,               The arbiter grants at most one VC, always one that asks
``a_arb_granted``
==============================  ==========================================================================

The following table lists the cover points of the unit.

==================================  ==========================================================================
Cover point                         Event
==================================  ==========================================================================
``g_cov_fw[n].cov_fw_write_hit``    A posted write decided in stage A falls in window n (n = 0 to 15)
``g_cov_fw[n].cov_fw_write_miss``   A posted write decided while window n allows writes falls outside it
``cov_fw_write_miss_all``           A posted write falls in no window
``g_cov_fw[n].cov_fw_read_hit``     A read decided in stage A falls in window n
``g_cov_fw[n].cov_fw_read_miss``    A read decided while window n allows reads falls outside it
``cov_fw_read_miss_all``            A read falls in no window
``cov_msi_held_for_b``              An MSI waits in stage B for the B of an earlier write
``cov_ar_held_for_posted``          A read waits in stage B for an earlier posted TLP to retire
``cov_cpl_split_128``               A read is split into completions at the 128-byte limit
``cov_cpl_split_256``               A read is split into completions at the 256-byte limit
``cov_issued_write_done_in_ctm``    The last W beat of an issued write is accepted during containment
``cov_issued_write_b_in_ctm``       A B response arrives during containment
``cov_payload_sunk_in_ctm``         Payload of a TLP that was never issued is dropped during containment
``cov_vc1_cpl_passes_vc0``          A VC1 completion is taken while a VC0 completion waits
``cov_vc1_read_passes_vc0``         A VC1 read issues while a VC0 read waits in stage B
``cov_arb_turn_given``              A VC gives its turn away
``cov_arb_both``                    Both VCs ask in one cycle
==================================  ==========================================================================

The Verilator coverage data merges the instances of one generate loop into a single point, so the coverage summary gives one total for the 16 window points of each kind. That every window is hit for reads and for writes is checked by the test ``test_err_design.firewall_every_window``, which sends one read and one write into each window and one of each outside them all.

