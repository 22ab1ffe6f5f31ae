=================
Receive buffers
=================

1 Design
========

The receive buffers (``frp_rx_buf``) take the checked receive beat and hold
received TLPs in three queues: posted (memory writes and messages),
non-posted, and completion headers, with the posted payload and the
completion data in two payload rings. Up to five TLPs can end and five can
start in one beat, and every beat is taken, because the receive path has no
backpressure.

A TLP is written from its start into free space and becomes visible only
when its end arrives with ``eop_ok``, without ``eop_drop``, within the
advertised credits and with room for all of its payload and header. A
completion must also pass the early completion check of section 3, which
compares it with the request it answers before its data is committed to the
completion ring. A TLP that
is not kept leaves the write pointers where they were, so its data is
overwritten by the next TLP, and a kept TLP refused at the commit gives its
ring space back (section 2.2). Speculative writes never pass the oldest unread
granule of the posted ring, nor ``ring_release_i`` in the completion ring, so
duplicates and TLPs with a bad LCRC never overwrite queued data.

Each virtual channel has its own posted and non-posted header queues,
posted payload ring, completion ring and credits. Only the completion header
queue is shared. The front and the commit stage are built once per VC. Both
copies see every TLP of the beat for the framing, and each files the TLPs of
the other VC under no queue, so the two VCs share no ring, write port, credit
counter or queue place, and a full queue of one VC never stops the other.
The VC of a TLP is the checker's ``sop_vc`` at its start and ``eop_vc`` at
its end, which always agree (TLP Checker, section 4.1).

Each TLP's payload starts on a 16-byte granule. Its granule count is
ceil(Length / 4), which equals its data credits, so the 1,024-granule posted
ring holds exactly the 1,024 advertised PD credits, and the 512-granule
posted ring of VC1 its 512.

The following table lists the modules of the unit.

==========================  ===========================================================
Module                      Function
==========================  ===========================================================
``frp_rx_buf``              Unit top with the payload rings, header queues and status
``frp_rx_buf_pkg``          Sizes, stage records and the granule count function
``frp_rx_buf_cpl_check``    Early completion check against the open tags
``frp_rx_buf_front``        Stages A and B, with framing, payload runs and allocation, one per VC
``frp_rx_buf_commit``       Room and credit compares, commit and queue placement, one per VC
``frp_rx_buf_ring``         DW-banked payload ring with granule-aligned reads
``frp_rx_buf_hdrq``         Flop header queue for the posted headers, jobs and requests
``frp_rx_buf_cplq``         Completion header queue in banked RAM
``frp_rx_buf_pread``        Posted payload reader towards the bridge
``frp_rx_buf_np_age``       Stamp ageing of the non-posted requests
``frp_rx_buf_cpl_age``      Stamp ageing of the completions by queue marks, one per VC
``frp_rx_buf_credit``       Credit returns of dropped, popped and read TLPs, one per VC
``frp_rx_buf_fc``           Credit counters and UpdateFC requests, one per VC
==========================  ===========================================================

1.1 Ports of the Second VC
--------------------------

The following table lists the ports that are per VC or that VC1 adds. A port
given as ``[VCS]`` is an array indexed by ``vc_e``, and ``[VCS][FC_TYPES]``
is indexed by VC and then by flow control type. The other ports are those of
the single-VC unit.

==============================================  =========  ============================================================
Port                                            Direction  Content
==============================================  =========  ============================================================
``vc1_state_i``                                 in         State of VC1 from link control (``vc_state_e``)
``pq_valid_o``, ``pq_ready_i``, ``pq_o``        out, in    Posted headers of each VC ``[VCS]``
``pqd_valid_o``, ``pqd_ready_i``, ``pqd_o``     out, in    Posted payload of each VC ``[VCS]``
``npq_valid_o``, ``npq_ready_i``, ``npq_o``     out, in    Non-posted headers of each VC ``[VCS]``
``cq_o.vc``                                     out        VC and ring of the completion at the head of the shared queue
``ring_rd_vc_i``                                in         Ring read by ``ring_rd_i``, one read a cycle over both rings
``ring_release_i``                              in         Oldest granule still needed in each ring ``[VCS]``
``resv_return_o``                               out        Reservation returned to each ring ``[VCS]``
``updfc_req_o``, ``updfc_credit_o``             out        UpdateFC request and credits allocated ``[VCS][FC_TYPES]``
``updfc_sent_i``                                in         UpdateFC sent ``[VCS][FC_TYPES]``
``vc1_idle_o``                                  out        Nothing of VC1 held (section 7)
==============================================  =========  ============================================================

The read data of ``ring_rd_data_o`` comes from the ring that ``ring_rd_vc_i``
named two cycles earlier.

2 Pipeline
==========

