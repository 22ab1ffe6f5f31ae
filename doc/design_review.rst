===================================
frp_root_port Design Review Results
===================================

1 Plan Review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported faults with a failing case each. All ten faults were accepted and the plan was changed before the RTL was written. The following table gives each finding, its fix and the test or run that covers it. Test names are those of the top-level suite run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Posted buffer full with the AXI master stalled, then a duplicate TLP written speculatively over the oldest unread write
     - Critical
     - Speculative writes go only into free space. A TLP that does not fit is dropped, and is a receiver overflow if the data link accepted it.
     - ``test_tl_review.rx_full_duplicates_bad_lcrc``
   * - A bit error in Byte Count, Lower Address or Tag sends completion data over another read's region, and four small completions per beat collide in one bank
     - Critical
     - Completions land in an arrival-order ring, written speculatively and committed on a good end, with space reserved at issue.
     - ``test_tl_review.completion_bit_errors``, ``test_tl_review.one_dw_completions_256_reads``
   * - The checker reads a tracker entry before an earlier completion of the same read has been applied, and a poisoned last completion racing the timeout reaches the entry's next owner
     - Critical
     - Every completion check runs in the tracker's single read-modify-write stage, serialized with the timeout scan.
     - ``test_tl_review.poisoned_completion_at_timeout``, ``test_cpl_design.poisoned_last_meets_timeout`` (the last completion reaches the completion stage in the cycle the scan times its entry out)
   * - Poisoned or rejected TLPs are dropped without returning credits, and a rejected non-posted request gets no completion
     - Critical
     - Every TLP dropped after the data link accepted it returns its credits at once. A rejected non-posted request is queued header-only and answered UR.
     - ``test_tl_review.poisoned_and_unsupported_flood``
   * - A read times out while queued for credits, its index is reused and both requests leave with one tag
     - Critical
     - A timed-out queued request is cancelled before the credit gate. An index is freed only after its TLP left or was discarded and a quarantine passed. Generations are 01, 10 and 11.
     - ``test_tl_review.np_credits_withheld_tag8``, ``test_tl_review.np_credits_withheld_tag10``
   * - A firewall-miss write never gets a B response, so fenced completions and reads wait for ever
     - Major
     - A posted TLP retires on its B response, when dropped, or when consumed without AXI.
     - ``test_tl_review.firewall_miss_ordering``
   * - The block alone is reset, or DL_Init times out, while the partner stays DL_Active behind a LinkUp that never falls
     - Major
     - DL_Init is entered only on a rising LinkUp. Leaving reset with LinkUp high, or a DL_Init timeout, raises link-disable.
     - ``test_dl_linkdown.block_reset_mid_traffic``, ``test_dl_bringup.initfc2_lost_partner_active``
   * - An MSI overtakes the data it announces on one AXI write ID
     - Major
     - An MSI is issued only after every earlier posted TLP has retired. Same-ID write order to memory is an integration requirement.
     - ``test_tl_review.slow_b_msi_and_read_fence``
   * - 256 reads of 64 bytes owe 4,096 R beats, so the containment flush takes far longer than 512 cycles
     - Major
     - Reads are admitted only while 448 R beats or fewer are owed. The completion ring is 32 KiB.
     - ``test_tl_review.containment_256_reads`` (455 cycles)
   * - The second CRC stage folds the carried state, compares, chains four lanes and selects NEXT_RCV_SEQ, about 17 to 19 gate levels
     - Major
     - Sequence checks move to a third stage, and the inbound write budget becomes 10 to 13 of 16 cycles.
     - ``make synth-unit UNIT=dl_rx`` (setup met at the slow corner), ``test_tl_inbound.inbound_write_latency`` (14 cycles)

2 Second Review
===============

