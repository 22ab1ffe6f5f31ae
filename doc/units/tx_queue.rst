======================================================
Transmit Credits and Ordering Datasheet
======================================================

1 Design
========

The transmit queues (``frp_tx_queue``) hold outbound posted requests from the tracker, non-posted requests from the tracker and completions from the inbound bridge, for each of the two virtual channels. Within each VC a round-robin arbiter picks among the queue heads that pass the partner's credit gate of that VC and the ordering rules of that VC. A weighted round-robin VC arbiter chooses between the two VCs at TLP boundaries, and a formatter places the chosen TLP on the aligned transmit stream towards the transmit data link. For each VC the unit contains three header queues, three credit gates, the order counters, two order marks and a type arbiter. The two payload stores, the cancel bit array, the VC arbiter and the formatter are shared.

With VC1 disabled nothing enters the VC1 queues, and the VC arbiter always grants VC0, so the unit picks, orders and times every TLP as the single-channel design did. The one difference is the depth of the payload stores seen by VC0 (section 2.2).

The following table gives the ports that the second VC adds or widens. The other ports are as in the single-channel design.

==========================  =========  ==========================================  =================================================
Port                        Direction  Type                                        Function
==========================  =========  ==========================================  =================================================
``vc1_state_i``             in         ``vc_state_e``                              VC1 state from link control
``ob_p_ready_o``            out        ``logic [VCS-1:0]``                         Posted header ready, per VC
``ob_np_ready_o``           out        ``logic [VCS-1:0]``                         Non-posted request ready, per VC
``ib_cpl_ready_o``          out        ``logic [VCS-1:0]``                         Completion header ready, per VC
``partner_fc_valid_i``      in         ``logic [VCS-1:0]``                         Partner initial credits valid (VC0 a pulse,
                                                                                   VC1 a level)
``partner_fc_i``            in         ``fc_credit_t [VCS-1:0][FC_TYPES-1:0]``     Partner initial credits per VC and type
``tx_tlp_vc_o``             out        ``vc_e``                                    VC of the TLP on the aligned stream
``vc1_idle_o``              out        ``logic``                                   No VC1 TLP queued or being formatted
==========================  =========  ==========================================  =================================================

The following table lists the modules.

============================  ===========================================================
Module                        Function
============================  ===========================================================
``frp_tx_queue``              Queues, order counters, cancel bits, arbiters, starvation
``frp_tx_queue_fifo``         RAM FIFO with bypass and a three-entry head prefetch
``frp_tx_queue_store``        Payload store with a region and prefetch per VC and a stage
``frp_tx_queue_credit``       Credit limit, credits consumed and gate of one type
``frp_tx_queue_fmt``          Selected TLP, beat assembly and two-entry output FIFO
``frp_tx_queue_mark``         Entry count and order mark of one stamped queue
``frp_tx_queue_pkg``          Sizes, queue entry type and entry decode
============================  ===========================================================

2 Queues
========

2.1 Header Queues
-----------------

Every queue is a one-read one-write RAM behind ``frp_ram_1r1w`` with a three-entry flop buffer at its head. An entry that arrives while the RAM holds nothing older goes straight into the buffer, so an idle queue adds one cycle. Otherwise it is written to the RAM and read into the buffer as space allows. Three buffer entries sustain one pop per cycle without using the consumer's pop in the RAM read enable.

The three header queues also keep their head in a register of its own (``HEAD_REG``), loaded in every cycle with the entry that the read pointer will select in the next one. The arbiter's credit, order and cancel checks then start at flops rather than behind the read pointer's fan-out into every bit of the head select, and the pop only chooses between two prepared values. The assertion ``a_txq_fifo_head_reg`` checks that the register equals the selected entry whenever the queue holds one. The payload queues keep the plain select, because their rows go to the formatter's data path only.

The following table gives the queue sizes. The header queues are placed once per VC, and the payload stores are shared by both VCs.

=====================  ==================  ============  ==============================================
Queue                  Entries             Width (bit)   Reason for the size
=====================  ==================  ============  ==============================================
Posted headers         128 per VC          213           RAM tile depth
Non-posted headers     256 per VC          213           One per tracker index, so it never fills
Completion headers     128 per VC          213           RAM tile depth
Posted payload         64 per VC (128)     1025          16 KiB, one 1024-bit row per entry
Completion payload     64 per VC (128)     1025          16 KiB, one 1024-bit row per entry
=====================  ==================  ============  ==============================================