The following table lists the pipeline stages after ``rx_chk_i``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - A
     - ``frp_rx_buf_front``
     - Fmt and Length fields of every start DW
   * - B
     - ``frp_rx_buf_front``
     - length and granule count of every start and end, start and end
       pairing, TLP left open, ring allocation from the end of
       every kept TLP ahead, payload run (DWs lo to hi), its DW address and
       end pointer, credits received in the beat, each ending TLP's running
       credit sum of its own type, its place in its queue and its stamp
   * - C
     - ``frp_rx_buf_commit``, ``frp_rx_buf``, ``frp_rx_buf_credit``
     - free-space and credit compares, ring writes, commit, queue writes,
       credit counts and returns

Both VCs pass the same stages in the same cycles, so VC1 adds no cycle. A
header and its payload are written at the end of stage C and can be popped
in the next cycle. From ``rx_chk_i`` to ``pq_valid_o`` is three cycles, one
more than the architecture specification (section 7) budgets for commit and
header read.

Stage A holds only a select of the start DW fields, because the inputs
arrive a third of the period late. The lengths and granule counts, with
their zero test and round-up adder, are formed from the stage A registers
in stage B, which has the margin for them.

The completion check runs beside the checker and adds no stage. It reads the
end headers from ``rx_tlp_i``, the checker's input, two cycles before the
same beat reaches ``rx_chk_i``, and its verdict enters stage A with the
checker's drop flags.

2.1 Commit Stage
----------------

Stage C decides the commit of every ending TLP from flags formed directly
from registers: the room in its payload ring, the header slots left in its
queue and the credit limit of its type. The room and credit tests are
compare trees on the pointer bits rather than a subtraction followed by a
test of its result, because synthesis builds the subtraction as a ripple of
full adders. Each queue takes its entries from its own commit decisions
only, so the room of the completion ring does not reach the posted and
non-posted counts.

The commit decisions are the late signals of the stage. The next write
pointer and count of each flop header queue, the posted count that gives
the stamps and the discard count are formed from their registers for every
number of pushes from zero to five, and the decisions only select one of
them. The pushes of a queue are packed from place 0, so the push count is
the place where they end and no adder follows the decisions.

The completion header queue works the same way on the takes of both VCs.
Each commit stage passes its completion takes by queue place, and the VC1
takes are shifted behind the kept VC0 completions of the beat
(``cq_base``), which stage B gives early. Because a refused VC0 completion
stops every VC1 completion, the joined takes are packed from place 0. The
queue's write enables come from them directly, and its write pointer,
count and unfetched count, as well as the count of VC1 completions held,
are picked from the forms for every push count.

The following table lists the assertions that check each select or compare
tree against the form it replaces.

=========================  ===========================================================
Assertion                  Check
=========================  ===========================================================
``a_hdrq_wr_ptr_step``     Next write pointer of a header queue is the pointer plus
                           the push count
``a_hdrq_count_step``      Next count is the count plus the push count, less the pop
``a_rxb_p_count_step``     Next posted count is the count plus the posted commits
``a_rxb_discard_step``     Discard count is the posted queue count plus the posted
                           commits
``a_rxb_posted_packed``    Posted takes are packed from place 0
``a_rxb_takes_match``      Non-posted and payload job takes match their commits
``a_rxb_fit_tree``         Ring room by compare tree equals the subtraction form
``a_rxb_credit_tree``      Credit limit by compare tree equals the subtraction form
``a_rxb_cq_push_split``    VC1 completions are pushed only behind every kept one of VC0
``a_rxb_cpl_takes_match``  Completion takes by place match the completion commits
``a_rxb_cq_push_places``   Joined queue takes match the commits of both VCs
``a_rxb_cq1_count_step``   Next VC1 completion count is the count plus the VC1 takes,
                           less the VC1 pop
``a_cplq_push_packed``     Completion queue pushes are packed from place 0
``a_cplq_wr_ptr_step``     Next completion queue write pointer is the pointer plus the
                           push count
``a_cplq_count_step``      Next completion queue count is the count plus the push
                           count, less the pop
``a_cplq_unfetched_step``  Next unfetched count is the count plus the push count, less
                           the fetch
``a_front_start_gran``     A start's granule count is nonzero exactly when it has data
=========================  ===========================================================

Each ring must hold exactly half the range of its pointer for the room test,
and elaboration stops with an error otherwise.

2.2 Refused TLPs
----------------

Stage B places every kept TLP in its ring before the commit stage knows
whether it is taken. When the commit refuses a kept posted TLP or completion
(a receiver overflow), it sets that ring's allocation pointer back to the
end of the last TLP it committed, which is the base of the first TLP
refused, so the ring holds only committed payload. The TLPs committed to a
ring in a beat are a prefix of its kept TLPs, so the pointer is picked by
the one-hot end of the commits, as the posted count is.

