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
advertised credits and with room for all of its payload and header. A TLP that
is not kept leaves the write pointers where they were, so its data is
overwritten by the next TLP. Speculative writes never pass the oldest unread
granule of the posted ring, nor ``ring_release_i`` in the completion ring, so
duplicates and TLPs with a bad LCRC never overwrite queued data.

Each TLP's payload starts on a 16-byte granule. Its granule count is
ceil(Length / 4), which equals its data credits, so the 1,024-granule posted
ring holds exactly the 1,024 advertised PD credits.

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
     - Fmt, Length and granule count of every start DW
   * - B
     - ``frp_rx_buf_front``
     - start and end pairing, TLP left open, ring allocation from the end of
       every kept TLP ahead, payload run (DWs lo to hi), its DW address and
       end pointer, credits received in the beat, each ending TLP's running
       credit sum of its own type, its place in its queue and its stamp
   * - C
     - ``frp_rx_buf``
     - free-space and credit compares, ring writes, commit, queue writes,
       credit counts and returns

A header and its payload are written at the end of stage C and can be popped
in the next cycle. From ``rx_chk_i`` to ``pq_valid_o`` is three cycles, one
more than the architecture specification (section 7) budgets for commit and
header read.

3 Storage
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

4 Queues
========

The queue outputs are listed in the following table.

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
     - posted TLPs queued before it
   * - ``cq_o``
     - completion header, ``granule`` of its first data granule
     - posted TLPs queued before it

The payload stream runs independently of ``pq_o`` and may lead it. Payload
beats are read one per cycle into a four-entry FIFO. The reader takes each
payload job from its queue as soon as it arrives and holds up to four jobs
beside the one it reads.

5 Credits
=========

This side advertises 64 PH, 1024 PD, 64 NPH, 64 NPD and infinite completion
credits. The counters are 8 bits for headers and 12 bits for data, modular.
The following table gives when credits move.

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
is not queued. This only delays the UpdateFC that advertises them. An UpdateFC is requested for a type whenever
its credits are returned and at least every ``cfg_i.updfc_interval`` cycles
while DL_Up is high. The request is raised only while DL_Up is high, and the
completion request stays low.

6 Errors and containment
========================

``err_o[ERR_RX_OVERFLOW]`` pulses when an accepted TLP exceeds the advertised
credits, or is kept by the checker but finds no room for its payload or
header. The TLP is dropped and its credits are returned.

While ``ctm_i.active`` is high, ending TLPs are dropped without counting
credits, the posted header and payload job queues are emptied, and
``pq_valid_o`` is low. The job being read and the jobs held by the reader run
to their last beats, so every write that the bridge has issued still gets its
payload. The non-posted and completion queues are left for the bridge and the
tracker to drain. ``ctm_i.clear`` returns every pointer, counter and credit to
its reset value. ``drained_o`` is high when all queues are empty and no
payload is being read.

7 Decisions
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
* A TLP that overflows its credits or its space advances the allocation
  pointer, so TLPs behind it in the same beat keep their places. The gap
  this leaves is freed as later payload is read and occurs only with a
  receiver overflow, which is fatal.
* A kept TLP that fails the commit (a receiver overflow, or a completion
  without ring or header space) stops the kept TLPs of its own queue behind
  it in the same beat, and a posted one stops all of them. Those are dropped
  as well, and are receiver overflows with their credits returned when the
  data link accepted them. The TLPs committed to each queue in a beat are
  then always the first kept ones, so their queue places and stamps can be
  formed in stage B, before the commit is known.
* Containment does not enter the allocation. During containment a TLP that
  would have been kept still takes its place and is written where it fits,
  but it is never committed, and ``ctm_i.clear`` resets every pointer.
* ``ring_release_i`` is registered before the free-space check. The release
  pointer only advances, and a completion's space is reserved when its read
  is issued, many cycles before it arrives, so the one-cycle-old value never
  refuses a completion that follows the rules.
