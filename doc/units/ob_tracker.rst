==============================
Outbound tracker (ob_tracker)
==============================

1 Design
========

The outbound tracker is the AXI4 slave of the root port. It decodes each
read and write burst against the memory, I/O and ECAM windows, cuts it into
TLPs for the transmit queues, owns the 256 tracker entries and their tags,
checks every completion against its entry, reassembles split completions
from the completion ring, runs the completion timeout and returns R and B
responses. The slave is 1024 bits wide with 64-bit addresses and 8-bit IDs.
Each request belongs to VC0 or VC1 by its traffic class (section 2.6), and
the two VCs have their own completion rings, ordering stamps and shares of
the entries and of the owed R beats.

The unit is built from the following modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``frp_ob_tracker``
     - top, coarse timer, tag and non-posted arbitration, containment gating and address hold, ring per VC, VC1 idle
   * - ``frp_ob_tracker_decode``
     - AR or AW register, end address, window decode, TC and VC, link state of the burst
   * - ``frp_ob_tracker_rd_req``
     - read split, tag and ring admission, owed R beats per VC, read headers
   * - ``frp_ob_tracker_wr_req``
     - current write burst, W register, beat window, TLP issue and length, write page, B records, discard count
   * - ``frp_ob_tracker_wr_cmd``
     - write burst queue with head and tail pointers, line offset and page sums per entry
   * - ``frp_ob_tracker_wr_seg``
     - write segment search on strobes and payload limit boundaries, segment and TLP length sums, realigner room
   * - ``frp_ob_tracker_wr_hdr``
     - write headers, I/O and ECAM offset, posted and non-posted request queues
   * - ``frp_ob_tracker_realign``
     - posted payload alignment to DW 0
   * - ``frp_ob_tracker_table``
     - tracker entries, free list, completion stage, timeout scan, VC0 entry share
   * - ``frp_ob_tracker_ring``
     - completion ring chunk records, release pointer, ring space credit, one instance per VC
   * - ``frp_ob_tracker_rdata``
     - R side walker, held read lists, ring reads, line assembly, R beats
   * - ``frp_ob_tracker_bresp``
     - B responses in request order
   * - ``frp_ob_tracker_ramfifo``
     - FIFO on a one-read one-write RAM for the read burst list

B responses are returned in request order. R responses are returned in
request order for each AXI ID, and a read whose data is ready may pass an
older read of another ID that waits (section 6.1). Both meet the AXI
per-ID ordering rule.

2 Request path
==============

2.1 Windows
-----------

A burst is decoded by its first and its last byte. Both must fall in the
same window, or the burst is answered at once with DECERR. The windows are
the following.

.. list-table::
   :header-rows: 1

   * - Window
     - Range
     - Request
   * - memory
     - ``mem_base`` to ``mem_limit``
     - MRd or MWr at AXI address plus ``mem_offset``, 3-DW header below 4 GiB
   * - I/O
     - ``io_base`` to ``io_limit``
     - IORd or IOWr at AXI address minus ``io_base``, one DW each
   * - ECAM
     - ``ecam_base`` for ``ecam_buses`` MiB, at most to the top address
     - CfgRd or CfgWr, Type 0 when the bus equals ``secondary_bus``, one DW each

Bits [11:0] of ``mem_offset`` are ignored and the offset is added in whole
4 KiB pages, so 4 KiB, MRRS and payload limit boundaries fall at the same
place on both sides. The ECAM offset gives the bus in bits [27:20], device
[19:15], function [14:12] and register [11:2]. FIXED and WRAP bursts are
answered with SLVERR. While DL_Up is low or containment is active, every
new burst is answered at once with SLVERR and its write data is taken and
dropped.

The windows, the offset and every other configuration field are read from
a registered copy of ``cfg_i`` inside the tracker, so a register write takes
effect one cycle after it reaches ``cfg_i``. The upper bound of the ECAM
window and its enable are formed in registers of their own from that copy.
An ``ecam_buses`` write therefore takes effect one cycle later still, and
after an ``ecam_base`` write the new lower bound is used one cycle before
the new upper bound.

The decode takes every window as an inclusive pair of bounds. A memory or
I/O window uses its base and limit as they are. An ECAM window that would
run past 2^64 is given the top address as its upper bound, and an
``ecam_buses`` of 0 gives a lower bound of all ones and an upper bound of
0, so the window matches no address even at an ``ecam_base`` of 0. The
carry of the ECAM sum therefore stays in the register stage and never
reaches the compare paths of section 2.2.

2.2 Address decode
------------------

Reads and writes share one decode module, ``frp_ob_tracker_decode``, which
holds the AR or AW register. Only shallow logic follows the AXI address
inputs, because these arrive late in the cycle and their pins lie far from
the logic. In every cycle each byte of the offered address is compared with
the same byte of every window bound, and the greater and equal results are
registered. The cycle after the handshake, which is the first decode cycle,
joins the byte results into the window of the start address and into the
compare of the upper 48 bits with every bound, uses them at once and keeps
them for later cycles. The bounds are those of the handshake cycle, so a
window register written near a request gives the same result as a whole
compare at the handshake (assertions ``a_start_win`` and ``a_start_high``).

The register also takes the address with its size mask set and ``len``
shifted by ``size``. The first decode cycle sums them into the low 16 bits
of the last byte of the burst (assertion ``a_start_low``). The upper bits of
the last byte are those of the start address unless the low sum carries,
which happens only for a burst that crosses a 64 KiB boundary and therefore
breaks the AXI 4 KiB rule. The decode cycle therefore compares only the low
16 bits of the last byte and combines the results. A burst whose low sum
carries waits two cycles before its decode, one to step the upper bits and
one to compare them again. In the decode cycle the window of the last byte
is compared with that of the first, and the burst gets its link state or
its immediate response.

The register also keeps an alive bit. It is set when the address is taken
with DL_Up high and clears in any cycle DL_Up is low, so a burst whose
address was taken before a DL_Up fall is never decoded as sendable after
it, even when DL_Up is high again by then. Ready is low during reset and is
gated by a flop that sets in the first clock after the synchronized reset
releases. A request presented in the first cycle after reset is therefore
taken one cycle later, and never by a register that is still held in reset.

2.3 Reads
---------

The read side works on the decode module output directly. Each TLP is cut
one cycle ahead of its issue into a piece register, which holds its
length, byte count, byte enables, ring reservation and whether it is the
last of the burst, together with its PCIe page and its I/O or ECAM offset.
The first piece of a burst is cut from the AR register in the first decode
cycle, and the window compare, tag, ring and header work follow in the next
cycle from the piece register, so a request reaches ``ob_np`` three cycles
after the AR handshake. A later piece starts on a block boundary, so its
size is the offset of the burst's last byte in the block, or the whole
block, and it is cut with increments alone in the cycle its predecessor
issues. Further TLPs of the same burst therefore follow one per cycle. The
piece register keeps the ring credit compare, the tag grant, the ring
credit update and the entry writes behind flops rather than behind the cut.
A memory read is cut at MRRS-aligned addresses (``mrrs`` 0 to 5 gives 128
to 4096 bytes), which also keeps it inside one 4 KiB page. I/O and
configuration bursts are cut into one-DW requests, each with its own tag.

The window result of the decode cycle is kept with the piece, and at issue
only DL_Up, the alive bit and containment are added to it, because these
can only take the link state away. A burst answered at once (error or
DL_Up low) also waits for the cut cycle.

The PCIe page of the first TLP is summed in the cut cycle from the AR
register and from ``mem_offset`` as it was at the handshake, which is kept
in a register of its own, and later TLPs of the burst step it when a TLP
crosses 4 KiB. Only the low 16 bits of the piece address
are stepped. Because a burst spans less than 64 KiB, the upper bits of a
piece are those of the start address until the low bits carry, and those
of the last byte after. The I/O and ECAM offsets of the start
address are summed in the cut cycle in the same way from ``io_base`` and
``ecam_base`` as they were at the handshake, on the parallel-prefix page
adder with a carry in, and later pieces step the offset by their size. The header build therefore has no subtract behind the
window select. The page sum, the window compares and the address
increments are written as parallel-prefix logic, because synthesis builds a
plain add or compare of that width as a ripple chain that does not fit in
the decode stage.