The beat in stage B in that cycle was placed from the old pointer. In the
next cycle the commit stage refuses every TLP of that beat with payload for
that ring, and these refusals do not move the pointer again. A TLP of that
ring left open behind the refusal is marked dead in the front. It writes no
more payload, takes no space when it ends, ends unkept and is counted as a
receiver overflow. A dead posted TLP has its credits returned, and a dead
completion is not logged on ``cpl_log_o``. The TLPs refused in this way
stop the kept TLPs behind them in their beat as any refused TLP does
(section 8).

The following table lists the assertions of the refusal.

=========================  ===========================================================
Assertion                  Check
=========================  ===========================================================
``a_rxb_cpl_packed``       Completion takes are packed from place 0
``a_rxb_rewind_count``     Every kept completion is committed unless the ring is set
                           back in this beat or the one before
``a_front_dead_open``      A dead TLP is always the open TLP
``a_rxb_ring_span``        No written segment ends more than twice its ring past the
                           oldest unread granule
=========================  ===========================================================

3 Early Completion Check
========================

3.1 Rules
---------

``frp_rx_buf_cpl_check`` keeps one record per tag index: open, the generation
sent, the DWs the read still owes and the ring granules it still holds in
reservation. The tracker opens a record one cycle after it takes a tag and
closes it one cycle after the request reaches its outcome, by completion or
by timeout. Every completion that ends with ``eop_ok``, without ``eop_drop``
and outside containment is checked against the record of its tag bits [7:0].
It passes when all of the following hold:

* the record is open,
* Tag[9:8] equals the generation sent (00 with 8-bit tags),
* the Requester ID equals ``ROOT_ID``,
* it arrived on the VC in which its read reserved (``eop_vc`` equals the
  ``vc`` of the record, taken from ``tag_open_i.vc``),
* its Length (zero for a completion without data) is at most the DWs owed,
* its granules, ceil(Length / 4), are at most the granules still reserved.

A completion that passes lowers both counts and is committed as before. Any
other completion is kept out of the ring and the header queue, counted as an
Unexpected Completion and logged. The first failing rule gives its kind for
the cover points (unused tag, which includes generation 00 with 10-bit tags,
stale generation, Requester ID, wrong VC, too long). A completion on the
wrong VC is discarded, so only data that fits in its own read's space in its
own ring is ever stored. A memory read owes its Length in
DWs, because the completions of a read split on the RCB carry exactly its
DWs. An I/O or configuration read owes one DW and a write owes none.

The VC of the check is found from the TC of the header and ``cfg_i.vc``
in cycle -2, like the other header fields. The TLP itself is filed under the
VC of its start (``eop_vc``), and the two differ only when the map changes
while it is received. Each VC's front is therefore told only of the passes
of reads of its own VC, and a completion that passes but is filed under the
other VC is counted as a stray, so no completion is written to a ring that
its read did not reserve in.

The check samples ``ctm_i.active`` one cycle late to keep it off the pass
decisions. A completion it passes in the first cycle of containment is still
dropped by stage B, and the clear at the end of containment resets every
record.

The check only filters. The tracker still checks every completion that
passes against its entry, in the stage serialized with the timeout scan, and
that stage alone decides the outcome. A completion that passes here after
its read has timed out is found unexpected there and counted once, by the
tracker.

3.2 Pipeline
------------

The following table gives the stages, counted against the beat's arrival on
``rx_chk_i``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - -2
     - tag, generation, Requester ID compare, VC of the TC, Length and data
       link accept of every ending TLP from ``rx_tlp_i``, registered
   * - -1
     - record read for every slot and both closes with the writes of the
       check one cycle ahead taken from their flops, index equality between
       slots and with the slots of the check in this cycle, and for every
       slot and every set of earlier slots the DWs and granules of the slot
       plus that set, and whether each set fits the record as read,
       registered
   * - 0
     - writes of the check one cycle ahead compared with every set where an
       index was shared, the remaining counts after every set formed in
       parallel, pass decisions in slot order, verdict into stage A, record
       writes and the first stray registered
   * - 1
     - record writes applied, the returned reservation of a close summed,
       header of the first stray picked from stage A of the front

Slot k is checked against what its read owes after the earlier completions
of the same read in the same beat that passed. All 31 combinations of slot and
earlier set are compared at once, so the slot order adds only a select per
slot, and no adder or compare sits behind a pass decision. The compares with
the record as read are made in cycle -1. Where a write of the check one cycle
ahead is taken, the set is compared with each of the five write flops and the
result is then picked, so the check cycle holds one compare and the selects.
The remaining counts for the record writes are formed beside the pass
decisions and only picked behind them. The writes are
applied one cycle after the check from flops, which keeps the pass decisions
off the enables of the 256 records. The record read of cycle -1 therefore
misses the writes of the two checks ahead of it (up to five count writes and
two closes each). Those of the older one are taken in cycle -1 from their
flops, and those of the newer one in cycle 0, where the index compares of
cycle -1 leave only a select. Two completions of one read in consecutive
beats see each other, as do up to five in one beat. The only inputs of the
check cycle itself are the checker's queue and drop flags, which come from
its output register.