Each header queue can hold up to three entries more in its head buffer, and each VC's region of a payload store likewise. The posted payload is 16 KiB rather than the 8 KiB of the architecture specification (section 6). The formatter must read a 1024-bit row per cycle to sustain the posted write rate, and the RAM macro is 128 rows deep, so 128 rows of 1024 bits is the smallest store that keeps one row per cycle.

The tracker may hold up to 256 non-posted requests of either VC, so each VC's non-posted queue has 256 entries. The two queues together have twice the 256 slots that the tracker indices need.

A header is accepted independently of its payload. A header with data becomes eligible only after its whole payload is in the payload store, so the formatter never stalls in the middle of a TLP. The unit counts, per VC, payloads whose last row has been written into that VC's region and that no picked header has claimed, and the n-th header with data of a VC takes the n-th payload of that VC. A row waiting in the stage of section 2.2 has no VC yet and is not counted.

A request is taken when its valid is high and the ready of its own VC (``tx_req_t.vc``) is high, so a full queue of one VC never holds a request of the other VC at the sink. The entry's order stamp is the posted count of its own VC.

The queue entry keeps the header, the request's index and NP data DW, its order stamp and the sizes that the arbiter and formatter need. These sizes are worked out on entry: the number of output beats, payload rows, data credits, the position of the last DW, and whether the entry's own ID equals ``cfg_i.root_id``.

2.2 Payload Regions
-------------------

Each payload store is one RAM of 128 rows with one write and one read a cycle, shared by both VCs. Rows 0 to 63 hold VC0 payload and rows 64 to 127 VC1 payload (``P_ROWS_VC0`` and ``CPL_ROWS_VC0`` of the unit package). Each region is a ring of its own with its own pointers, bypass and three-entry prefetch, so a VC1 payload held for credits never stops VC0 payload. When both regions want a prefetch read in one cycle they take turns. A region stops asking once its prefetch is full, so the region that the formatter is reading gets every read within three cycles.

The payload streams carry no VC. A payload row takes the VC of the oldest header with data of the same stream whose payload has not started, and the rest of its rows follow it. A payload may reach the unit before its header, because the tracker pushes a header only when the TLP's last segment is taken. While VC1 is off (``vc1_state_i`` is VC_OFF) no VC1 header can exist, so such a payload is taken into the VC0 region at once and counted ahead, and the next header with data, which must be VC0, takes it. While VC1 is not off, rows whose header has not arrived wait in a three-row stage in front of the regions, and later rows queue behind them. The tracker can send at most three rows of a 512-byte write before the header of that write is pushed, because its realigner holds two, so the header always arrives. A flush empties the stage and restarts the pairing of rows with headers, because the tracker drops partial payloads and their headers at the same time.

The region size was chosen from ``test_tl_perf::throughput_both_ways``, which measured 0.971 of the link TLP rate outbound with 32, 64 and 128 VC0 rows alike. With 64 rows each VC therefore meets the target alone, and when both are loaded each needs about half the link.

3 Credit Gates
==============

Each type has an 8-bit header and a 12-bit data gate, following the flow control rules of the PCI Express Base Specification (section 2.6.1). A TLP fits when (CREDIT_LIMIT - (CREDITS_CONSUMED + needed)) mod 2^N is 2^(N-1) or less. A header always needs one credit. A posted request or completion needs ceil(Length / 4) data credits, and a non-posted request with data needs one. Each gate keeps CREDIT_LIMIT - CREDITS_CONSUMED in a register of its own beside the two counters, so the test subtracts the need from one register. A grant lowers it by the need, and a passing UpdateFC sets it to the new limit less the consumed count, which the UpdateFC check already forms, and less the need as well when a TLP is granted in the same cycle. The assertion ``a_txq_credit_avail`` checks it against the limit and the consumed count.