A TLP is issued only when a tag is free, its ring space is free and the
output FIFO has room. A burst whose link state is lost after some of its
TLPs were issued closes its entry list at once.

A read is admitted at its AR handshake, and ``s_axi_arready`` stays low
until it fits. It fits while the R beats owed by all admitted bursts, its
own included, stay at or below 448 and the ring of its VC has its ring need
free. While ``cfg.vc.vc1_en`` is set, a VC0 burst must also keep the beats
owed by VC0 bursts at or below 448 less ``cfg.vc.vc1_beats`` (a share of
448 or more leaves VC0 none), and a VC1 burst is held to the total alone.
The beats of a burst answered at once count against its VC like any
other. The ring need of a burst is the sum of the reservations of its TLPs.
A memory read needs its span in 16-byte granules, one more when it starts
off a granule boundary, and one less when it is a single TLP that ends in
an earlier DW of its last granule than it starts in. An I/O or
configuration read needs one granule per DW and one more for each DW off a
granule boundary. A burst that sends no TLP (outside every window, FIXED
or WRAP) needs no ring space.

The counts are kept in ``rd_req``. The owed beats of all bursts and of VC0
bursts count down with each R beat, and the ring need of the burst in the
AR register is held in a pending count per VC, from which each TLP moves
its reservation to the ring credit. The rest is dropped when the burst
ends. The free ring space of a VC is its ring credit less its pending
count. A burst is charged in the cycle after its handshake, from the
registers of the check below and of the AR register. The AR register is
busy in that cycle, so every handshake sees all earlier bursts in the
counts (assertion ``a_ar_counted``).

Ready comes from flops alone. It is high while the counts have room for
the largest read inside one 4 KiB page on either VC: at most 192 beats
owed, 256 beats left in the VC0 share, and ring space free for 1,792
granules on VC0 (an I/O read of 1,024 DWs, or the whole ring if smaller)
and 257 on VC1. An idle read is therefore taken in its first cycle, unless
``cfg.vc.vc1_beats`` leaves VC0 fewer than 256 beats, in which case every
read takes the checked path below.
Otherwise the TC's VC, owed-beat room and DW and granule spans of the
offered burst are registered in every cycle, and ready rises in the next
cycle if the burst still offered fits the counts of that cycle. The window
of the offered burst is joined in that cycle from the byte compares of the
decode, so the room is compared with the need of a memory read, with that
of an I/O or configuration read and with none, and the window selects the
result last. The spans are summed
without the end address, as the bytes from the start to the end of the
size mask plus ``len`` shifted by ``size``. Only these operands are
registered from the AXI inputs, and the spans and the ring need are summed
after the register. A memory read is a single TLP when ``len`` shifted by ``size``
fits in the bytes of its MRRS block after the end of its size mask, which
is a compare without a sum (assertion ``a_ar_single``). Whether such a read
ends in an earlier DW of its last granule than it starts in needs only the
low four bits of the sum, and the room is compared both with and without
that granule before the result is selected. The free ring space is registered as well, with the charge of
the cycle taken off, so it lags only the space that the ring gives back.
Assertion ``a_ar_need`` compares the need with one formed from the end
address. A VC1 enable or disable
between the two cycles holds ready low for that cycle. With the counts
short of the largest read, a read is taken one cycle after it is first
offered, which costs no throughput, because the check of the next burst
runs while the AR register cuts the current one. A burst larger than any
read inside one 4 KiB page, which AXI does not allow, or an I/O or
configuration read larger than the VC0 ring, can be taken while only that
largest space is free, and its TLPs then wait for their ring space one by
one. Assertions ``a_ar_owed_fits``, ``a_ar_vc0_share_fits`` and
``a_ar_ring_fits`` check the rule at each handshake.

2.4 Writes
----------

A decoded write burst waits in a two-entry queue and moves up to the
current burst when the burst before it ends. ``s_axi_awready`` is formed
from registers only, and the AW register refills in the cycle its burst
moves to the queue, so one burst can be taken every cycle and a burst of
two W beats follows the previous one with no idle cycle. The queue entries
stay in their slots and are written only by the decode, while head and tail
pointers step past them. The end of a burst, which comes late from the
segment search, therefore moves only the head pointer and the valid bits
and never reaches the load enable of an entry (assertions ``a_cmd_order``
and ``a_cmd_tail``). The line offset in the I/O or ECAM window and the PCIe
page of a burst are summed for both entries from their registers and the
current configuration, with the prefix stages of the adders kept as nets,
and the head pointer only selects the sums of the burst that moves up
(assertion ``a_head_sums``).

Write data is taken one W beat a cycle into a register, together with four
32-bit class vectors of its strobes (any byte, all bytes, enables that may
open a multi-DW TLP, enables that may close one). A W beat is taken only
for the current burst, or for the queued burst that moves up in the same
cycle, so the burst that owns a beat is always known when it is taken.

The beat window of the current beat (its DWs, the DWs at or after its last
DW, its first DW and whether a payload limit boundary follows it) is kept in
registers. It is formed for the next beat and for the burst that moves up
ahead of the selects that load it. The segment search then works on one-hot
and thermometer vectors with prefix ORs, from the beat register, the window
registers and a thermometer of the position already sent in the beat, and
encodes the first DW of the segment only for the header and the
realigner. The stop at the start DW and the stop above it are both formed
from registers, and the one-hot start only selects between them. The two
prefix ORs of the search are built as log-depth stages that are kept as
nets. The segment length, and the length of an open TLP plus the DWs from
the window's first DW, are summed for every possible stop DW, and the
one-hot stop selects one sum, so no encode or subtract follows the search
(assertions ``a_stop_same``, ``a_scan_same``, ``a_seg_count_same`` and
``a_tlp_dw_same``). Whether a segment is the last of its beat and whether its TLP
closes are found from the stops below the last enabled DW and below the
window end, without the one-hot stop, so the beat advance that loads the
window, position and address registers comes early. The flag of an open TLP
is kept in three equal registers (control terms, segment vectors, header
selects), which keeps a wide fan-out tree off the head of the search.

A posted memory write TLP ends before an empty DW, before a partial DW that
cannot end it, after a partial DW that is not its first, at a boundary of
the posted payload limit and at the end of the burst. Its first DW must
have enables reaching byte 3 and its last DW enables starting at byte 0, so
every multi-DW TLP has contiguous enables as the PCIe rules require, and a
DW with other enables is sent as a TLP of its own. A TLP that runs to the
end of a full W beat stays open into the next beat, and so does a TLP
whose only DW so far is a first DW at the end of the beat with enables
reaching byte 3. Bursts of 1- or 2-byte beats give one TLP per beat.

The payload limit (``tx_mps_i``: 128, 256 or 512 bytes) is sampled when
the burst is decoded into the burst queue and travels with it, so every TLP
of a burst uses the same limit. Because a beat is one 128-byte line, a
limit boundary can only follow the end of a line (every line for 128 bytes,
address bit 7 set for 256 bytes, bits 8 and 7 set for 512 bytes).
Assertions check that every posted header is no longer than the limit of
its burst and that no TLP crosses a boundary of that limit. The PCIe page
of the beat is summed when the burst moves up and kept in a register.

The payload of each TLP is aligned to DW 0 by the realigner, which holds a
full beat until it knows whether the TLP continues. When the last segment
of a TLP overflows that beat, the realigner sends the remainder in the next
cycle and takes a segment that opens the next TLP in the same cycle, so the
W side runs at one beat per cycle. A 256-byte TLP therefore takes two
cycles when it is aligned to 128 bytes and three when it is not, against
0.297 TLP per cycle needed for the posted-write target.

Whether a segment overflows the realigner's beat is found on the write
side, as a stop of the segment below the start plus the room left in the
realigner. The bound is a thermometer of the room, formed from the
realigner's fill register and moved up to the start by the one-hot start,
so the accumulator select waits on neither the encoded start nor the
length sums (assertions ``a_realign_over`` and ``a_seg_over_same``). The
page of the next beat is the page register plus one, with carries from a
prefix AND kept as nets (assertion ``a_page_step_same``).

I/O and configuration writes send one request per DW with nonzero strobes,
with the DW in ``np_data``. The window offset of the request is the offset
of the beat's 128-byte line plus the DW index, added as a 7-bit sum with a
carry select. The line offset is kept in a register that is set when the
burst moves up and stepped by 128 when a beat crosses a line. The carry of
the DW index selects between the line offset and its step, which are both
formed from that register, and the Type 0 bus compare is made on both
ahead of the carry (``a_np_off``).