A second reading of the plan against the requirements found six more cases. The following table gives each and its outcome in the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - A later posted TLP that is dropped or consumed early advances the retired count past an earlier write whose B is still pending, releasing a read of stale data
     - Critical
     - Posted TLPs retire strictly in arrival order through an in-order done list.
     - ``test_tl_review2.write_read_pme_order``
   * - A completion with a stale tag takes ring space promised to admitted reads, so a valid completion later overflows
     - Major
     - Fixed. The receive buffers match every completion to its request (tag, generation, Requester ID, and the DWs and ring granules it still owes) before its data is committed, and sees every earlier completion of the same read, including those in the same beat and the beat before. A stray is discarded without ring space and counted once as an Unexpected Completion, and a completion takes ring space only out of its own read's reservation. The tracker's completion stage still decides every outcome, serialized with the timeout scan.
     - ``test_tl_closure.stray_completion_burst``, ``test_tl_review2.stray_completion_full_ring``, ``test_cpl_design.strays_full_ring``, ``test_cpl_design.split_reads_with_strays_in_beat``, ``test_cpl_design.late_completion_after_timeout``
   * - Link-disable released before LinkUp falls leaves the link down for good
     - Critical
     - Link-disable is held until LinkUp has been sampled low and is released only while LinkUp is low. Containment does not end before that.
     - ``test_tl_review2.link_disable_slow_link_down``, ``test_regs_ctm.ctm_malformed_auto_restart``
   * - REPLAY_TIMER runs while the link retrains, so REPLAY_NUM rolls over and requests retraining without end
     - Major
     - A new LPHY input, ``lphy_recovery_i``, holds the replay timer and REPLAY_NUM while the link retrains.
     - ``test_tl_review2.long_retrain``
   * - The IDO rule compares requester IDs, so a completion passes an older posted write from the root
     - Major
     - A completion is compared by its Completer ID against the Requester ID of older posted TLPs.
     - ``test_tl_review2.ido_completion_order``
   * - A properly nullified TLP is answered with a Nak and logged as a Bad TLP
     - Minor
     - A TLP with the receive-error flag and an inverted LCRC is discarded with no Nak, no error and no sequence change.
     - ``test_tl_review2.nullified_no_error``, ``test_dl_traffic.nullified_tlps``

3 Review of the Payload Limit, Read Order and Containment Changes
=================================================================

The Max_Payload_Size setting with its payload limit, the read order that holds however long a read waits, and the address hold of the AXI slave during containment were reviewed from their specification and the unit documents alone, apart from their design. The review found three minor faults and no case of data corruption or hang. It also worked the CTRL reset value, the limit boundaries of the write split, the completion split, the InitFC checks, the ageing compare and the drain loop of the address hold through without a fault. The following table gives each finding and its outcome.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Reads received back to back carry one stamp, and the fabric holds the read address until the posted count is 1,279 past it. Each later head is popped before the ageing compare reaches it and leaves with its own stamp, up to 1,594 behind the posted count, so ``a_rxb_np_stamp_recent`` fires in a legal case. The order stays correct
     - Minor
     - A head whose own stamp is 1,280 or more behind the posted count as it leaves takes the aged stamp as well, and the assertion bound is 1,280
     - ``test_read_wait.*`` and ``test_tl_inbound.*`` with the assertion on every request that leaves. The case of 64 reads at one stamp is not driven by a test
   * - Four writes of 256 narrow beats are accepted just before LinkUp is lost and have no W beat yet. With W beats offered without gaps, the last W beat cannot be taken before T0 + 1,023, so containment ends after the 1,024 cycles first stated
     - Minor
     - The bound of the Interface Specification (section 9) is 1,024 cycles from T0 plus one cycle for each W beat that writes accepted before T0 still owe, at most 1,024 more
     - ``test_ctm_owed.*``. With 1,021 W beats owed at T0, containment ends 1,026 cycles after T0 (``ctm_owed_narrow_bursts``)
   * - The interface specification lets an AW and an AR be taken in the same open cycle of containment, while the tracker document said the two registers take addresses in turns
     - Minor
     - Both documents say that an AR and an AW can be taken in the same open cycle, as the RTL does
     - ``test_ctm_stream.*`` (addresses on both channels every cycle), assertion ``a_ctm_one_take``