Each VC has its own three gates, and each gate sees only the UpdateFC slots of ``rx_fc_i`` whose ``vc`` is its VC. The VC0 limits are loaded from ``partner_fc_i[VC0]`` when ``partner_fc_valid_i[VC0]`` pulses, and the consumed counters are cleared at the same time. ``partner_fc_valid_i[VC1]`` is a level that is high from the end of VC1 FC_INIT2 until VC1 is torn down or disabled. The VC1 gates load ``partner_fc_i[VC1]`` on its rise and forget every credit on its fall. No VC1 TLP is picked unless ``partner_fc_valid_i[VC1]`` is high and ``vc1_state_i`` is VC_READY. A zero field means infinite credits, and that field is not gated. A finite value above half the counter range (128 or 2048) is loaded as half the range, so the gate still opens. Link control reports such a value, and a finite data value below one 512-byte TLP, as ERR_FCPE when the InitFC arrives. An UpdateFC on ``rx_fc_i``, which carries every flow control DLLP of a beat in its end slot (kind UPDATE, while DL_Up is high), sets the limit. The credits of both VCs are forgotten when DL_Up falls and on ``ctm_i.clear``, and nothing of that type is sent until the next initial values arrive.

The following table gives the UpdateFC checks. A failing UpdateFC is a flow control protocol error and is ignored as a whole, including a good field in the same DLLP. The check of a finite field is made against the credits consumed rather than the old limit, so a series of UpdateFCs that each advance less than half the range cannot build up more than half the range available.

==========================  ==========================================================  ==========
Field state                 Error condition                                             Result
==========================  ==========================================================  ==========
Infinite                    Value not zero                                              ERR_FCPE
Finite                      (value - CREDITS_CONSUMED) mod 2^N above 2^(N-1)            ERR_FCPE
==========================  ==========================================================  ==========

A passing UpdateFC may also lower the limit, as long as the limit stays at or above the credits consumed, although a partner that keeps to the specification never lowers it. The following table gives when a gate grants a TLP. An UpdateFC value is at or ahead of the limit when (value - CREDIT_LIMIT) mod 2^N is below 2^(N-1), and the rule applies to each finite field that the TLP needs.

==================================================  ================================  =============================
UpdateFCs of the type in the beat                   TLP granted when                  Grant charged against
==================================================  ================================  =============================
None                                                It fits under the limit           The limit
Each at or ahead of the limit                       It fits under the old limit       The limit after the beat
At least one behind the limit                       Never                             None
==================================================  ================================  =============================

A passing UpdateFC at or ahead of the limit leaves at least the old credits available, so the TLP also fits under the new limit, and a failing one leaves the old limit in place. The rule looks at the type and kind of each slot but not at DL_Up or the UpdateFC checks, so an UpdateFC behind the limit holds the gate for its cycle even when it fails the checks. The compare takes the UpdateFC value and the limit register only and is built as a tree of bit compares, so no adder lies between ``rx_fc_i`` and the grant. The credit proof shows that a grant never takes either count past the limit in force after its cycle (Formal Proofs, section 1).

4 Ordering
==========

4.1 Order Stamps
----------------

Ordering is kept within each VC, and nothing of one VC waits for a posted TLP of the other. For each VC the unit counts posted TLPs in (accepted into the posted queue) and out (picked). A non-posted request or completion records the count in at its arrival as its stamp. It may be picked when the count out minus its stamp, taken as a signed 12-bit number, is zero or more. A posted TLP accepted in the same cycle as a non-posted request or completion is not counted as ahead of it. Posted TLPs are never held by non-posted requests or completions, because the arbiter only chooses among eligible heads.

The signed compare is exact only while the count out lies within 2,048 of the stamp. A request can wait at the head of its queue for non-posted credits, and a completion for completion credits, while posted TLPs go on being sent, so the count out could pass its stamp by a whole stamp range, and the entry would then wait for posted TLPs queued after it. Each of the two queues therefore takes marks. A mark records the entries then queued and the count in. Once the count out reaches the mark's count, those entries are ordered, their number is kept in an ordered count and lowered by each pop, and the next mark is taken in the following cycle. An entry counted there is ordered whatever its stamp reads. An entry is counted by a mark taken no later than the count out reaching its stamp, and that mark closes when the count out has passed the stamp by at most the 131 posted TLPs the queue and its prefetch hold and two more, so every stamp that is still compared is read correctly. The count out only rises, so an entry found ordered stays ordered until it leaves.

The mark logic is one module, ``frp_tx_queue_mark``, placed for each VC once for the non-posted queue (``u_np_mark``) and once for the completion queue (``u_cpl_mark``). Its parameter ``COUNT_W`` sets the width of the entry, mark and ordered counts (9 and 8 bits). Each instance also keeps the entry count of its queue.