An open is not bypassed. A completion whose record opened one or two cycles
earlier fails as an unused tag, and none can be valid, because its request
has not yet reached the link. An index is opened again only after its close
is applied. The close is applied three cycles after the outcome, and the
tracker frees an index at the earliest two cycles after its outcome, so the
open reaches the record at the earliest four cycles after it. An open wins
over a close or a count write in the same cycle, and an assertion checks that
no open finds its record still open.

Synthesis of the unit alone at the slow corner with both VCs (``make
synth-unit UNIT=rx_buf SIZE=full``) gives 365,315 cells, 120,279 um2
including the register files and 55,504 registers. The netlist meets the
2.78 ns clock with 106.7 ps to spare and no failing endpoint, and the layout
estimate meets it with 11.2 ps. The worst path, 28 cells deep, runs from the
open TLP flag of the VC0 front through the stage B allocation into the end
records. At the layout size (``make synth-unit UNIT=rx_buf SIZE=reduced``)
the netlist has 293,702 cells and meets the clock with 166.9 ps, on an output
path of the non-posted queue. The deepest path there, 36 cells, runs from
the posted ring's free pointer of VC0 through both commit stages into the
completion queue's row registers, with 318 ps to spare. The unit run places
a third of the period outside every port.

3.3 Ring space
--------------

A read reserves ring granules in the tracker's credit when it is admitted,
and the same number is written into its record. A completion takes ring
space only out of that reservation, so the ring can never hold more than the
credit has given out and a completion that passes always fits. At a close
the record's remaining granules are returned on ``resv_return_o`` of the
record's VC, two closes a cycle at most. A completion that passes after the tracker's outcome
but before the close has been applied is paid from the reservation as well,
and its chunk is released by the tracker like any other.

If a completion that passed still finds no ring or header space at the
commit, which the credit rules out for completions that follow the RCB and
can only follow a fatal error in the same beat or a flood of completions that
pass here and break the tracker's rules, it is dropped as a receiver overflow
with its header logged.

3.4 Reports
-----------

Up to five stray completions can end in one beat. Their count is passed on
``cpl_stray_o`` and the header of the first is passed on ``cpl_log_o``,
together with a completion refused at the commit, so that the tracker reports
every completion error. The tracker counts them one pulse per cycle. The
check registers which slot held the first stray, and the header is picked in
the next cycle from the copy of the beat's headers in stage A of the front,
which keeps the wide select off the pass decisions. ``cpl_log_o`` carries it
in the same cycle as before.

4 Storage
=========

The following table lists the storage.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Organisation
   * - Posted headers
     - 64 entries
     - flops in eight banks, five writes a beat
   * - Posted payload jobs
     - 64 entries
     - flops in eight banks (granule and count of each payload)
   * - Non-posted headers
     - 64 entries
     - flops in eight banks, header only
   * - Completion headers
     - 512 entries used
     - eight ``frp_ram_1r1w`` banks of 128, prefetched into a four-entry FIFO
   * - Posted payload ring
     - 16 KiB
     - 32 ``frp_ram_1r1w`` banks of 128 x 32 bits, one per DW position
   * - Completion data ring
     - 32 KiB
     - 32 ``frp_ram_1r1w`` banks of 256 x 32 bits, one per DW position
   * - VC1 posted headers and payload jobs
     - 32 entries each
     - flops in eight banks, five writes a beat
   * - VC1 non-posted headers
     - 32 entries
     - flops in eight banks, header only
   * - VC1 posted payload ring
     - 8 KiB
     - 32 ``frp_ram_1r1w`` banks of 64 x 32 bits, own tiles
   * - VC1 completion data ring
     - 8 KiB
     - 32 ``frp_ram_1r1w`` banks of 64 x 32 bits, own tiles
   * - Completion check records
     - 256 entries of 24 bits
     - flops, seven reads and eight writes a cycle

The payload rings have one bank per DW, so every DW of a beat is written
without a write mask and without holding partial granules. The payload runs
of one beat are in DW order, and the DWs between two runs (LCRC, sequence DW
and header, at least five) outnumber the at most three DWs of granule padding,
so no two runs meet in one bank. A TLP that ends unkept writes nothing in
that beat, because the TLP after it takes the same place. A read takes 32
consecutive DWs from any granule and rotates them, and the data is valid two
cycles after the request.