Posted writes get B OKAY once every TLP header of the burst has left the
write side, accepted on ``ob_p`` or discarded with the link. I/O and
configuration writes get B when the completions of all their requests have
arrived, with the worst status (DECERR above SLVERR above OKAY). A write
burst with no enabled byte gets OKAY without a TLP. The burst records and
entries for B are registered once on their way into the B lists, so B
comes one cycle later than the last header and the list counts start from
flops. The head of each list is kept in a register of its own in front of
its FIFO (64 burst records, 256 entries), so the response checks and the
tracker lookup of a non-posted write start from flops. The posted headers
accepted and not yet answered are kept as one count, whose next values with
and without a posted B are both formed ahead of the response. In
simulation a plain FIFO beside each list and the two counters that the
count replaces check these registers (``a_burst_head_reg``,
``a_entry_head_reg``, ``a_posted_ready_reg``).

2.5 DL_Up fall
--------------

Every burst carries an alive bit from its address handshake on, in the
decode register, in each queue entry and in the current burst, and the bit
clears in any cycle DL_Up is low. When a W beat is taken, the alive bit of
its burst, with DL_Up in that cycle, is kept with the beat. The B response
of a burst uses that flag of its last beat: SLVERR when it is clear,
otherwise the response the burst would have had with the link up.

While DL_Up is low nothing is offered on ``ob_p``, ``ob_pd`` or ``ob_np``,
even a request that was offered in the cycle before and not yet taken.
Posted headers still in the output FIFO are dropped and counted for B, the
realigner is held cleared, and the current burst cuts no more TLPs and
skips its remaining beats. Non-posted requests stay in their output FIFOs
until containment drops them, or until DL_Up rises again without
containment. The transmit queue discards what it already holds when
containment starts.

2.6 Traffic class and virtual channel
-------------------------------------

A memory request takes its TC from ``s_axi_awuser`` or ``s_axi_aruser``,
sampled with the address handshake, and sends it in its TLP headers. I/O
and configuration requests use TC0 whatever the user field holds. The VC
of a request is ``frp_tc_vc(cfg.vc, tc)``, looked up when the address is
taken, so a map or enable change applies to every request taken after it
reaches the tracker's configuration copy. A memory request whose TC is
unmapped, or maps to VC1 while ``vc1_state_i`` is not ``VC_READY``, sends no
TLP. It is answered with DECERR in its place among the responses of its
channel, as any request answered at once, and raises ERR_VC_UNMAPPED. The
outcomes rank as follows: DL_Up low, containment, FIXED or WRAP (SLVERR),
then an address outside every window or a burst that leaves its window
(DECERR without an error), then the TC (DECERR with ERR_VC_UNMAPPED). The
read and the write side can each find one in the same cycle, so the errors
are kept in a small count and ``err_o[ERR_VC_UNMAPPED]`` pulses once for
each. Assertion ``a_no_tlp_unmapped`` of the read and of the write side
checks that such a burst sends no TLP.

Requests carry their VC in ``tx_req_t.vc``. A request on ``ob_p`` or
``ob_np`` is taken when its valid and the ready of its VC are high. The AW
and AR intakes stay single and in order, so a request that cannot enter its
VC's queue holds its channel for both VCs. The posted payload limit of a
write is the ``tx_mps_i`` entry of its VC, sampled when the burst is
decoded into the burst queue.

``vc1_idle_o`` is high when no VC1 request is in the AR or AW register, no
VC1 read burst is between the read issue and its last R beat, and no VC1
write burst is between the decode and its B. A burst in the AR or AW
register counts from its address handshake, also while it waits for the
decode of a 64 KiB crossing. Every VC1 tracker entry without its outcome
belongs to one of these bursts, which assertion ``a_vc1_idle_entries``
checks against the entry table outside containment.

The following table gives the ports that the second VC adds or changes.

==========================  =========  =====================================================================
Port                        Direction  Content
==========================  =========  =====================================================================
``CPL_RING1_BYTES``         parameter  size of the VC1 completion ring, a power of two up to 32 KiB
``tx_mps_i``                in         ``mps_e [VCS]``, posted payload limit of each VC
``vc1_state_i``             in         ``vc_state_e``, VC1 state from link control
``s_axi_awuser``            in         3 bits, TC of a memory write
``s_axi_aruser``            in         3 bits, TC of a memory read
``ob_p_ready_i``            in         ``[VCS]``, posted queue ready of each VC
``ob_np_ready_i``           in         ``[VCS]``, non-posted queue ready of each VC
``ring_rd_vc_o``            out        ``vc_e``, ring of ``ring_rd_o``
``ring_release_o``          out        ``[VCS][RING_PTR_W-1:0]``, release pointer of each ring
``p_retired_i``             in         ``[VCS][STAMP_W-1:0]``, inbound posted TLPs of each VC retired
``resv_return_i``           in         ``[VCS][CPL_GRAN_W:0]``, reservation returned to each ring
``tag_open_o.vc``           out        ring in which the read reserved its space
``vc1_idle_o``              out        no VC1 request outstanding in the tracker
==========================  =========  =====================================================================

The VC1 ring uses the pointer format of a ring below full size: its
granule numbers and release pointer are ``RING_PTR_W`` wide, and the
receive buffers address the ring with their low bits.

2.7 Cover points
----------------

The request path carries the following cover points (``FRP_COVER``).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Module
     - Event
   * - ``cov_read_owed_limit``
     - rd_req
     - AR held at the R-beat limit of 448
   * - ``cov_read_ring_wait``
     - rd_req
     - AR held for completion ring space
   * - ``cov_read_checked``
     - rd_req
     - read taken after its own check, the counts short of the largest read
   * - ``cov_read_mem_3dw``, ``cov_read_mem_4dw``
     - rd_req
     - memory read with a 3-DW and a 4-DW header
   * - ``cov_read_io``, ``cov_read_cfg0``, ``cov_read_cfg1``
     - rd_req
     - I/O read, configuration read Type 0 and Type 1
   * - ``cov_write_mem_3dw``, ``cov_write_mem_4dw``
     - wr_hdr
     - memory write with a 3-DW and a 4-DW header
   * - ``cov_write_io``, ``cov_write_cfg0``, ``cov_write_cfg1``
     - wr_hdr
     - I/O write, configuration write Type 0 and Type 1
   * - ``cov_write_ahead_at_fall``
     - wr_req
     - DL_Up falls with a live write decoded ahead in the burst queue
   * - ``cov_write_last_beat_at_fall``
     - wr_req
     - a last W beat taken in the cycle DL_Up falls
   * - ``cov_burst_not_incr``
     - decode
     - FIXED or WRAP burst refused, on the read and the write side
   * - ``cov_link_down_at_once``
     - decode
     - burst answered at once because DL_Up is low, read and write side
   * - ``cov_tc_unmapped``, ``cov_tc_vc1``
     - decode
     - burst answered DECERR for its TC, and burst sent on VC1

Two directed top-level tests drive the request path beyond the shared
suite. ``test_req_design.window_decode_requests`` sends I/O and ECAM Type 0
and Type 1 reads and writes and checks their headers and data at the
partner, sends memory reads and writes with 3-DW and 4-DW headers, and
checks that FIXED and WRAP bursts get SLVERR and send nothing.
``test_req_design.write_responses_across_fall`` holds the data of four
writes, three of them decoded ahead, drops LinkUp and releases the data at
13 distances from the drop. Each B response is checked against the rule of
the interface specification, section 5.3, from the AW, last W and DL_Up
values sampled at each edge, and no TLP may start on the LPHY while DL_Up
is low. The sweep must place a last W beat both in the cycle before the
fall and in the cycle of the fall. ``test_req_design.reads_held_at_r_beat_limit``
holds R while four reads of 128 beats are issued and checks that the
fourth reaches the partner only after R is released.