The following assertions check the marks. The first two are part of ``frp_tx_queue_mark``, so they check both queues.

============================  ======================================================================
Assertion                     Check
============================  ======================================================================
``a_txq_ordered_range``       The ordered count never exceeds the entries in the queue
``a_txq_mark_near``           An open mark is never more than 133 ahead of the count out
``a_txq_np_stays_ordered``    An ordered non-posted head stays ordered until it is popped
``a_txq_cpl_stays_ordered``   An ordered completion head stays ordered until it is popped
============================  ======================================================================

The credit gates of section 3 use the modular rule of the specification, which a partner keeping to the flow control rules never carries past half the counter range. An offer that would do so is an ERR_FCPE (section 3).

4.2 Relaxed Ordering and IDO
----------------------------

The ordering table of the PCI Express Base Specification (section 2.4.1) allows two relaxations, which the following table gives.

=====================  ===================================  =====================================================
Entry                  Relaxation                           Condition
=====================  ===================================  =====================================================
Completion             RO                                   ``cfg_i.ro_en`` and the RO attribute
Completion             IDO                                  ``cfg_i.ido_en``, IDO attribute, Completer ID differs
Non-posted request     IDO                                  ``cfg_i.ido_en``, IDO attribute, Requester ID differs
=====================  ===================================  =====================================================

IDO must compare the entry's ID with the Requester ID of every older posted TLP of its VC still queued. The comparison is cheap because every outbound posted TLP carries the root ID as Requester ID. The unit keeps, per VC, the count of queued posted TLPs whose Requester ID differs from ``cfg_i.root_id``. An entry passes by IDO only when that count is zero and its own ID differs from the root ID. A completion formed by the inbound bridge carries the root ID as Completer ID, so it never passes the root's own posted writes by IDO, and the same holds for the root's own reads. The assertion ``a_txq_cpl_ido_id`` checks that a completion that passes by IDO has a Completer ID different from the Requester ID of the posted queue head. The count covers every queued posted TLP, including younger ones, which is conservative.

5 Arbiters and Cancel
=====================

5.1 Type Arbiter
----------------

A head is eligible when DL_Up is high, no containment is active, its VC may send, its credit gate passes, its ordering rule passes and, for a header with data, its payload is complete. Each VC's type arbiter chooses round robin among its eligible types, starting after that VC's last grant. The chosen head of the VC that the VC arbiter picks is loaded into the formatter when the formatter is free or ends its current TLP in that cycle. The grant consumes the credits of that VC and pops the head.

5.2 VC Arbiter
--------------

The VC arbiter is a weighted round robin at TLP boundaries. The VC that holds the turn sends up to ``cfg_i.vc.weight[vc]`` + 1 TLPs (1 to 64) and then passes the turn to the other VC. Both weights are 0 at reset, so each turn is one TLP. A VC with no eligible head gives its turn away at once, and the other VC's pick then counts as the first TLP of its own turn.

A posted or completion head that passes its credit gate and ordering rule but whose payload is not yet complete in its region does not give the turn away. The tracker and the inbound bridge push a header with data only after its payload has left the fabric, so the rest of its rows reach the region within a few cycles. Until then nothing is picked. Rows enter the regions in stream order, so a row bound for a full region holds back the rows of both VCs behind it. While the store reports such a row (``blocked_o``, registered), a head waiting for its payload gives the turn away as an empty VC does. The weight is taken at the first TLP of a turn, so a weight written during a turn applies from that VC's next turn. A VC that has an eligible head at every TLP boundary starts a TLP within the other VC's weight plus one boundaries.

The arbiter's state is registers, and its choice only steers the grant and the head select of the pick stage. It adds no stage to the 3-DW read path.

DL_Up, ``ctm_i.active``, ``vc1_state_i`` and ``partner_fc_valid_i[VC1]`` arrive from ports a third of the period into the cycle, so they are kept out of the type arbiters and the turn logic. The type arbiters and the VC pick work on heads that pass their gates, rules and payload checks alone. The VC pick is formed twice, once with VC1 open and once with VC1 shut, and the VC1 open state selects between the two. DL_Up and containment gate only the grant, because nothing is granted without them. The grants are thereby the same in every cycle as with the terms applied at each head, which follows from the arbiter's rules and is not shown by an equivalence proof.

5.3 Cancel
----------