The flop header queues write all five entries of a beat into the next free
entries, valid or not, and advance their write pointer by the number
committed. An entry written past that number stays free and is written again
before it is used, so the writes do not wait for the commit decision.

The completion header queue needs eight banks because five completions can
end in one beat. The smallest RAM depth is 128, so the queue has 1,024 slots
of which at most 512 are used.

Each bank of the completion header queue keeps the row of its next entry in
a register, which steps by one when the bank is written. A beat writes at
most one entry in a bank, and the banks it passes over are the ones it
writes, so the register always holds the row that the write pointer gives.
The write address pins of the bank's six register files are driven from this
register and not from the write pointer and the commit count, as the macro
input rule of the Implementation document (section 1.3) requires. The
assertion ``a_cplq_row`` compares the register with the row of the written
entry on every write.

The VC1 rings are in their own tiles because a TLP of each VC can end in one
beat, and a ring shared with VC0 would need two writes in one bank.

The completion check records hold 6,144 bits, above the size at which arrays
go behind the RAM wrappers. They are kept in flops, as the tracker's entry
fields are, because every cycle reads seven records and writes up to eight.

4.1 Parameters
--------------

The sizes of the queues and rings are parameters of ``frp_rx_buf``, set from
the parameters of the same names on ``frp_root_port``. The defaults are the
full sizes of the tables above. The reduced build is the one that the layout
uses, and it also runs one top-level test in ``make test``
(``test_reduced_size``). The following table gives both.

===================  ===========  ===========  ==========================================
Parameter            Full size    Reduced      Allowed
===================  ===========  ===========  ==========================================
``PQ_HDRS``          64           16           Power of two, 16 to 64
``PQ_BYTES``         16,384       16,384       Power of two, 512 to 16,384
``NPQ_HDRS``         64           16           Power of two, 16 to 64
``CPLQ_HDRS``        512          512          512 to 1,024
``CPL_RING_BYTES``   32,768       16,384       Power of two, 8,192 to 32,768
``PQ1_HDRS``         32           16           Power of two, 16 to 64
``PQ1_BYTES``        8,192        8,192        Power of two, 8,192 to 16,384
``NPQ1_HDRS``        32           16           Power of two, 16 to 64
``CPL_RING1_BYTES``  8,192        8,192        Power of two, 8,192 to 32,768
===================  ===========  ===========  ==========================================

The advertised credits follow the sizes: PH is ``PQ_HDRS``, PD is
``PQ_BYTES`` / 16, and NPH and NPD are both ``NPQ_HDRS``, and likewise for
VC1 from ``PQ1_HDRS``, ``PQ1_BYTES`` and ``NPQ1_HDRS``. The transmit data
link sends the same values in InitFC, and the tracker's ring credit starts
at ``CPL_RING_BYTES`` / 16 granules. The counters, the queue limits, the
free-space compares and the ring row counts follow the parameters, while
the ring pointers, the stamps and the fields of the packed records keep the
widths of the full size, and a smaller ring is addressed by their low bits.
The stamp ageing of section 5.1 is unchanged, and ``PQ_HDRS`` + 2 must stay
within a sixteenth of the stamp range for its bound to hold.

A size outside the allowed range stops elaboration with a message. The lower
limit of the completion ring is the range of the 9-bit granule count of a
reservation (512 granules). The completion header queue keeps its full
depth at every size, because no credit covers it. Short reads split on the
RCB give completions of one DW, which arrive at up to 3.6 a cycle while the
tracker takes one a cycle, and 512 entries hold the backlog of the 256 tags
answered back to back. The posted ring keeps its 128 rows in the reduced build
because a smaller ring would have a single row of register files per bank,
and the reduced build is meant to exercise every structure of the full size.
The completion header queue keeps its eight banks of 128 rows at every size.
Both VC1 rings have at least 64 rows, the depth of one register-file tile, so
neither goes below 8 KiB.

5 Queues
========

The posted, payload and non-posted outputs are one group per VC, and each
VC's stamps count the posted TLPs of that VC (``p_count_q`` of its own
commit stage). The completion queue is shared, and the stamp of each
completion counts the posted TLPs of the VC it arrived on. The queue outputs
are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Output
     - Entry
     - Stamp
   * - ``pq_o``
     - posted header, ``ur`` low
     - posted TLPs queued before it
   * - ``pqd_o``
     - payload of each posted header with data, payload DW 0 in bits
       [31:0], ``last`` on its final beat
     - none
   * - ``npq_o``
     - non-posted header, ``ur`` set for a request answered UR
     - posted TLPs queued before it, or ``STAMP_AGE`` behind the posted
       count once aged (section 5.1)
   * - ``cq_o``
     - completion header, ``vc`` it arrived on, ``granule`` of its first data
       granule in the ring of that VC
     - posted TLPs queued before it, or ``STAMP_AGE`` behind the posted
       count once aged (section 5.2)