The cover points were counted with line and user coverage over a subset of
the top-level tests: the six tests of ``test_tl_outbound``,
``test_tl_review.containment_256_reads``,
``test_dl_linkdown.access_first_cycle_after_reset``,
``test_tl_closure.writes_at_dl_up_fall`` and the three tests above. Every
point was hit. The I/O, ECAM, FIXED and WRAP points and the R-beat limit
were hit only by the tests of ``test_req_design``, and the two DL_Up fall
points only by those and ``test_tl_closure.writes_at_dl_up_fall``. The
rest of the suite was not run with coverage. The three read admission
points (``cov_read_owed_limit``, ``cov_read_ring_wait`` and
``cov_read_checked``) moved to the AR handshake after that count and have
not been counted since. ``test_ar_room`` holds a read on AR at the R-beat
limit and for ring space, and checks that it is taken once it fits.

3 Tracker entries
=================

An entry is indexed by tag bits [7:0]. With ``tag10_en`` the tag carries a
generation in bits [9:8] that steps 01, 10, 11 each time the index is
freed and is never 00. Without it the tag is the index. Free indices come
first from a counter of never-used indices and then from a 256-deep free
FIFO, so the list needs no filling after reset or containment.

The entry fields are held in flops because the completion stage and the
timeout scan read and write them every cycle. The fields are listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - busy, done, left, taken, quarantine
     - 5
     - life cycle flags
   * - generation, kind, configuration
     - 5
     - tag check, completion rules
   * - remaining bytes, next lower address
     - 20
     - byte count and lower address checks
   * - tick
     - 16
     - acceptance time, then quarantine start
   * - response, fail, ones
     - 4
     - outcome
   * - chunk head, tail, count
     - 28
     - completion data in the ring
   * - stamp, stamp valid, ordered
     - 14
     - R ordering behind inbound posted writes

While ``cfg.vc.vc1_en`` is set, VC0 is given a tag only while it holds
fewer than 256 less ``cfg.vc.vc1_entries`` entries (a share of 256 or more
leaves VC0 none), and VC1 while any entry is free. An entry is held from
its allocation until its index is freed, quarantine included. The count of
VC0 entries takes a free one cycle late, which keeps it off the scan path
and only holds VC0 back for that cycle. The limit and the enable are
registered from the configuration copy. With VC1 disabled VC0 has all 256
entries, exactly as before. Each entry keeps its VC, and assertion
``a_vc0_entry_share`` checks that no VC0 tag is granted beyond the share.

An index is freed only when its request has left or been discarded
(``np_done``), its outcome is known, the R or B side has taken the result
and ``quarantine`` ticks have passed. The scan starts the quarantine on the
first visit after the other three conditions hold and frees the index on a
later visit, so the quarantine lasts between ``quarantine`` minus one and
``quarantine`` ticks plus 256 cycles. A value of zero frees the index on
that first visit.

4 Completion stage
==================

Completions reach ``cq`` only after the early completion check of the
receive buffers has matched them to an open request (receive buffers
document, section 3). That check only filters, and every completion is
checked again here. Completions are taken from ``cq`` one per cycle into a
register and then handled by a single read-modify-write of the entry. The sizes that depend
on the header alone (length in DWs, granules, byte count, bytes carried,
final flag and end lower address) are formed from ``cq`` before that
register, so the stage itself starts its entry checks from flops. The
checks and their actions are listed below. Only one error bit is raised
per completion.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Error
   * - entry not busy, outcome already known, generation or requester ID differs
     - drop, header log
     - ERR_UNEXP_CPL
   * - SC memory read with wrong byte count, lower address or length, or without data
     - data dropped, header log, outcome SLVERR
     - ERR_MALFORMED
   * - SC I/O or configuration read without exactly one DW, or write completion with data
     - data dropped, header log, outcome SLVERR
     - ERR_MALFORMED
   * - SC with EP set
     - data dropped, entry marked failed, SLVERR when complete, header log
     - ERR_POISONED
   * - SC that completes the byte count
     - outcome OKAY, or SLVERR if the entry failed earlier
     - none
   * - UR, or any reserved status, or CRS on a non-configuration request
     - outcome DECERR
     - ERR_CPL_UR_CA
   * - UR or any reserved status on a configuration read with ``cfg_ur_ones``
     - outcome OKAY with all ones
     - ERR_CPL_UR_CA
   * - CA
     - outcome SLVERR
     - ERR_CPL_UR_CA
   * - CRS on a configuration read
     - all ones with OKAY when ``cfg_ur_ones``, else SLVERR
     - none
   * - CRS on a configuration write
     - outcome SLVERR
     - none

A non-final memory read completion must end on a 64-byte boundary. Byte
Count and Lower Address of I/O and configuration completions are not
checked.

A completion that breaks these rules has already passed the early check,
which lowered what its read owes by its Length. No later completion can
then complete the read, because a correct one is too long for the early
check and a shorter one breaks the rules again. The request is therefore
ended at once with SLVERR, its tag is closed at the early check, and its
later completions are counted as unexpected. Waiting for the completion
timeout would give the same response up to ``cpl_timeout`` ticks later and
hold the tag and the ring space meanwhile.

``test_req_design.broken_completions_end_reads`` sends a completion with a
wrong Byte Count, one with a wrong Lower Address, one split off the RCB and
one without data to four held reads, with ERR_MALFORMED masked. It checks
against the model that each completion passes the early check and breaks
the rules, that each read ends with SLVERR within 2,000 cycles, that
MALFORMED counts each completion once and that the correct completions sent
afterwards count as unexpected, and that the indices then serve new reads. A poisoned completion that is not the last keeps the entry open,
so the rest of the request is not reported as unexpected.

Every outcome, from this stage or from the timeout scan, is sent one cycle
later on ``tag_close_o`` (two a cycle at most), which closes the early
check's record of the request and returns the ring space it still holds. A
tag that is granted is sent one cycle later on ``tag_open_o`` with its
generation as sent, the DWs it owes (its Length for a read, none for a
write) and its ring reservation.

Unexpected completions found here and stray completions counted by the
early check (up to five a beat on ``cpl_stray_i``) are added into one count,
and ``err_o[ERR_UNEXP_CPL]`` pulses once a cycle while the count is not
zero, so each one is counted once. The header log output takes this stage's
header, or otherwise the one on ``cpl_log_i``.

4.1 Completion Order
--------------------

A completion without RO may reach R only after every inbound posted TLP
of its own VC received before it has retired. Its stamp, the posted count
of that VC at its arrival, is compared with ``p_retired_i`` of the entry's
VC by taking the 12-bit difference and reading
its sign, which is exact only while the two lie within 2,048 of each other.
The entry keeps the stamp of its last completion and an ordered flag, and
the flag, once set, stands until a later completion of the same entry brings
a new stamp.

A completion can wait in three places: the completion queue of the receive
buffers, the entry and the R walker. The receive buffers age a completion
that waits in their queue, so it arrives at most ``STAMP_AGE`` (1,280)
behind the posted count (Receive Buffers, section 5.2). Its stamp is
compared as it is written into the entry, and the result is the ordered
flag. An aged completion is always ordered there. A completion whose stamp
is still ahead of ``p_retired`` is at most 1,090 ahead, because the bridge
issues no more than 1,024 posted TLPs past a write that is owed a B and the
posted queue and bridge stages hold 66 more. The scan visits the entry every
256 cycles and sets the flag once ``p_retired`` has reached the stamp.
``p_retired`` never passes the bridge's issued count, which was within 1,024
of the stamp while the stamp was still ahead and rises by at most one a
cycle, so ``p_retired`` is at most 1,281 past the stamp when the scan
arrives. Note that ``p_retired`` itself can rise by several hundred in
consecutive cycles, when B responses retire the dropped TLPs behind them.
The R walker reads the flag or the live compare of the entry it waits on,
and both are exact within that bound. No completion therefore reads a
wrapped gap, however long the fabric holds ``s_axi_rready`` low.

The following assertions check the completion order.

==========================  ==================================================================
Assertion                   Check
==========================  ==================================================================
``a_rd_stays_ordered``      A walked entry found ordered stays ordered until a new stamp
``a_ordered_needs_stamp``   No entry is flagged ordered without a stamp
``a_cpl_vc``                Every completion that matches its entry arrived on the entry's VC
==========================  ==================================================================

The early completion check of the receive buffers drops a completion whose
VC differs from its request's as a stray (Unexpected Completion, header
logged), and the request ends by its timeout, so the completion stage never
sees one. ``cq`` is shared by both VCs, and ``cq_i.vc`` names the ring that
holds the completion's data.