The tracker cancels a queued non-posted request by index on ``np_cancel_valid_i``. The unit keeps a queued bit and a cancel bit per index (256 each), shared by both VCs because an index is never in use on both. The cancel bit is read only for the index at the head of each VC's non-posted queue, so no search of the queue is needed. A cancelled head is popped and reported on ``np_done`` with discard set, before the credit gate and without consuming credits. A cancel for an index that is not queued, or whose request has already been picked, is ignored, and that request is reported with discard clear when it leaves.

``np_done`` is registered and pulses one cycle after the event. A request is reported with discard clear when its first beat is accepted by the transmit data link. A request leaving the output and a cancelled head may meet in one cycle, in which case the cancelled head waits one cycle. When the heads of both VCs are to be discarded in one cycle, VC0's goes first.

6 Formatter
===========

The formatter sends one TLP start per beat at DW 0. The first beat holds the 3-DW or 4-DW header followed by the first payload DWs, and each later beat holds the payload shifted up by the header size. The DWs of a row that do not fit are carried into the next beat. ``eop_pos`` points at the last DW of the TLP, and it is 31 on beats that are not the last. A 256-byte write with a 4-DW header takes three beats. The formatter produces one beat per cycle into a two-entry output FIFO, whose head drives ``tx_tlp_*``. ``tx_tlp_vc_o`` gives the VC of the TLP and is valid with every beat.

The following table gives the pipeline from an input handshake to the output.

=======  ===================================================  ==================================
Stage    Work                                                 Register
=======  ===================================================  ==================================
1        Entry decode, bypass into the head buffer            Head buffer of the queue
2        Credit gates, ordering, cancel check, type and VC    Selected TLP in the formatter
         round robin
3        Beat assembly                                        Output FIFO
=======  ===================================================  ==================================

A 3-DW read accepted with idle queues appears on ``tx_tlp_valid_o`` three cycles after its handshake. 256-byte posted writes with 4-DW headers leave back to back at three beats each.

7 Errors, Containment and Reset
===============================

The following table gives the errors that the unit reports on ``err_o``.

==============  ==============================================================  ===============================
Error           Cause                                                           Action
==============  ==============================================================  ===============================
ERR_FCPE        UpdateFC failing a check of section 3, counted per DLLP         UpdateFC ignored
ERR_STARVE      Posted head of a VC blocked only by credits for                 One count per VC per blocked
                ``starve_limit`` ticks                                          period
==============  ==============================================================  ===============================

Every UpdateFC of a beat arrives on its own end slot of ``rx_fc_i``. Each is checked alone against the credits consumed, the last passing one of each type sets the limit, and ``err_o`` (``err_cnt_t``) carries the number that failed in the beat, up to four.

``cfg_i.starve_limit`` counts ticks of 1024 cycles of a free-running prescaler, and zero turns the check off. Each VC's posted head is timed alone. The count restarts whenever that head is sent or is no longer blocked by credits, so the error comes after more than limit and at most limit plus one ticks of continuous blocking.

While DL_Up is low nothing is picked. Queued TLPs wait, and a cancelled non-posted head is still discarded. While ``ctm_i.active`` is high, ``tx_tlp_valid_o`` is held low, even in the middle of a TLP, and every queue of both VCs is emptied at one entry per cycle per queue. The non-posted heads of the two VCs share the ``np_done`` port, so they leave one per cycle. Every discarded TLP of either VC counts in ``discard_o``. The transmit data link holds its ready low for the whole of containment and drops a partly taken TLP on ``ctm_i.clear``, so a TLP cut short here is never completed on the link. The output FIFO and the formatter are emptied without the transmit data link, and every non-posted request so dropped is reported with discard set. Inputs are still accepted and dropped. On ``ctm_i.clear`` every pointer, counter, credit gate and cancel bit returns to its reset value, and no input transfer is taken in that cycle. ``drained_o`` is high when every queue of both VCs, the formatter and the output FIFO are empty. ``vc1_idle_o`` is high when no VC1 header or payload is queued and the formatter and its output FIFO hold no VC1 TLP.

8 Checks
========