The payload stream runs independently of ``pq_o`` and may lead it. Payload
beats are read one per cycle into a four-entry FIFO. The reader takes each
payload job from its queue as soon as it arrives and holds up to four jobs
beside the one it reads.

5.1 Stamp Ageing
----------------

A non-posted request may wait in its queue while any number of posted TLPs
pass it, for example while the fabric holds the inbound bridge's read
address. Its 12-bit stamp would then fall a whole stamp range or more behind
the posted count, and the bridge's compare would wrap. The queue therefore
ages its stamps. A request is aged once its stamp is ``STAMP_AGE`` (1,280)
or more behind the posted count (``p_count_q``). At most 1,090 posted TLPs
are received and not retired (Inbound Bridge, section 2.4), so an aged
request owes no posted TLP.

Stamps rise from the head of the queue, so the aged requests are a prefix of
it. A counter holds the length of that prefix, and the request just behind
it is read through a second port of the queue and compared in every cycle.
The posted count rises by at most five in a cycle, so a request is found
aged at most five past ``STAMP_AGE`` if it was the one compared, and at most
5 x 64 past it if it waited behind 63 others, far from the 4,096 at which the
12-bit gap wraps. A head that is known aged, or whose own stamp is
``STAMP_AGE`` or more behind the posted count as it leaves, leaves with the
stamp ``p_count_q - STAMP_AGE``, which is at or behind the retired count and
within 1,280 of it. The second case covers a request that became head
behind a popped one before it was compared. Any other head leaves with its
own stamp, less than ``STAMP_AGE`` behind the posted count. The bridge therefore sees every
stamp well inside the half range that its compare resolves. The assertion
``a_rxb_np_stamp_recent`` checks this bound on every request that leaves. In
containment and at ``ctm_i.clear`` the counter is cleared with the queue.

5.2 Completion Stamp Ageing
---------------------------

A completion waits in its queue while the tracker's chunk ring is full, and
the ring stays full for as long as the fabric holds ``s_axi_rready`` low.
Posted TLPs keep arriving and retiring meanwhile, so a completion's stamp
would fall a whole stamp range behind the posted count like a request's. The
completion queue is 512 entries of banked RAM with one read port, so it is
not searched. Marks are taken instead.

Every ``CPL_MARK_GAP`` (512) posted TLPs a mark records the completions then
queued and the posted count. Every completion a mark counts has a stamp at
or behind the mark's count. Pops lower the count of every open mark. Once
the oldest mark is ``STAMP_AGE`` behind the posted count, its count becomes
the number of aged completions at the head, and the mark is closed. Up to
``CPL_MARKS`` (3) marks are open. A new mark is due only when the newest is
512 old, and three open marks then span at least 1,536, so the oldest has
already closed. Both constants are derived from ``STAMP_W``.

A completion is counted by the first mark taken after it arrives, at most
512 plus five posted TLPs after its stamp, and that mark closes at most
1,280 plus five later. A completion is therefore known aged before its stamp
is 1,807 behind the posted count, short of the 2,048 at which the tracker's
compare would wrap. Until then its own stamp is read correctly. A head that
is known aged, or whose own stamp is ``STAMP_AGE`` or more behind as it
leaves, leaves with the stamp ``p_count_q - STAMP_AGE`` as a request does.
That stamp moves forward with the posted count while the head waits on
``cq_ready_i``, so only the header and granule of ``cq_o`` hold until the
handshake, and the tracker's check ``a_cq_hs`` covers those two.
The tracker sees it as ordered on entry and keeps that in a flag (Outbound
Tracker, section 4.1). An aged completion owes no posted TLP, so it never
waits for a posted TLP received after it.

The following assertions check the marks.

==============================  ==============================================================
Assertion                       Check
==============================  ==============================================================
``a_rxb_cq_stamp_recent``       Every completion leaves at most ``STAMP_AGE`` behind the count
``a_rxb_cpl_aged_range``        The aged count never passes the oldest mark or the queue
``a_rxb_cpl_mark_room``         A mark is never due with every mark open and none closing
``a_rxb_cpl_mark_young``        The oldest mark is never more than ``STAMP_AGE`` + 4 old
``a_rxb_cpl_mark_gap``          The newest mark is never more than ``CPL_MARK_GAP`` + 4 old
``a_rxb_cpl_cover_bound``       ``CPL_MARK_GAP + STAMP_AGE + 15`` is less than half the range
==============================  ==============================================================

The marks run through containment, because the completion queue is not
flushed then, and are cleared with the queue at ``ctm_i.clear``.