The timeout scan subtracts the 16-bit tick of an entry from the current
tick. The tick advances once every 1,024 cycles and the scan visits each
entry every 256 cycles, so the scan sees every elapsed value, and a 16-bit
``cpl_timeout`` or ``quarantine`` is reached before the difference can
wrap.

5 Completion ring
=================

Each VC has its own ring (``CPL_RING_BYTES`` for VC0, ``CPL_RING1_BYTES``
for VC1), with its own chunk slots, release pointer and space credit, and
the rules below hold for each ring alone. A read reserves in the ring of
its VC. A completion's chunk goes to the ring that ``cq_i.vc`` names, and
the R side walks the ring of the burst it serves. ``cq_ready_o`` is the
full flag of the ring of the completion at the head of ``cq``, so a full
ring of one VC never holds a completion of the other. The VC1 ring has one
chunk slot per granule of its own size (512 at 8 KiB).

The receive buffers write completion data into the 32 KiB ring in arrival
order, each completion from a new 16-byte granule. The completion stage
gives every completion with data a chunk slot in arrival order. A chunk
that belongs to a live entry is linked to that entry's list of chunks, and
any other chunk is marked consumed two cycles later. The R side marks a
chunk consumed when it has issued its last ring read. The release pointer
advances over consumed chunks in arrival order, one chunk per cycle, and
``ring_release_o`` is the end of the last released chunk. Chunk records,
links and ends are kept in three one-read one-write RAMs of ``CHUNKS``
words.

A read TLP of n DWs reserves ceil(n / 4) granules, plus one when it does
not start on a 16-byte boundary, because only its first completion can
start inside a granule. Ring space is a credit that starts at 2,048
granules, or ``CPL_RING_BYTES`` / 16 where the top level sets a smaller
ring (Receive Buffers, section 4.1). It is reduced by each reservation and increased by each release
and by ``resv_return_i``, the reservation that the early check finds unused
when it closes a request. A read TLP is issued only while the credit covers
its reservation, so the credit never falls below zero. A read is taken on
AR only while the credit less the pending count of its VC covers the
reservations of all its TLPs (section 2.3).

Only completions that passed the early check reach the ring, and each is
paid out of its own read's reservation there, so no chunk is charged to the
credit. A chunk that the completion stage does not link (unexpected after a
timeout, malformed, poisoned) is released like the others. The ring
therefore never holds more than the credit has given out, and a completion
that follows the rules always finds its space.

5.1 Chunk slots
---------------

The ring has one chunk slot for each granule (``CHUNKS`` equals the ring's
granule count, 2,048 at 32 KiB). Every chunk holds at least one granule,
because a completion with data carries at least one DW and starts a new
granule, and completions without data take no slot. Granules and chunks
are released in the same order. The chunks held, together with a
completion that has claimed a slot, therefore never outnumber the granules
that the credit has given out (2,048 less the credit), and never exceed
``CHUNKS``.

The full flag toward ``cq`` rises only when every slot is held or claimed.
A completion with data claims its slot in the cycle it is taken from
``cq``, one cycle before it is pushed, so the flag needs no margin for the
completion stage. When the flag is high the credit is zero, and no read
that still owes data can be open, because such a read still holds at
least one reserved granule. Whatever is then waiting in ``cq`` is not
needed to release the oldest chunk, which waits only for the R side.
``cq`` can still be held while R beats wait for the fabric, but never while
a read waits for a completion held there.

With fewer slots than granules, a consumed chunk stays held behind an
older one whose read waits for a completion, and reads admitted by the
credit alone can fill the slots with completions that arrived after it.
The completion that the oldest read waits for is then held in ``cq``, and
the reads behind it wait until the completion timeout, or without end when
the timeout is off.

5.2 Registers and checks
------------------------

The consumed mark of the chunk at the release pointer is kept in a register
of its own, so the release does not wait on a 2,048-way select. Its next
value is the mark of the same slot or of the next one, chosen by the
release, and each includes a consume from the R side or a garbage mark in
the same cycle. The full flag toward ``cq`` is also a register, loaded with
the compare for the count after the push, the claim and the release. The
end RAM reads at a copy of the release slot that has no reset, so that its
address pins do not load ``rel_slot_q`` and synthesis does not merge the two.

The slot, the record and the link are written in the push cycle. The end
granule of a chunk is formed one cycle later from registers, and the end is
written to the end RAM, together with the consumed mark of a chunk that is
not linked, one cycle after that from flops. The completion checks take
most of the push cycle, and the end add with the load of the end RAM inputs
does not fit behind them at 360 MHz. A chunk is released only after it is
marked consumed, so its end is always written before it is read.

The following assertions check the slot count and these registers.

===========================  ==================================================================
Assertion                    Check
===========================  ==================================================================
``a_ring_slots_fit``         the chunks held and the claimed completion fit in ``CHUNKS``
``a_ring_push_claimed``      every push was claimed in the cycle before
``a_ring_full_no_credit``    the full flag is high only while the ring credit is zero
``a_ring_head_consumed``     the head register equals the consumed mark at the release pointer
``a_ring_pop_same``          the release equals the one formed from the count and the mark
``a_ring_full_reg``          the full flag equals the compare of the chunks held and claimed
``a_ring_end_addr``          the end RAM's address copy equals the release slot at each release
===========================  ==================================================================

6 Read data and R responses
===========================

The R side walks the read bursts in request order, except where section 6.1
lets one pass. For each entry it waits
for the outcome and, if the entry has data and no RO attribute, for
``p_retired`` to reach the stamp of its last completion, through the
entry's ordered flag or its live compare (section 4.1).

Each walk step issues one ring read of up to 32 DWs that stays inside one
chunk, one 128-byte line and one ring read. Two cycles later the data is
rotated into place at the AXI address and merged into the line. A line
leaves when it is full or at the end of the burst. Lines go through an
8-deep response FIFO and a 4-deep data FIFO, and the beat emitter repeats a
line for every narrow beat that falls in it. An entry in error skips its
ring reads and walks its chunk list only to mark the chunks consumed.

The size of a walk step is the least of the DWs left in the chunk, the
room left in the line, the room left in the ring read and the DWs left in
the entry. The four are compared in parallel, the chunk end, entry end and
line close flags each test whether their own limit is the least, and the
step size only selects it (assertions ``a_walk_take``, ``a_walk_ends`` and
``a_walk_close`` compare them with the chained minimum).

Each R beat carries the response of the last entry in error that supplied
its line, or OKAY. A burst split into several TLPs can therefore return
OKAY beats with good data ahead of its error beats. AXI allows a different
response on every beat of a burst, and giving the whole burst the error
would hold its first beat until every TLP of the burst has its outcome,
which adds the time of the slowest completion to every split read. The
response is therefore kept per beat, and a master that needs one status per
burst must combine the beat responses itself.

6.1 Held reads
--------------

A read burst that waits for an entry is moved out of the way when something
else could go ahead, which is another burst behind it in the request list
or a burst already held. The walker writes the burst record into one of 512
held slots, links the burst's entries behind it by tracker index and goes on
with the next burst. Entries still in the entry list are linked one a cycle,
and the walker serves nothing in those cycles. The held bursts of each AXI
ID form one list in request order, kept as a head slot, a tail slot and a
ready flag per ID and a next slot per held slot.

A burst that has sent nothing to the R side is parked at the tail of its
ID's list, once all its entries have been issued. A burst of an ID with a
held burst, error bursts included, follows it into the same list before its
first line, so responses of one ID, DECERR for an unmapped TC among them,
leave in request order. A held burst that has sent nothing and waits again
for a later DW of its first line is put back at the head of its list
unchanged, without a break.

A burst that has sent lines and waits for a later entry is set aside. A
read split at MRRS whose second TLP is answered late is the common case.
The burst is set aside on a line boundary, once its lines so far are closed
and, for a burst from the request list, all its entries have been issued.
The rest of the burst, from that line to its end, becomes a record of its
own with the lines and beats still owed, and goes to the head of its ID's
list, because every held burst of that ID is younger. A break is queued
behind the burst's last line. The beat emitter ends the R record of the
burst at the break, without a beat and without RLAST, and the rest of the
burst later starts a new R record on the same ID. R beats of other IDs can
therefore come between the beats of one burst, as AXI allows, while the
beats of each ID stay in order. A break takes one cycle of the beat emitter.