The unit carries concurrent assertions on its five input handshakes and on its output handshake. The input checks are off while DL_Up is low or containment is active, because the tracker withdraws its offers when DL_Up falls or containment starts and the inbound bridge withdraws its completion headers and payload beats when containment starts. The output check is off during containment. Others check that credits are never consumed past the gate, that an accepted UpdateFC or initial value never leaves more than half the counter range available, that a non-posted request or completion passes an older posted TLP only by RO or IDO, that every ``np_done`` names a queued index, that no index is queued twice, and that the payload row marked last is the one the header's Length gives. No assertion depends on the partner keeping to the flow control rules, because a partner that breaks them is reported as ERR_FCPE.

The following table gives the assertions that VC1 adds.

==============================  ====================================================================================
Assertion                       Check
==============================  ====================================================================================
``a_txq_vc1_credits_valid``     No VC1 TLP is picked unless VC1 is VC_READY and its partner credits are valid
``a_txq_vc_within_credits``     A VC is granted only a type whose own credit gate passes
``a_txq_vc_wait_bound``         A VC eligible at every boundary waits at most the other VC's weight plus one TLPs,
                                checked while the weights do not change
``a_txq_store_write_region``    Every payload write stays in the rows of its VC's region
``a_txq_store_read_region``     Every payload read stays in the rows of its VC's region
``a_txq_store_ahead_vc0``       A payload taken ahead of its header is claimed by a VC0 header
``a_txq_p_payload_stored``      A posted payload counted complete has its last row in its VC's region
``a_txq_cpl_payload_stored``    A completion payload counted complete has its last row in its VC's region
``a_txq_fmt_tlp_one_vc``        ``tx_tlp_vc_o`` holds across the beats of one TLP
``a_txq_ib_cpl_vc_hold``        A completion header of a VC that was not taken is offered again unchanged
==============================  ====================================================================================

The following table gives the cover points.

==============================  ===================================================================
Cover point                     Event
==============================  ===================================================================
``cov_txq_p_sent_np_starved``   A posted TLP is granted while the non-posted head waits for credits
``cov_txq_cpl_pass_ro``         A completion passes an older posted TLP by Relaxed Ordering
``cov_txq_pass_ido``            A completion or non-posted request passes an older posted TLP by IDO
==============================  ===================================================================

9 Limits
========

The unit built alone with both VCs meets 360 MHz at the slow corner with a netlist slack of +178.1 ps and a layout estimate of +25.3 ps (``make synth-unit UNIT=tx_queue``). The worst path runs from ``rx_fc_i`` through the UpdateFC check of the VC1 completion gate into its available data credits (22 levels). The worst paths inside the unit run from the list read pointers of the payload stores into their prefetch and list counts (42 and 41 levels, +188.4 and +190.0 ps). An UpdateFC reaches the grant through the compare tree of section 3, and the worst such path, into the formatter's beat count, has +271.6 ps (29 levels). Paths from ``ctm_i``, ``dl_up_i`` and ``vc1_state_i`` enter only at the VC pick and the grant (section 5.2). The second stage holds the 12-bit credit compares, the order compare and both round robins ahead of the head pop. The pop and the payload claim select the next posted counts and payload counts from sums taken beforehand, so no adder follows the grant. The cover point ``cov_txq_pass_ido`` cannot be reached at the top level, because every outbound posted TLP, request and completion carries the root ID, so nothing there passes by IDO. The build with the ASAP7 macros has not been linted, because the macro models are not part of the repository yet. The payload rows of a TLP must match its Length, which only an assertion checks.

At the top level the 25 tests of ``test_vc_targets`` and ``test_vc_rules`` pass with the receive buffers and the TLP checker of VC1 in place, so VC1 completions reach the unit there. The tests of ``test_vc_modes`` and ``test_vc_negotiation`` have not been run against the current queues. Each VC's non-posted queue has 256 entries, twice the storage that one slot per tracker index across both VCs would need. While VC1 is not off, a write payload that arrives ahead of its header waits in the stage, which adds latency to VC0 writes compared with VC1 disabled.

10 Layout
=========

The unit is laid out with a clock tree and a hold repair of its own (layout configuration). The tree is held to 50 ps of skew and built of 12x and 16x buffers under a 24x root with a looser slew aim, because a tree free to spend skew on the paths out of the register files clocked most registers about 600 ps after ``clk_i``, and every input then needed nearly that much hold padding. Hold repair after the tree may add buffers up to 80 % of the instances. The built tree is still more than twice the 150 ps that the port delays assume (Interface Specification, section 2.9), so every input keeps its hold padding and hold buffers are about half the cells. The routed figures are given in the implementation document, section 9.