Each VC keeps its own marks on its own posted count. A mark counts the
completions of both VCs queued when it is taken, and once it is ripe the
completions of its own VC among them are aged, because each of those has a
stamp at or behind the mark's. The head takes its stamp from the marks of its
own VC (``cq_o.vc``). With VC1 disabled its posted count stays at zero, so
VC1 takes no mark.

The completions of VC1 in a beat are placed in the shared queue behind every
kept completion of VC0 in that beat, counted from stage B, so their places do
not wait for the commit decisions of VC0. Both VCs keep their own arrival
order in the queue.

5.3 Other Wrapping Compares
---------------------------

The commit's receiver overflow check reads the sign of the available
credits less the credits of the beat. The available credits are the
allocated count less the received count, at most the 64 headers and 1,024
data credits advertised. A beat carries at most five TLPs of at most 256
data credits each, so the difference lies between -5 and 64 headers and
between -1,280 and 1,024 data credits, inside half of the 8-bit and 12-bit
ranges. The ageing compares
above take the unsigned difference of the posted count and a stamp or mark,
which stays below 4,096 for as long as it is compared.

6 Credits
=========

This side advertises 64 PH, 1024 PD, 64 NPH, 64 NPD and infinite completion
credits on VC0, and 32 PH, 512 PD, 32 NPH, 32 NPD and infinite completion
credits on VC1. Each VC has its own counters, returns, UpdateFC timer and
overflow check, and the rules below apply to each VC alone. The counters
are 8 bits for headers and 12 bits for data, modular. The following table gives when credits move.

.. list-table::
   :header-rows: 1

   * - Event
     - CREDITS_RECEIVED
     - CREDITS_ALLOCATED
   * - TLP accepted by the data link (P or NP)
     - 1 header, ceil(Length / 4) data
     -
   * - Accepted TLP not queued (checker drop, overflow)
     -
     - same amounts, two cycles later
   * - Posted header popped, and for a TLP with data its payload read
     -
     - 1 PH
   * - Posted payload read to its last beat
     -
     - ceil(Length / 4) PD
   * - Non-posted header popped
     -
     - 1 NPH, ceil(Length / 4) NPD

An accepted TLP that takes CREDITS_RECEIVED past CREDITS_ALLOCATED is
dropped as a receiver overflow. The check compares each TLP's running sum
from stage B with a register that holds CREDITS_ALLOCATED minus
CREDITS_RECEIVED. Returned credits reach the counters one cycle after the pop or the last
payload read, and two cycles after the commit stage for an accepted TLP that
is not queued. This only delays the UpdateFC that advertises them. The data
credits of a popped non-posted request are registered beside the other
returns and added to them after the register, which keeps the read of the
queue head off the return adder without moving the return
(``a_rxb_np_return``). An UpdateFC is requested for a type whenever
its credits are returned and at least every ``cfg_i.updfc_interval`` cycles
while DL_Up is high. An interval of 0 gives 65,536 cycles, because the timer
compares with the interval less one in 16 bits. The request is raised only while DL_Up is high, and the
completion request stays low.

The VC1 receive side is open from the first cycle of VC1 FC_INIT1, so a VC1
TLP that arrives while ``vc1_state_i`` is ``VC_INIT1`` or ``VC_INIT2`` is
counted, checked against the VC1 advertisement and queued as in ``VC_READY``.
VC1 UpdateFCs are requested only while ``vc1_state_i`` is ``VC_READY`` and
DL_Up is high, and a return before then leaves its request pending until
VC1 is negotiated. While ``vc1_state_i`` is ``VC_OFF`` the VC1 credit
counters, returns and timer are held at their reset values.

The following assertions check the credits of each VC.

================================  ==============================================================
Assertion                         Check
================================  ==============================================================
``a_rxb_credit_within_adv``       The available credits never exceed the advertisement
``a_rxb_credit_covers_queue``     Queued headers and available header credits never exceed
                                  the queue depth
``a_rxb_p_write_free``            No posted payload write passes the oldest unread granule
``a_rxb_c_write_free``            No completion write passes ``ring_release_i`` of its ring
================================  ==============================================================

The first two are not checked in containment, nor for VC1 in ``VC_OFF``,
because a VC1 disabled while not idle has its credits cleared before the
containment that empties its queues.

7 Errors and containment
========================

``err_o[ERR_RX_OVERFLOW]`` (``err_cnt_t``) counts the accepted TLPs of a beat
that exceed the advertised credits, are kept by the checker but find no
room for their payload or header, or are refused behind such a TLP (sections
2.2 and 8). Each such TLP is dropped and its credits are returned. A completion that
passed the early check and is refused at the commit raises the same error,
and its header goes to the tracker on ``cpl_log_o``.

While ``ctm_i.active`` is high the early check passes nothing and reports
nothing.