Memory reads are cut at MRRS-aligned addresses, which are line boundaries,
so only the last entry of a memory read can end inside a line. An I/O or
configuration burst of more than one DW has one entry per DW, and most of
these end inside a line. Such a line is checked before it is walked. An
entry that is ready and ends inside its line, other than the last entry of
the burst, is only noted, and the walker looks up the next entry. When the
entry that closes the line or ends the burst is ready as well, the walker
goes back to the first entry of the line through the links and walks the
noted entries in the usual way. No data of a line is merged while one of
its entries can still wait, so every wait finds the burst at the start of
a line, where it can be parked or set aside. The entries of a check pass
are linked as they are looked up. A burst moved during a check pass keeps
the first entry of the line in its slot record, and the probe looks up the
entry that the burst waited on. A line whose first entry closes it or ends
the burst needs no check, so memory reads and one-DW reads have no check
pass. A check takes two cycles for each DW of the line in addition to the
walk.

The noted entries are walked at once when the next entry of the line is
the cut entry of a burst that lost its link state, or when it has not been
issued yet and the noted entries alone fill the VC0 share of the tracker
entries (``VC1_SHARE.entries`` with ``vc1_en`` set, Register Map, section
8.3). A cut then ends the burst with its error lines after them, so that
every noted entry is released. With the share full, the next entry can only
get a tag that a noted entry frees. The line is then walked as far as it
goes, and a wait for a later DW of that line keeps the walker until the DW
has its outcome. Any other entry that has not been issued is waited for
with nothing merged. No read is held while a burst with entries still to
issue is walked, and no younger read issues ahead of it, so the wait keeps
no other read from the walker, and every other tag is freed without the
walker, at the end of its quarantine for example. The count of noted entries is compared with the share through a
register, which delays an early walk by one cycle.

In the cycles in which the walker does not look up its own entry, the
lookup reads the entry that one list head waits on, for a head that is not
known ready, one ID at a time in turn. A head becomes ready when that entry
is ready, and a head without entries (an error burst) is ready at once. Any
ID with a ready head is chosen in turn, and its head is picked one cycle
later into a four-deep stage ahead of the walker. A pick, or a burst set
aside or put back to the head of the probed list, cancels the result of
the lookup. Bursts in the
stage are taken first. Otherwise the next burst of the request list is
taken if its ID has nothing held. While anything is held, a burst with
entries is taken from the request list only once all its entries have been
issued, because a burst that still waits for ring space must not keep the
walker from held reads whose release frees it.

A picked burst may be set aside or put back again, so outside containment its ID is not
chosen again until one cycle after the walker has left it. The next held
burst of the same ID is therefore taken a few cycles after the one before
ends rather than straight after it. During containment every held head is
chosen, ready or not, one ID after another, and every burst emits its
remaining lines at one line a cycle. A burst that follows a held one of its
ID is still moved behind it. The R side record of a burst is queued with
its first line rather than when the burst is taken, so a parked burst has
none.

A held burst is served a few cycles later than the walker would take it
from the request list (the lookup, the pick, the slot read and the entry
lookup of the walker).

The following assertions and cover points check the held lists and the R
order.

=================================  ===========================================================
Check                              Event or rule
=================================  ===========================================================
``a_r_id_order``                   the first beat of each R burst belongs to the oldest open
                                   burst of its ID, by length and start, over the last eight
                                   of each ID
``a_r_id_some``                    an R beat goes only on an ID with an open burst
``a_r_rest``                       an R record that starts while its ID has a burst open
                                   starts on a line and holds exactly the beats still owed
``a_r_brk_open``                   a break ends an R record that has sent beats, not RLAST
``a_brk_started``                  a break is never the first line of an R record
``a_park_first``                   a burst is parked only before its first line
``a_aside_line``                   a burst is set aside only on a line boundary, with lines
                                   and 1 to 256 beats left
``a_aside_alone``                  no pick of an ID is pending while a burst of it is set aside
                                   or put back
``a_aside_flight``                 a held burst set aside or put back still has its ID marked
                                   picked
``a_requeue_checked``              a held burst is put back only during a check pass
``a_check_lane``                   the lane stays the same through a check pass
``a_line_first``                   outside a check pass the first entry of the line is the
                                   walker's own
``a_walk_ready``                   every entry of a walk pass is ready
``a_taken_checked``                an entry that ends inside its line, other than the last of
                                   the burst, is released only in a walk pass
``a_wait_line``                    a burst that has sent lines waits only at a line start,
                                   unless its line was walked before its next entry was issued
``a_emit_before_end``              every burst has its R side record before its last entry
``a_hold_free``                    a burst is held only into a free slot
``a_hold_tail``                    a burst joins a list only behind a used tail slot
``a_hold_link``                    a held burst has entries exactly when the walker moved it
``a_pick_used``                    a pick takes a used slot of a held ID
``a_pick_ready``                   a pick takes a ready head, or any head during containment
``a_pick_head``                    a pick takes the head of its ID's list
``a_single_flag``                  the single flag of each ID equals head equal to tail
``a_follow_held``                  a burst that follows a held one has entries
``a_main_after_held``              a burst is taken from the request list only with the stage
                                   empty
``cov_read_parked``                a read parked for a wait
``cov_read_follows``               a read parked behind a held read of its ID
``cov_error_follows``              an error burst held behind a held read of its ID
``cov_read_aside``                 a read from the request list set aside after its first line
``cov_held_aside``                 a held read set aside again
``cov_aside_before_held``          a read set aside ahead of held reads of its ID
``cov_aside_moves``                a read set aside with entries moved from the entry list
``cov_brk_popped``                 a break ends an R record
``cov_walk_pass``                  a line walked after its check pass
``cov_check_parked``               a read parked during a check pass of its first line
``cov_check_aside``                a read set aside during a check pass
``cov_held_requeued``              a held read put back at the head of its list before its
                                   first line
``cov_held_served``                a held read served
``cov_held_passes_id``             a held head picked while another ID's head waits
``cov_held_next_of_id``            a held head picked with more held reads of its ID behind it
``cov_probe_cancelled``            a lookup result dropped because its head changed
``cov_pass_held``                  a read taken from the request list while reads are held
=================================  ===========================================================

The following cover points are placed in the completion side.

=================================  ===========================================================
Cover point                        Event
=================================  ===========================================================
``cov_all_tags_busy``              All 256 tracker entries are busy
``cov_ring_fully_reserved``        The ring credit is zero
``cov_cpl_meets_timeout``          A valid completion is in the completion stage in the cycle the
                                   scan visits its entry with the timeout due
``cov_poisoned_last_at_timeout``   The same, for the poisoned last completion of a split read
=================================  ===========================================================

7 Timeout and containment
=========================

A coarse timer ticks every 1,024 cycles. The scan visits one entry per
cycle. The tick of the next entry to visit is read into a register one
cycle ahead, taking the tick of an entry allocated in that cycle directly,
so the age subtract and the timeout and quarantine compares start from
flops. An entry without an outcome whose age since AXI acceptance is at
least ``cpl_timeout`` ticks gets SLVERR and raises ERR_CPL_TIMEOUT, and if
its request has not left, it is cancelled on ``np_cancel``. A value of zero
disables the timeout. The scan never waits, so it comes round to every entry
once in 256 cycles, and an entry gets its timeout at most 256 cycles after
the tick at which it falls due, whatever completions arrive.

When the completion stage works on the entry under the scan in a cycle in
which its timeout is due, the completion is applied first. If it gives the
outcome, that outcome stands and no timeout is taken. Otherwise its data is
linked to the entry and the timeout is taken in the same cycle, so the read
ends with SLVERR. An entry therefore never gets two outcomes, and a
completion that arrives after the timeout finds the outcome known and is
counted as unexpected.

While ``ctm_i.active`` is high, the AR and AW registers take addresses only
in open cycles, and an AR and an AW can both be taken in the same open
cycle. Both ready outputs are held low from the first cycle of
containment until ``drained_o`` has been high for one cycle, then raised
until the next handshake on either channel, after which both are held low
again until ``drained_o`` rises. Containment can end only in a cycle in
which it sees the unit drained, and no address is taken in such a cycle,
so a stream of addresses one a cycle cannot postpone the end. A request
taken in an open cycle is answered with SLVERR as below. With the W beats
offered without gaps and ``s_axi_bready`` and ``s_axi_rready`` high, a write
of B beats taken in open cycle O has its B handshake in cycle O + B + 6 and
``drained_o`` is high again in O + B + 7, and a read has its last R beat in
O + B + 8 and ``drained_o`` high in O + B + 9. A burst that crosses a
64 KiB boundary takes two cycles more in the decode. Assertions in
``frp_ob_tracker`` check the rule: both ready outputs are low while the
hold is on, the hold is on in the first cycle of containment and stays on
until ``drained_o``, both are low in the cycle after a handshake during
containment, and ``drained_o`` is low in any cycle an address is taken.