While ``ctm_i.active`` is high, ending TLPs are dropped without counting
credits, the posted header, non-posted header and payload job queues are
emptied, and ``pq_valid_o`` and ``npq_valid_o`` are low. The bridge reads
neither queue in containment, so a request left in either would hold
``drained_o`` low for good. The job being read and the jobs held by the reader
run to their last beats, so every write that the bridge has issued still gets
its payload. The completion queue is left for the tracker to drain. ``ctm_i.clear`` returns every pointer, counter and credit to
its reset value. All of this applies to both VCs. ``drained_o`` is high when
all queues of both VCs are empty and no payload is being read, and
``discard_o`` counts the posted headers of both VCs flushed by containment.

``vc1_idle_o`` is high when the VC1 posted, payload job and non-posted
queues are empty, the VC1 payload reader is idle, the shared completion
queue holds no VC1 completion and every VC1 credit that was advertised has
been returned. A VC1 TLP in stages A to C is not yet counted here, and the
receive data link reports it to link control until it is (Receive Data
Link, section 7).

8 Decisions
===========

The following choices were made where the architecture specification is
silent:

* A posted header credit returns only when the TLP has been consumed on both
  sides: its header popped and, if it has data, its payload read to the last
  beat. The two streams run independently, and the payload job queue is no
  deeper than the header queue, so this keeps both queues within the 64
  advertised headers. Data credits return as the payload is read.
* Non-posted data credits are returned as ceil(Length / 4), the amount
  counted on receipt, so AtomicOps of more than 16 bytes keep the counters
  balanced.
* A TLP refused at the commit gives its ring space back by setting the
  allocation pointer back (section 2.2), rather than by placing the TLPs
  behind it again, which would put the commit decision in front of the
  allocation sums. The TLPs with payload placed behind it in the next beat
  are refused as well.
* A kept TLP that fails the commit (a receiver overflow, or a completion
  without ring or header space) stops the kept TLPs of its own queue behind
  it in the same beat, and a posted one stops all of them. Those are dropped
  as well, and are receiver overflows with their credits returned when the
  data link accepted them. The TLPs committed to each queue in a beat are
  then always the first kept ones, so their queue places and stamps can be
  formed in stage B, before the commit is known.
* A completion that fails the early check is not kept, so it takes no place
  in stage B and TLPs behind it in the beat take its place. Its data may
  already have been written speculatively past the allocation pointer, which
  the next TLP overwrites.
* A completion that passes the early check but then breaks the tracker's
  rules (a wrong Byte Count, a split off the RCB) has already lowered its
  read's counts. A later correct completion of that read can then fail the
  check as too long, and the read ends in a completion timeout.
* Containment does not enter the allocation. During containment a TLP that
  would have been kept still takes its place and is written where it fits,
  but it is never committed, and ``ctm_i.clear`` resets every pointer.
* A completion of VC0 refused at the commit stops every completion of VC1
  in the beat as well, because those are placed behind the kept completions
  of VC0, and the shared queue takes only a prefix. A refusal follows only a
  fatal error.
* A posted TLP that fails the commit stops only the kept TLPs of its own VC
  behind it, with the exception above for completions.
* The VC1 credit state is cleared while VC1 is ``VC_OFF`` and not on the
  change of state, so a VC1 TLP is counted from the first cycle of
  ``VC_INIT1``.
* ``ring_release_i`` is registered before the free-space check. The release
  pointer only advances, and a completion's space is reserved when its read
  is issued, many cycles before it arrives, so the one-cycle-old value never
  refuses a completion that passed the early check.

9 Cover Points
==============

The following cover points are placed in the receive buffers.

===============================  ===================================================================
Cover point                      Event
===============================  ===================================================================
``cov_stray_unused_tag``         A completion discarded because no request holds its tag
``cov_stray_stale_gen``          A completion discarded for a generation other than the one sent
``cov_stray_requester``          A completion discarded for a Requester ID other than ``ROOT_ID``
``cov_stray_wrong_vc``           A completion discarded for a VC other than its read's
``cov_stray_too_long``           A completion discarded as longer than its read still owes
``cov_cpl_same_read_in_beat``    A completion passes after an earlier one of its read in the beat
``cov_cpl_bypass``               A completion passes on counts taken from the previous check
``cov_rx_posted_full``           The posted queue holds 64 headers, or no posted credit is left
``cov_rx_posted1_full``          The same for VC1
``cov_rx_cpl_both_vcs``          Completions of both VCs are pushed in one beat
``cov_rx_overflow``              A receiver overflow is detected
``cov_rx_cpl_refused``           A completion that passed the check is refused at the commit
``cov_rx_cpl_aged``              A completion of VC0 leaves the queue with the aged count above zero
``cov_rx_cpl1_aged``             The same for a completion of VC1
===============================  ===================================================================