While ``ctm_i.active`` is high, completions are dropped, the outputs to the
transmit queues are held low and their contents dropped, every entry is
treated as answered with SLVERR, and the R side emits the remaining lines
of every burst at one line per cycle. Requests of both VCs are answered
this way. The held lists are served first, every held head counts as
ready, and the owed R beats of both VCs together stay within 448, so the
bound of 512 cycles holds as with one VC. ``ctm_i.clear`` returns all state to
its reset value. ``drained_o`` is high when no request is queued, no entry
waits for its outcome and no R or B response is pending. An address being
taken on AR or AW in the same cycle, and a read burst still in the RAM of the
burst queue (two cycles before it shows at the queue's output), also hold it
low, because containment clears in the cycle after it sees the unit drained
and the clear would drop that request without a response. No address is
taken in the cycle of ``ctm_i.clear``.

8 Performance
=============

The figures below were measured with the unit testbench run script, or are
set by construction where marked.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
     - Source
   * - AR handshake to ``ob_np`` valid
     - 3 cycles
     - construction
   * - ARVALID to AR handshake, AR register free
     - 0 cycles while the counts have room for the largest read, else 1
     - construction
   * - read TLPs issued
     - 1 per cycle
     - construction
   * - posted 256-byte write TLPs, aligned to 128 bytes
     - 0.5 per cycle
     - construction
   * - completions handled
     - 1 per cycle
     - construction
   * - containment to last of 448 R beats, RREADY high
     - 453 cycles
     - unit testbench

Read data throughput is not a stated target. The walker spends two extra
cycles per chunk to fetch its record, so reads split on the RCB return
data more slowly than reads answered by one completion.

9 Decisions
===========

The plan left the following points open.

.. list-table::
   :header-rows: 1

   * - Point
     - Decision
   * - I/O and configuration bursts of more than one DW
     - cut into one-DW requests
   * - CRS on a configuration request
     - all ones with OKAY for a read when ``cfg_ur_ones``, otherwise SLVERR
   * - byte enables with holes
     - split so that every multi-DW TLP has contiguous enables
   * - burst leaving its window
     - DECERR
   * - ``cpl_timeout`` or ``quarantine`` of zero
     - timeout disabled, or freed on the first scan visit
   * - RO on a completion
     - honoured only when ``ro_en`` is set
   * - response codes of a split read
     - per beat, from the entry that supplied it
   * - index release
     - also waits for the R or B side to take the result

10 Verification status
======================

The unit testbench drives random reads and writes of every size and
alignment with random R, B and transmit backpressure, answers requests with
its own completer model that splits completions on the RCB at random, and
checks read data and written bytes against a pattern and a byte map of its
own. It also covers configuration reads answered with UR, configuration
writes, window misses, a completion timeout followed by the late
completion, SLVERR while DL_Up is low, 256 outstanding reads answered
during containment, and traffic after ``ctm_i.clear``, with 10-bit and
8-bit tags. Four seeds pass with assertions on.

The second VC was checked at the top level only, on a build in which the
neighbouring units do not yet have their VC1 ports and the top ties their
VC1 side idle (VC1 state ``VC_OFF``, VC1 queue ready low, VC1 retired count
and ring return zero). On it, 240 of the 242 top-level tests and both
reduced-size tests pass with VC1 disabled. The two that fail,
``test_regs_ctm.regs_write_strobes`` and ``test_regs_ctm.regs_unmapped_pslverr``,
are register block checks of the new VC registers and error bits, and fail
in the same way without the tracker changes. The table proofs
(``tracker.sby``, tasks ``proof`` and ``order``) pass with both VCs given
the same retired count, and the harness simulation passes on two seeds. In ``test_cpl_ring_hold.split_read_held_while_ring_laps`` the 133
reads issued behind the held read R255 now all return before R255's
second completion is sent, where before none did. ``test_tl_review.containment_256_reads``
measures 455 cycles and ``test_tl_outbound.read_latency`` 10 cycles, as
before.

The top-level VC tests (``test_vc_rules``, ``test_vc_targets`` and
``test_vc_modes``) were then run on the integration in which the transmit
queues, link control and the inbound bridge have VC1 and the receive
buffers do not yet. Their completion queue marks every completion VC0, and
the top returns every unused reservation to the VC0 ring.
``test_vc_rules.vc_unnegotiated_tc_in_id_order`` passes its checks of the
DECERR responses in ID order, of the TLPs sent and of the VC_UNMAPPED count,
and stops afterwards at the partner's VC1 negotiation, which waits for VC1
UpdateFCs of the receive buffers. ``vc1_idle_throughput_both_ways``,
``vc1_idle_throughput_under_errors``, ``vc1_idle_read_latency`` and
``vc1_idle_write_latency`` pass with VC1 enabled and TC0 traffic. Every test
that sends a VC1 read stops on ``a_ring_credit_range`` of the VC0 ring or on
``a_cpl_vc``, both caused by the receive side without VC1. The VC1 ring, VC1
read data, the held lists with VC1 reads and the entry and beat shares
under load have therefore been exercised by no passing simulation. The top
does not yet include ``vc1_idle_o`` in the VC1 idle that it gives link
control and the register block.

The following were not run at unit level: completions with bit errors in
Byte Count, Lower Address and Tag, four one-DW completions per beat,
poisoned completions, the race of a poisoned last completion with its
timeout (covered only by the assertion that forbids two outcomes), NP
credits withheld past the timeout with cancel and reuse, and the inbound
ordering stamp.

Synthesis of the unit alone at the slow corner (``make synth-unit
UNIT=ob_tracker``) meets the 2.78 ns clock by 7.5 ps, on the path from
the configuration registers into the ECAM window's last byte register of
the write decode (``u_wr_req.u_decode.ecam_last_q``). Synthesis sizes and
restructures paths only until they meet the clock, so paths with slack to
spare can show more levels than their logic needs, and the results of this
target move between runs on small RTL changes. A run on the same write
path, with only the B side different, built the line offset subtract of
the write side (``u_wr_req.cmd_q`` to ``u_wr_req.line_off_q``) as a ripple
of full adders with 55 levels and missed by 18.6 ps. The final run gives
44 levels and +301 ps there, and the run before the change 30 levels and
+560 ps.

The summary of the target lists only the worst paths of each module. The
following table therefore gives the paths that were restructured for
depth, each timed by start and end on the netlist that the target wrote,
before the change and on the final RTL. Timed this way the netlist before
the change shows -16 ps into the realigner's output FIFO, which the summary
of the same run does not list as failing.

=============================================================  ======  ======  ======  ======
Path                                                           Levels  Slack   Levels  Slack
                                                               before  before  after   after
                                                                       (ps)            (ps)
=============================================================  ======  ======  ======  ======
``u_ring.rel_slot_q`` to ``u_ring.consumed_q``                 21      +404    10      +822
``u_rdata.lane_q`` to ``u_ring.consumed_q``                    32      +594    18      +793
R-side walker to ``u_rdata.dw_left_q``                         39      +437    30      +574
R-side walker to ``u_rdata.ck_left_q``                         35      +639    24      +1,010
R-side walker to ``u_rdata.lines_left_q``                      37      +550    28      +947
B-side entry list to ``u_bresp.u_entries.count_q``             35      +419    29      +877
B-side lists to ``u_bresp.u_bursts.count_q``                   31      +700    28      +847
Write segment search to ``u_wr_req.u_np_out``                  40      +388    19      +841
Write segment search to the realigner's ``acc_q``              29      +94     24      +165
Write segment search to the realigner's output FIFO            33      -16     25      +107
=============================================================  ======  ======  ======  ======

The following paths of the unit remain above about 30 levels on the final
RTL. The write segment search feeds the posted header FIFO
(``u_wr_req.u_p_out``, 41 levels, +231 ps), the open TLP length
(``u_wr_req.tlp_dw_q``, 38 levels, +378 ps) and the realigner fill (34
levels, +526 ps). Before the change these three had 31, 31 and 29 levels
with +354 ps, +652 ps and +661 ps, so they grew with the change, although
the realigner overflow no longer follows the segment length. The ring credit takes the read admission of the read
side (``u_rdata.u_bursts.stored_q`` to ``u_ring.credit_q``, 37 levels,
+515 ps) and its own sum of four terms (``u_ring.credit_q`` to itself, 37
levels, +579 ps). The timeout scan reaches the free list of the table
(``tick_scan_q`` to ``u_table.u_free.count_q``, 41 levels, +427 ps).
Placement and routing were not run on this RTL.

With one chunk slot per granule the same target gives the figures below,
on the RTL before and after the change. The ring RAMs grow from 16 to 32
register files each.

.. list-table::
   :header-rows: 1

   * - Figure
     - 1,024 slots
     - 2,048 slots
   * - cells
     - 225,564
     - 234,080
   * - registers
     - 50,013
     - 51,615
   * - area (um2)
     - 46,362.2
     - 58,560.3
   * - register files (``fakeregfile_64x64``)
     - 56
     - 104
   * - netlist slack (ps)
     - +63.3
     - -721.0
   * - failing endpoints
     - 0
     - 384
   * - layout estimate (ps)
     - +0.4
     - +30.3

Every failing endpoint is an address pin of the record and link RAMs,
reached from the ``ctm_i`` port in 3 levels. The last cell drives the 64
register files of both RAMs with no buffer, because synthesis does not
buffer these nets, and takes most of the path. The layout estimate, which
buffers them, meets the clock. The end RAM reads at its own copy of the
release slot (``u_ring.end_raddr_q``). With ``u_ring.rel_slot_q`` driving
its 32 register files directly, a run missed by -459.8 ps into
``u_ring.head_consumed_q`` (19 levels), by -122.9 ps into
``u_ring.consumed_q`` and by -119.3 ps into ``u_ring.full_q``, all behind
one inverter of 1,242 ps on that net. Placement and routing were not run
on this RTL.

The write burst queue was a shift register, so the end of a burst drove
the load enable and the slot select of every entry bit. In the whole-design
run C of the Implementation document (section 2.7) that path
(``u_wr_req.open_seg_q`` to ``u_wr_req.cmd_q``, 25 levels) missed by
-41.8 ps. The entries are now written only by the decode, at the tail
pointer, and read at the head pointer (section 2.4). The ring credit and
the read page showed the same kind of fault. Their RTL forms the sums
ahead of the late select, but synthesis gated an operand with the
admission and built a ripple subtract behind it, and folded the TLP issue
into the page adder. Both sums (``u_ring.credit_keep``,
``u_ring.credit_take``) and the page step (``u_rd_req.page_step``) are now
kept as nets.

The following table gives three unit runs (``make synth-unit
UNIT=ob_tracker``, 2 threads): on the RTL before these changes, with the
queue change alone and with both changes. Each cell gives the levels and
the slack in ps. The named paths are timed by start and end on the netlist
that each run wrote, as in the table above. The unit run does not
reproduce the whole-design miss, so the queue change is shown here by the
path that it removes, and the whole-design figure is that of ``make
synth`` on the release RTL.

=========================================================  ============  ============  ============
Figure or path                                             Before        Queue         Both
=========================================================  ============  ============  ============
Netlist slack (``wns_ps``)                                 31, +119.4    35, +90.2     30, +77.2
Layout estimate                                            +3.6          +19.7         +19.9
Worst register path of the unit                            40, +333.1    35, +90.2     30, +77.2
Worst register path into ``u_wr_req``                      29, +350      34, +315      30, +77.2
``u_wr_req.open_seg_q`` to ``u_wr_req.cmd_q``              24, +677.2    none          none
Worst path into ``u_wr_req.cmd_q``                         30, +616.3    5, +1,443.3   5, +1,477.4
``u_wr_req.pos_q`` to ``u_ring.credit_q``                  41, +570.8    39, +589.5    21, +1,246.1
``u_wr_req.pos_q`` to ``u_rd_req.page_q``                  41, +481.3    38, +625.5    21, +1,245.2
Worst path from ``u_wr_req.open_seg_q``                    17, +350.4    23, +255.4    23, +125.4
``u_wr_req.cmd_head_q`` to ``u_wr_req.line_off_q``         none          34, +315      38, +149.5
=========================================================  ============  ============  ============

The netlist slack of the first run starts at the ``ctm_i`` port and ends
in ``u_rd_req.page_q``. The worst register path of the first run is the
timeout scan into the table's free list (``tick_scan_q`` to
``u_table.u_free.count_q``) and of the second run the same scan into the
table's busy flags (``u_table.busy_q``). Neither change touches the scan. In the last run the worst path of the unit is the open TLP length
into the posted header FIFO (``u_wr_req.bw_q`` to ``u_wr_req.u_p_out``),
whose RTL is the same in all three runs. It starts at the window's first
DW, and synthesis built the sums of ``joined_at`` as ripple adders whose
shared bits drive 58 and 37 loads through inverters of drive 2 and 1.
The same family had 41 levels and +231 ps in an earlier unit run and
missed by -242 ps in the whole-design run B, so its margin depends on the
run.

In the whole design the head select of the queue sat in front of the line
offset sum and the page sum of a promoted burst, and the run on that RTL
missed by -300.6 ps at 39 endpoints, from ``u_wr_req.cmd_head_q`` to
``u_wr_req.line_off_q`` (44 levels) and to ``u_wr_req.seg_page_q`` (46
levels). Three changes were then made to the write path, each measured
with ``make synth`` (4 threads) on the whole design:

1. The line offset and the page are summed for both entries of the queue,
   and the head pointer only selects the sums (section 2.4).
2. The open TLP's length sums add the length register to the span from the
   window's first DW, whose index is kept in the window register. Before,
   one open length term, built from the encoded first DW, drove all 32
   sums through two inverters of drive 1 with 24 and 34 loads.
3. The position register is no longer set at the end of a beat. A flag
   marks the first segment of a beat instead, so the beat end selects one
   bit rather than 32.

The following table gives the runs after each change. Each path cell gives
the levels and the slack in ps, and a dash marks a path that is not among
the 2,000 worst endpoints of the run.

=========================================================  ============  ============  ============
Figure or path                                             Change 1      Changes 1-2   Changes 1-3
=========================================================  ============  ============  ============
Netlist slack (``wns_ps``)                                 -199.5        -32.2         +220.7
Failing endpoints                                          16            32            0
Layout estimate (``estimate_slack_ps``)                    +2.1          +11.6         +75.3
Synthesis check                                            failed        passed        failed
Worst path into ``u_wr_req.u_p_out``                       33, -199.5    24, +242.4    25, +372.6
Worst path into ``u_wr_req.pos_q``                         29, +254.5    28, -32.2     --
Worst path into ``u_wr_req.tlp_dw_q``                      29, +75.1     --            --
Worst path into ``u_wr_req.line_off_q`` or ``seg_page_q``  --            --            --
Worst path into ``u_wr_req.bw_q``                          --            27, +215.2    26, +220.7
=========================================================  ============  ============  ============

The worst path of the first run starts at the window's first DW
(``u_wr_req.bw_q``). In the later runs the worst paths into the posted
header FIFO, into ``u_wr_req.pos_q`` and into ``u_wr_req.bw_q`` start at
``u_wr_req.open_seg_q``. In the last
run the worst path of the whole design is the segment search into the
window register (26 levels), and every endpoint of the tracker has at
least 220 ps of slack. The 2,000 worst endpoints of the runs end at
+352.0 ps, +383.4 ps and +430.3 ps. A second run of ``make synth`` on the RTL of
the last column gave the same figures and the same check findings.

The check of the first and the last run failed on nets outside the
tracker. In the receive buffer (``u_rx_buf``) one net in the first run and
two in the last drive six register files each from a cell of drive 1
(``OAI21x1``). The receive buffer RTL is the same in all three runs, and
the second run passed the check.

The proofs of the tracker (``make formal-job-tracker`` and ``make
formal-job-tracker_order``) read only the entry table, so these changes are
checked by the assertions of the write path in the top-level tests and not
by a proof.
