=====================================================
frp_root_port Verification: Transaction Layer Tests
=====================================================

1 Testbench
===========

The transaction layer is tested at the top level, with the whole block between the link partner and the AXI and APB models. The tests use the shared harness: the LPHY model, the Python link partner with its own replay and credits, the cocotbext-pcie memory endpoint behind the partner, a cocotbext-axi manager on the AXI slave, a cocotbext-axi RAM on the AXI master and a cocotbext-apb manager on the register port. Every test runs on a fixed seed derived from its name and stops on the harness cycle watchdog.

The transaction layer harness adds pin monitors and rule checks. It records every AXI master AW, B and AR handshake, every AXI slave AR, AW, last R beat and B, the start of every TLP on LPHY transmit with its first header DW, the end of every TLP on LPHY receive, and every change of ``intx_o``, ``pme_o``, ``contain_o``, ``lphy_link_disable_o`` and the error outputs. Backpressure is random at 0.2 on every AXI slave and AXI master channel unless a test says otherwise, and LPHY transmit ready is random at an average of 0.684. The receive side delivers beats at 0.684 of the cycles, carrying the fraction of a beat from cycle to cycle.

Expected values come from the reference model and from the partner's memory, never from the block. The model gives the following:

- the bytes every AXI write carries, from its address, beats and strobes, compared in order with the enabled bytes of the memory write TLPs at the partner;
- the rules of every outbound request TLP (posted payload limit, MRRS, 4 KiB, byte enables as the PCI Express rules allow, header size by address, Requester ID, TC and attributes);
- the tag rules (10-bit tags never have generation 00, each index runs through generations 01, 10 and 11 in turn, no tag is reused while outstanding, 8-bit tags stay below 256);
- the completions of an inbound read (status, Completer ID, Requester ID and tag, Byte Count of the bytes left, Lower Address of the first byte, completion payload limit, every completion but the last ending on a 64-byte RCB boundary, data equal to the AXI memory);
- the outbound payload limit of each kind, the smaller of the ``CTRL.mps`` setting and the largest of 128, 256 and 512 bytes that fits in the partner's initial data credits of that kind, and the split of a write with contiguous strobes at every multiple of the posted limit;
- the strobes of every AXI master W beat, which must enable exactly the bytes of the TLP that its burst carries, so a beat with no strobe where data is owed fails (TLPs that containment discarded are passed over);
- the AXI master fences (an MSI AW only after every earlier AW has its B, a read AR only after the write bursts received before it have their B), from the handshakes alone, because writes on one ID return B in order;
- completions built by the tests for held reads, from the endpoint memory, split on a chosen boundary;
- the order of a completion for an outbound read behind the inbound posted writes that the partner put on the link ahead of it, whose B responses must all come in an earlier cycle than the first cycle in which the read's R data is offered, unless the completion has RO set;
- the order of an outbound completion behind the outbound posted writes queued before it. A write is in the transmit queue by its B on the AXI slave, and a completion enters it after the first R beat of its read on the AXI master, so every write with its B in an earlier cycle than that beat must be on the link ahead of the completion, unless RO is set, or IDO is set and the Completer ID differs from the write's Requester ID.

AXI read data is compared with the endpoint memory and inbound writes with the order of the TLPs the partner delivered.

With VC1 in use, each of these rules applies within one VC. Inbound writes are compared with the TLPs the partner delivered on the same VC, in order, and the AXI master fences count only the B responses of the VC's own ID. Outbound writes are compared per TC, with the payload limit of the TC's VC, and each outbound request and each completion of an inbound read must carry the TC of its request (Verification Datasheet, section 2.5).

2 Tests
=======

2.1 Outbound requests
---------------------

The following table lists the tests of the AXI slave path. They are in ``dv/tests/top/test_tl_outbound.py``.

=========================================  ================================================================  ==============================
Test                                       Checks                                                            Covers
=========================================  ================================================================  ==============================
``outbound_write_sizes``                   Writes of 1 byte to 8 KiB at each of the 128 offsets in a beat,   Interface Specification 5.2,
                                           to 3-DW and 4-DW addresses, some across 4 KiB: TLP rules, bytes    5.3
                                           in order, endpoint memory, one B per AW
``outbound_write_strobes``                 Writes with random, holed and alternating strobes: only enabled   Interface Specification 5.2
                                           bytes reach the partner, byte enables legal in every TLP
``outbound_read_sizes``                    Reads of every size and offset at MRRS 512, 128 and 4096, one at  Interface Specification 5.2,
                                           a time: TLP rules, bytes asked cover the read and stay within      5.3
                                           its burst, data and OKAY
``outbound_reads_concurrent_8bit_tags``    300 reads in flight with 8-bit tags, then 300 with 10-bit tags:   Interface Specification 5.2
                                           tag rules, data and one response per burst
``read_latency``                           3-DW read from AR handshake to its first DW on LPHY transmit      Target 3 of the requirements
=========================================  ================================================================  ==============================

2.2 Inbound requests
--------------------

The following table lists the tests of the AXI master path. They are in ``dv/tests/top/test_tl_inbound.py``.

=====================================  ================================================================  ==============================
Test                                   Checks                                                            Covers
=====================================  ================================================================  ==============================
``inbound_write_sizes``                300 writes of 1 byte to 4 KiB at every offset, some ending near   Interface Specification 6.1
                                       a 4 KiB boundary: AXI bytes in order, bursts INCR within 4 KiB
``inbound_read_sizes``                 256 reads of 1 byte to 4 KiB: completions by the rules of         Interface Specification 6.2
                                       section 1, AR bursts INCR within 4 KiB and covering the read
``inbound_write_latency``              Last DW of a write on LPHY receive to the rise of AWVALID         Target 3 of the requirements
=====================================  ================================================================  ==============================

2.3 Traffic, credits and reset
------------------------------

The following table lists the tests in ``dv/tests/top/test_tl_mixed.py``.

=====================================  ================================================================  ==============================
Test                                   Checks                                                            Covers
=====================================  ================================================================  ==============================
``both_directions_backpressure``       Outbound writes and reads with inbound writes and reads at once,  Interface Specification 5, 6
                                       backpressure on every port
``tiny_credits_both_ways``             The same with partner credits of PH 1, PD 16, NPH 1 returned 60   Interface Specification 4.2
                                       cycles late, writes of 256 bytes at most
``reset_mid_traffic``                  Reset in traffic, an AXI read, an AXI write and an APB read in    Interface Specification 10
                                       the first cycle after it (SLVERR, DL_Up low), link restart and
                                       clean traffic afterwards
=====================================  ================================================================  ==============================

2.4 Messages
------------

The following table lists the tests in ``dv/tests/top/test_tl_messages.py``.

=====================================  ================================================================  ==============================
Test                                   Checks                                                            Covers
=====================================  ================================================================  ==============================
``intx_messages``                      Assert_INTx of each pin takes effect only after the earlier       Interface Specification 7
                                       write has its B, ``INTX_STATUS`` follows, Deassert_INTx clears,
                                       ``intx_o`` clears when DL_Up falls
``error_messages``                     ERR_COR, ERR_NONFATAL and ERR_FATAL set ``ROOT_STATUS``,          Interface Specification 7,
                                       ``ERR_STATUS``, counters and outputs, clear on write-1, no        Register Map 6.5
                                       containment unless enabled, then containment
``pme_message``                        PM_PME sets ``pme_o`` and ``PME_STATUS`` until cleared            Register Map 6.6
=====================================  ================================================================  ==============================

2.5 Design review cases
-----------------------

The following table lists the tests of the design review cases that the transaction layer covers. They are in ``dv/tests/top/test_tl_review.py``. Case 7 is covered by the data link tests and case 10 by timing.

=====================================  ================================================================  ==============================
Test                                   Checks                                                            Covers
=====================================  ================================================================  ==============================
``rx_full_duplicates_bad_lcrc``        Posted buffer filled with AW, W and B held, the block's Acks      Design review case 1
                                       lost so the partner replays, every third replay with a bad LCRC:
                                       memory equal to the model, DUP_TLP and BAD_TLP counted, no
                                       receiver overflow
``completion_bit_errors``              120 split reads, one completion in five with a bit flipped in     Design review case 2
                                       Byte Count, Lower Address or Tag on the wire: data correct, no
                                       unexpected completion
``one_dw_completions_256_reads``       256 one-DW reads held, then answered back to back, four           Design review case 2
                                       completions per beat
``poisoned_completion_at_timeout``     Split reads whose last completion is poisoned and aimed at the    Design review case 3
                                       measured timeout in 2-cycle steps from 24 cycles before to 24
                                       after: exactly one SLVERR each, later reads on reused indices
                                       correct
``poisoned_and_unsupported_flood``     200 poisoned writes and 100 I/O, configuration and locked reads,  Design review case 4
                                       then 600 writes at full rate: one UR completion per request,
                                       no poisoned data in memory, credits return
``np_credits_withheld_tag8``           NP credit returns withheld past a 2-tick timeout with 20 reads    Design review case 5
``np_credits_withheld_tag10``          queued: every read SLVERR, cancelled reads never sent, the stale
                                       completion counted as unexpected after the index is reused
``firewall_miss_ordering``             Write outside every firewall window ahead of a completion for a   Design review case 6
                                       core's read and a DMA read: both finish, UR counted
``slow_b_msi_and_read_fence``          B held for 50 to 400 cycles at a time, writes, MSI writes and     Design review case 8
                                       reads mixed: fence rules, memory and MSI data
``containment_256_reads``              256 reads of 1 to 4 narrow beats held at the partner, all 256     Design review case 9
                                       accepted and unanswered when LinkUp is lost: every read SLVERR,
                                       cycles to the last error response
=====================================  ================================================================  ==============================

2.6 Second review cases
-----------------------

The following table lists the tests in ``dv/tests/top/test_tl_review2.py``.

=====================================  ================================================================  ==============================
Test                                   Checks                                                            Covers
=====================================  ================================================================  ==============================
``write_read_pme_order``               Write W1 with its B held, a read of the same address and PM_PME:  Second review (a)
                                       no AR and no PME before W1's B, the read returns W1's data
``stray_completion_full_ring``         A completion with a stale generation while 256 reads of 128       Second review (b)
                                       bytes fill the ring behind a held B: all reads complete, only an
                                       advisory error
``link_disable_slow_link_down``        Containment by ERR_FATAL with nothing outstanding, LinkUp         Second review (c)
                                       dropped 250 to 320 cycles later: link-disable and containment
                                       held until LinkUp falls
``long_retrain``                       Recovery held for 12 replay timeouts with 16 TLPs                 Second review (d)
                                       unacknowledged: no retrain request and no REPLAY_TO while it is
                                       high
``ido_completion_order``               A completion for an IDO read held behind six posted writes of     Second review (e),
                                       the root waiting for partner credits: it leaves after them        Interface Specification 11
``nullified_no_error``                 Twelve nullified TLPs: no Nak, no BAD_TLP, NULLIFIED counted      Second review (f),
                                                                                                         Interface Specification 4.3
=====================================  ================================================================  ==============================

2.7 Closure cases
-----------------

The following table lists the tests in ``dv/tests/top/test_tl_closure.py``. Each checks one rule of the interface specification that an earlier design broke.

=====================================  =================================================================  ===========================
Test                                   Checks                                                             Covers
=====================================  =================================================================  ===========================
``illegal_initfc_posted_data``,        InitFC with 7 posted data credits, or 7 completion data credits,   Interface Specification 4.2
``illegal_initfc_completion_data``     below the minimum of 8 (one 128-byte payload): FCPE,
                                       containment, an outcome for every outbound request
``over_advertised_*`` (six tests)      UpdateFC that leaves one credit more than half the counter range   Interface Specification 4.2
                                       available, for P, NP and Cpl headers and data: FCPE counted once,
                                       containment, every request answered, traffic after the restart
``stray_completion_burst``             256 reads fill the completion ring behind a held B, then strays    Interface Specification 5.5
                                       of every kind (unused tag, old generation, wrong Requester ID,
                                       too long), then the valid completions: every read OKAY with its
                                       data, each stray counted once as unexpected
``issued_writes_*`` (four tests)       Containment by a fatal error or LinkUp loss at random cycles       Interface Specification 9
                                       during long inbound writes with W and B backpressure: fabric
                                       memory holds every write whole or not at all
``exact_counts_*``,                    Up to four bad LCRCs, bad DLLP CRCs or malformed TLPs per beat,    Register Map 6,
``counter_saturation``                 errors from several units at once: counters equal the model's      Interface Specification 11
                                       counts, and saturate at 0xFFFF
``writes_at_dl_up_fall``,              LinkUp loss swept cycle by cycle across outbound writes: OKAY      Interface Specification 5.3
``writes_at_dl_up_fall_backpressure``  exactly for writes whose last W beat came before DL_Up fell, no
                                       TLP on the LPHY after the fall
=====================================  =================================================================  ===========================

2.8 Register settings
---------------------

The following table lists the tests in ``dv/tests/top/test_regs_settings.py`` and ``dv/tests/top/test_updfc_lost.py``. Each checks the effect of a register setting against the model.

=========================================  ================================================================
Test                                       Checks
=========================================  ================================================================
``fc_resend_spacing``                      InitFC sets start FC_RESEND cycles apart (100 and 300)
``updfc_interval_spacing``                 Longest UpdateFC gap equals UPDFC_INTERVAL, no UpdateFC-Cpl
``updfc_zero_lost_updatefc``               UPDFC_INTERVAL of 0, every UpdateFC lost until the held writes
                                           reach AXI: the next UpdateFC-P within 65,536 + 145 cycles of the
                                           last lost one, and the queued writes land
``updfc_zero_lost_updatefc_vc1``           The same on VC1, within the two-VC bound of 65,536 + 241 cycles
``quarantine_index_reuse``                 No tracker index is reused within QUARANTINE ticks
``starvation_limit``                       STARVE reported after STARVE_LIMIT ticks, masked and severity cases
``cfg_ur_ones_setting``                    UR configuration reads give all ones with CFG_UR_ONES, else
                                           DECERR, and CPL_UR_CA counts each completion once
``err_ecrc_register``,                     Status, mask, severity and exact counter of the ECRC, FCPE,
``err_fcpe_register``,                     DLPE and receiver overflow errors, with containment when fatal
``err_dlpe_register``,
``err_rx_overflow_register``
=========================================  ================================================================

2.9 Directed tests of the designs
---------------------------------

The designers' directed tests of the same rules are in ``test_credit_design.py`` (partner credits, RO passing, replay buffer full), ``test_cpl_design.py`` (early completion check, a poisoned last completion meeting its timeout, a read held for 6 ticks with ``CPL_TIMEOUT`` at 0), ``test_req_design.py`` (write responses across a DL_Up fall, every outbound window, read admission at the R-beat limit) and ``test_err_design.py`` (issued writes under containment, error counts, every firewall window, the rarer error kinds). They run in ``make test`` with the rest of the suite.

``restart_mixed_infinite``, ``restart_mixed_infinite_nonposted`` and ``restart_mixed_infinite_completion`` in ``test_credit_design.py`` restart the link after an FCPE containment with one credit field of the type infinite and the other finite. Posted and completion credits go from 8 headers and 160 data credits to header infinite with 32 data credits and then to 8 headers with data infinite, and non-posted credits go from 4 and 4 to 0 and 4 and then to 4 and 0. In each period a burst of 16 requests of the type must run the finite field out at the partner with no overrun, FCPE or containment, and the partner holds the infinite field of its UpdateFCs at zero. Non-posted data credits are never consumed, because the burst is made of reads.

``restart_during_partial_write`` starts containment at nine offsets around an inbound write of which two of four W beats have landed, at seven more with poisoned writes or MSIs queued behind the held write, at ten offsets in a stream with nothing held, and at five offsets after an AW held with W free, so that a payload is read ahead of its header. Containment must wait for the held write, and the rounds with W held restart with W held again. The partner then sends 80 posted writes behind the held W, more than the 64 headers and 1024 data credits advertised. No UpdateFC P may leave more than the advertisement available and no receive overflow may occur, and once every write has landed exactly the advertised posted credits must be available. Probe p15 (the fault of p11 against ``restart_mixed_infinite``) is killed, and probe p16 (the fault of p12 against ``restart_during_partial_write``) survives.

2.10 Gaps and discard counts
----------------------------

The following table lists the tests in ``dv/tests/top/test_tl_gaps.py``, ``dv/tests/top/test_rx_refused.py``, ``dv/tests/top/test_rx_overrun.py``, ``dv/tests/reduced/test_reduced_overrun.py`` and ``dv/tests/top/test_discard_count.py``. The discard counts are those of ``DISCARD_COUNT``, modelled as two saturating halves that a read returns and clears.

=========================================  ==================================================================  ===========================
Test                                       Checks                                                              Covers
=========================================  ==================================================================  ===========================
``posted_order_wrap``                      A write with its B held, 2,100 writes outside every firewall        Interface Specification 6.2
                                           window, then a read: no AR before the held B, read data after the
                                           write, UR counted once per write
``bursts_across_64k_writes``               Writes that start up to 512 bytes below a 64 KiB boundary, as the   Interface Specification 5.2,
                                           manager's bursts split at 4 KiB and as single bursts across the      5.3
                                           boundary, sizes 4, 32 and 128 bytes: every TLP's address, Length
                                           and byte enables equal the model, bytes in order, OKAY
``bursts_across_64k_reads``                The same geometry for reads: TLPs cover exactly each burst's        Interface Specification 5.2,
                                           bytes, split at MRRS and 4 KiB, data and a response on every beat    5.3
``fcpe_four_per_beat``                     Groups of four UpdateFCs in one receive beat, legal or not by the   Interface Specification 4.2,
                                           credit model: FCPE counts each bad one                              8
``dlpe_two_per_beat``                      Groups of Acks in one beat naming ACKD_SEQ or nothing outstanding:  Interface Specification 4.3,
                                           DLPE counts each bad one                                            8
``rx_overflow_per_beat``                   Posted TLPs past the advertised headers behind a held AXI master,   Interface Specification 6.4,
                                           four to a beat: RX_OVERFLOW counts each, none reaches memory         8
``refused_completion_behind_overflow``     Six one-DW reads held at the partner, their completions queued      Interface Specification 5.5,
                                           among posted writes past the credits: a completion behind such a    6.4
                                           write in its beat is refused and its read ends in SLVERR at the
                                           timeout, the others complete, RX_OVERFLOW counts every TLP past
                                           the credits or behind one in its beat
``rx_overrun_vc0_recovers``                56 writes of 512 bytes sent past the VC0 data credits behind a      Interface Specification 6.4
                                           held AXI master with RX_OVERFLOW masked, then 30 within the
                                           credits: only the writes past the credits are dropped and counted,
                                           every later write lands once
``rx_overrun_vc1_recovers``                The same on VC1, 32 writes into its 8 KiB ring, then 12 within the   Interface Specification 6.4
                                           credits
``reduced_rx_overrun_vc0``                 Reduced build: the checks of ``rx_overrun_vc0_recovers`` at 16       Interface Specification 6.4
                                           posted header credits
``masked_overflow_posted_ring_recovers``   86 writes with RX_OVERFLOW masked, 23 past the VC0 data             Interface Specification 6.4
                                           credits: the other 63 reach the AXI master once
``discard_at_dl_up_fall``                  TLPs sent with the partner's Acks withheld, then writes queued      Interface Specification 4.4,
                                           behind an LPHY that takes nothing, LinkUp lost: the lower half       5.3
                                           counts every TLP of both, a write leaves it, a read clears it,
                                           none of the TLPs is sent after the return
``discard_in_containment``                 Four fatal errors while inbound writes and a PM_PME wait on a slow  Interface Specification 9
                                           AXI master: the upper half counts the writes never issued and the
                                           PM_PME if it never took effect, over two containments between
                                           reads, the issued writes land whole and in order
``discard_count_saturation``               Falls of 1,000 unacknowledged one-TLP writes until the lower half   Register Map
                                           passes 0xFFFF: 0xFFFF, then 0 on the next read, then exactly the
                                           next fall's count
=========================================  ==================================================================  ===========================

AXI forbids a burst across a 4 KiB boundary, but the AXI slave splits at 4 KiB itself, so the single bursts above check that split and the tracker's decode past bit 16. The upper half of ``DISCARD_COUNT`` is not driven to saturation. Containment discards at most the 64 posted headers that the block advertises, so 0xFFFF takes over a thousand containments, each a full link restart.

2.11 Max_Payload_Size
---------------------

The following table lists the tests in ``dv/tests/top/test_mps.py``. The MPS setting is written before the link comes up, and the partner's endpoint sends payloads of its own MPS. Outbound writes are made one at a time, so that the TLPs of each can be compared with the model's split, and run beside outbound reads and the partner's writes and reads.

===========================  ==================================================================  ===========================
Test                         Checks                                                              Covers
===========================  ==================================================================  ===========================
``mps_128_partner``          MPS 128, partner at P (1, 8), NP (1, 1), Cpl (1, 8): 40 writes of   Interface Specification
                             1 byte to 2 KiB split exactly as the model splits them at 128       4.2, 5.2, 6.2
                             bytes, AXI reads of 4 bytes to 2 KiB, partner writes of up to 128
                             bytes and reads of up to 1 KiB with completions of at most 128
                             bytes, data both ways, no error and no containment
``mps_256_partner``          The same at MPS 256 with the partner at P (1, 16), NP (1, 1) and    Interface Specification
                             infinite completion credits                                         4.2, 5.2, 6.2
``mps_512_credits_256``      MPS 512 against P (4, 16) and Cpl (4, 16): writes of 512 bytes to   Interface Specification 4.2
                             4 KiB split at 256 bytes, completions of at most 256 bytes, data
                             both ways, no error, no hang
``malformed_over_mps_128``,  MPS 128 or 256, Malformed made non-fatal: writes one DW longer      Interface Specification 6.4,
``malformed_over_mps_256``   than the setting, of twice the setting, of 512 bytes and of the     Register Map 6
                             setting at an unaligned start are Malformed and never reach
                             memory, writes of the setting pass. ``ERR_STATUS`` holds only
                             MALFORMED, its counter equals the model's count, and the header
                             log holds the first such header
``mps_register``             ``VERSION`` and ``CTRL`` reset values, codes 0 to 2 read back,      Register Map 3.2, 3.3
                             codes 3 to 7 leave the field unchanged while the other fields of
                             the write take effect, also under partial strobes
===========================  ==================================================================  ===========================

The following table lists the tests in ``dv/tests/top/test_mps_change.py``, which write ``CTRL.mps`` with the link up. The partner takes TLPs of the larger setting of a change and its endpoint answers at the smaller, so that every TLP that keeps the old limit is legal at the partner. The split and completion limit of each request come from the model at the setting the request was taken with.

==========================================  ==================================================================  ===========================
Test                                        Checks                                                              Covers
==========================================  ==================================================================  ===========================
``mps_change_between_transfers``            The setting changed with nothing in flight from 512 through 128,    Register Map 3.3,
                                            256, 512, 256 and 128 back to 512 bytes, read back from ``CTRL``,   Interface Specification
                                            with 12 writes split exactly as the model splits them, 6 AXI        4.2, 5.2, 6.2
                                            reads and 30 partner writes and reads at each setting, data both
                                            ways, no error and no containment
``mps_change_in_flight``                    Changes from 512 to 128, 128 to 256 and 256 to 512 bytes while a    Register Map 3.3,
                                            3,000-byte AXI write waits with its address decoded and its W       Interface Specification
                                            beats held, a partner read of 4,032 bytes has sent its first        5.2, 6.2
                                            completion, an AXI read of 3,500 bytes and 8 partner writes are in
                                            flight. The held write is split at the old limit and the next
                                            write at the new one, the partner read's completions keep the old
                                            limit and the next read's take the new one, both compared with the
                                            exact split of the model, the AXI read returns
                                            the endpoint's data, no error, no partner fault
``mps_change_in_flight_16_credits``         The same from 128 to 512 and 512 to 128 bytes against P (4, 16)     Interface Specification 4.2
                                            and Cpl (4, 16), so that 512 bytes is held to 256
``mps_change_queued_writes``                Four 1,500-byte writes whose AWs are taken with W held, then a      Register Map 3.3,
                                            change from 512 to 128 bytes: the first three, decoded one cycle    Interface Specification 5.2
                                            after their AWs, are split at 512, and the fourth, decoded after
                                            the first write's last W beat, at 128, each limit taken from the
                                            model's decode cycle
``mps_change_read_ar_held``                 A partner read of 4,032 bytes held with its AR raised while the     Register Map 3.3,
                                            setting changes from 512 to 128 bytes: its completions are split    Interface Specification 6.2
                                            exactly at 512 and those of the next read at 128, no error
``malformed_after_mps_change``              Malformed made non-fatal, the setting changed with the link quiet   Register Map 3.3, 6
                                            to 128, 512, 256 and 512 bytes: partner writes above the setting
                                            are Malformed and never reach memory, those at or below it do.
                                            ``ERR_STATUS`` holds only MALFORMED and its count equals the
                                            model's
==========================================  ==================================================================  ===========================

2.12 Held Reads and the End of Containment
------------------------------------------

The following table lists the tests in ``dv/tests/top/test_read_wait.py``, ``dv/tests/top/test_ctm_stream.py``, ``dv/tests/top/test_ctm_owed.py``, ``dv/tests/top/test_ctm_late.py``, ``dv/tests/top/test_ctm_read_held.py`` and ``dv/tests/top/test_ar_admission.py``.

===============================  ==================================================================  ===========================
Test                             Checks                                                              Covers
===============================  ==================================================================  ===========================
``read_wait_5000_writes``        ``m_axi_arready`` held low while the partner sends five reads,      Interface Specification 6.2
                                 each after a write of the bytes it reads and ahead of 1,300
                                 writes of 4 bytes, 6,505 writes in all. Every write has its B
                                 before ARREADY is released, then every read completes with the
                                 bytes the model gives and no AR leaves before the writes ahead of
                                 its read have their B. The reads' stamps lie about a third of the
                                 4,096 range apart
``read_wait_dropped_writes``     The same with every third passing write outside every firewall      Interface Specification
                                 window, so that it retires by its drop: UR counted once for each    6.2, 6.3
``ctm_stream_surprise_down``     A new address on both AXI slave channels every cycle, with R and    Interface Specification
                                 B always taken and partner writes in flight, through a LinkUp       5.3, 9
                                 loss: containment ends within the bound, one response per
                                 request in order per ID with a code the response rules allow,
                                 OKAY reads with the endpoint's data, every write TLP equal to its
                                 write, then the stream through the restarted link and checked
                                 writes and reads both ways
``ctm_stream_surprise_down_``    The same with an inbound write issued before the LinkUp loss and    Interface Specification 9
``held_b``                       its B held 400 cycles into containment, so that the B sets T0
``ctm_stream_fatal_error``       The same as the last through a Malformed TLP, fatal at reset        Interface Specification 9
``ctm_owed_surprise_down``       The checks of ``ctm_stream_surprise_down`` with memory, I/O, ECAM   Interface Specification
                                 Type 0 and Type 1 and out-of-window requests of 4 bytes to 4 KiB    5.1, 5.3, 9
                                 on both channels, writes of up to 256 narrow beats among them,
                                 and WVALID held low for random stretches until the LinkUp loss, so
                                 that W beats are owed at T0. The partner answers I/O and Type 0
                                 requests SC and Type 1 requests UR
``ctm_owed_fatal_error``         The same through a Malformed TLP, WVALID held low for stretches     Interface Specification 9
                                 until two cycles before LinkUp falls, 300 cycles after
                                 link-disable, so that LinkUp sets T0
``ctm_owed_fatal_error_held_b``  The same with an inbound B held 400 cycles into containment and     Interface Specification 9
                                 the W stretches ending at its release, so that the B sets T0
``ctm_owed_narrow_bursts``       Memory writes of 256 beats of 4 bytes only, every W beat held       Interface Specification 9
                                 until the LinkUp loss and no partner writes, so that four whole
                                 bursts owe at T0 and LinkUp sets it
``ctm_owed_gaps_through``        The stream of ``ctm_owed_surprise_down`` with the W stretches       Interface Specification
                                 going on through containment: the bound does not apply, and the     5.3, 9
                                 test checks that containment ends and that every request gets
                                 exactly one response with an allowed code
``ctm_late_burst_after_t0``      Six containments by a Malformed TLP with 16 reads held at the       Interface Specification
                                 partner and a 256-beat write whose W beats are held until           5.3, 9
                                 containment starts. Once the AXI slave is open, LinkUp is dropped
                                 and the address of a 256-beat write of 16-byte beats is released
                                 2 cycles before to 3 cycles after the drop. Each containment must
                                 end within 1,024 + W + L cycles of T0, a burst taken in or after
                                 T0 must take its first W beat in O + 3, its B in O + 262 and end
                                 containment in O + 264, every request gets exactly one response,
                                 SLVERR and after its last W beat, and at least one burst must be
                                 taken in or after T0 during containment
``ctm_read_held_r``              Three containments by a LinkUp loss in DL_Active one cycle after    Interface Specification 9
                                 the AR of a 512-byte inbound read, with ``m_axi_rvalid`` held for
                                 3,000, 4,000 and 5,000 cycles from the rise of ``contain_o``. No R
                                 beat may be taken while held, every R beat owed must be taken
                                 before the end, the last one must set T0, more than 1,024 cycles
                                 after LinkUp low, and containment must end within 1,024 cycles of
                                 it. After each restart no completion for the read may reach the
                                 partner and no TLP may be sent on the link, and checked writes and
                                 reads both ways follow the last round
``ar_admission_owed_beats``      27 reads of 16 beats of 4 bytes held at the partner, then one of    Interface Specification 5.4
                                 256 beats: no AR handshake takes the owed R beats past 448, and
                                 after a LinkUp loss every read taken is answered within 512 cycles
``ar_admission_ring_space``      64 reads of 512 bytes held at the partner fill the 32 KiB           Interface Specification 5.4,
                                 completion buffer: a 65th read gets no AR handshake while they      5.5
                                 are held, then all 65 complete with the endpoint's data
``ar_held_at_owed_beats``        Reads held at the partner up to 448 owed R beats: ARREADY stays     Interface Specification 5.4
                                 low for the next burst until the beats are answered
``ar_held_for_ring_space``       Reads held at the partner fill the completion buffer: ARREADY       Interface Specification 5.4
                                 stays low for the next read until space returns
===============================  ==================================================================  ===========================

Every pin that these tests use for the bound is read at the falling edge, where it holds the value that the next rising edge samples, so inputs, outputs and handshakes share one cycle count. Containment starts in the first cycle with ``contain_o`` high and ends in the first cycle after it with ``contain_o`` low. T0 is the latest of the first cycle of containment in which ``lphy_link_up_i`` is sampled low, the last cycle of containment with a B handshake on the AXI master and the last cycle of containment with an R handshake on the AXI master. The W beats owed at T0 (W) are the beats of every write whose AW handshake came before T0, less the W handshakes before T0. L is taken from the AW and AR handshakes of the containment as given below. The first cycle with ``contain_o`` low must come no later than T0 + 1,024 + W + L, and each request taken before the last cycle of containment must have its response by then. The tests also check the conditions of the bound from T0 to the end: ``s_axi_bready`` and ``s_axi_rready`` high, and WVALID high in every cycle in which an accepted write owes a beat. A cycle with WVALID low is allowed only while the oldest write still owing was taken in an open cycle O (``contain_o``, ``s_axi_awready`` and ``s_axi_arready`` high) and the cycle is O + 2 or earlier. This is the W offer condition of the Interface Specification (9) exactly, so a legal run cannot fail it. AUTO_RESTART is left at its reset value and no release is written in these tests, so the release clash condition holds. The stream stops well past the bound, so that a block that waits for a quiet AXI slave still ends containment and the test reports by how much it missed the bound.

Every read must get as many R beats as its ARLEN gives, the last with RLAST.

A burst can be taken in or after T0 only while the outbound side has drained and the rest of the block has not, which lasts a few cycles after LinkUp is sampled low. ``ctm_late_burst_after_t0`` therefore keeps LinkUp high through containment (the LPHY model is given a LinkUp fall delay of 2^30 cycles), waits until ``s_axi_awready`` and ``s_axi_arready`` are both high, and then drops LinkUp itself with the late address held back by the AXI manager for a set number of cycles. L is taken from the AW and AR handshakes of the containment, with each burst's address, length and size read at the pins, as the Interface Specification (9) gives it, from the last cycle with an AW or AR handshake in or after T0 and the longest burst taken in it, with 12 cycles in place of 10 for a burst across 64 KiB. Every burst of the test is one aligned 4 KiB or less, so none crosses. The test also computes L from the requests it sent and fails if that differs from the figure of the pin monitor.

The AXI manager makes the next AW only once the W beats of the last write are queued, and queues two W beats, so it is run with unbounded queues to offer an address on both channels every cycle while W beats are held.

A request taken with DL_Up low or ``contain_o`` high must get SLVERR, also outside every window, and so must a write whose last W beat comes in or after the first cycle with DL_Up low. A posted or out-of-window write finished before that cycle, with ``contain_o`` low from its AW until 4 cycles after its last W beat, and every request with DL_Up high and ``contain_o`` low from 4 cycles before it was taken until its response, must get the response it has with the link up (OKAY, DECERR outside every window, and DECERR for a Type 1 write or all ones with OKAY for a Type 1 read completed with UR). The others may also get SLVERR from containment. The 4-cycle margin covers the decode cycle, which the ports do not show.

2.13 Held Completions
---------------------

The following table lists the tests in ``dv/tests/top/test_cpl_wait.py``. In each, ``s_axi_rready`` is held low while five groups of 40 AXI reads (one of 1 KiB and 39 of 64 bytes) are answered by the partner, each group ahead of 1,300 partner writes of 4 bytes, so that the completions' order stamps lie about a third of the 4,096 range apart. The first completions have 6,500 writes behind them, and the test fails unless at least one held read has half the stamp range of writes behind it when every write has its B.

==========================  ==================================================================  ===========================
Test                        Checks                                                              Covers
==========================  ==================================================================  ===========================
``cpl_wait_5000_writes``    R released while the partner sends 1,500 more writes. Every read    Interface Specification
                            returns the endpoint's data in one R burst with OKAY on its own     5.3, 11
                            ARID, its first R beat after the B responses of every write burst
                            sent ahead of its completions, one response per request
``cpl_wait_writes_stop``    The writes stop before R is released. The held reads must then      Interface Specification
                            complete with no write in flight, and a sixth group, answered       5.3, 11
                            behind 24 writes whose B is held, must not return R until those
                            B responses are given
``cpl_wait_one_id``         The last with all 240 reads on one ARID                             Interface Specification 5.3
==========================  ==================================================================  ===========================

2.13 Completion Order and the Completion Header Queue
-----------------------------------------------------

The following table lists the tests in ``dv/tests/top/test_cpl_ring_hold.py`` and ``dv/tests/reduced/test_reduced_cpl_burst.py``. Every read is 8 bytes at 60 bytes past a 64-byte block, issued as 4-byte AXI beats, so that it is one MRd of two DWs answered by two one-DW completions. Blocks whose end is a 512-byte boundary are skipped, because the MRRS split at reset would make two MRds of them. Every completion is checked against the model's completion rules before it is sent. ``s_axi_rready`` is always high, and ``CPL_TIMEOUT`` stays at its reset value of 1,024 ticks, far beyond the cycle budget, so a read that is never answered ends at the cycle watchdog rather than in SLVERR.

====================================  ==================================================================  ===========================
Test                                  Checks                                                              Covers
====================================  ==================================================================  ===========================
``split_read_held_while_ring_laps``   256 reads R0 to R255. R255's first completion is sent, then both    Interface Specification
                                      completions of R0 to R254, holding R255's second. After R0 to       5.3, 5.5
                                      R254 return, five 4 KiB reads (64 completions each) and 128 more
                                      8-byte reads are answered in full. With R0 to R255 their space
                                      adds up to the 2,048 granules of the 32 KiB completion buffer.
                                      The reads behind R255 are on other ARIDs and must all return
                                      while R255 waits. Then R255's second completion: every read
                                      OKAY with the endpoint's data exactly once, no Receiver
                                      Overflow, Malformed TLP, Unexpected Completion or completion
                                      timeout, no containment. Cycle budget 60,000
``reduced_completion_burst``          Reduced build: 256 reads held at the partner, then answered back    Interface Specification
                                      to back, two one-DW completions each, more than the 256             4, 5.5
                                      completion headers. Every read OKAY with the endpoint's data, no
                                      Receiver Overflow, no containment
====================================  ==================================================================  ===========================

Reads owe two R beats each, so the R-beat limit of 448 admits 224 of them at first. The first test therefore answers R0 to R31 in full until R255 is issued, and the second test's first burst is 448 completions, with the last 32 reads answered on arrival. The reads behind R255 return while it waits because a read whose data is complete may pass an older read of another AXI ID (Interface Specification 12.6).

2.14 Completions Held in the Completion Queue
---------------------------------------------

The following table lists the tests in ``dv/tests/top/test_cpl_hold.py``. Each holds the handshake between the completion queue of the receive buffers and the outbound tracker from the testbench, so that completions wait in the queue while posted writes pass them and retire. Both top-level nets of the handshake, ``cq_valid`` and ``cq_ready``, are forced to 0 while the queue is empty and released together. The receive buffers then see ready low and the tracker sees valid low, so neither side counts a transfer the other does not. A force of ``cq_ready`` alone is not enough. In a diagnostic run of ``cpl_held_writes_stop`` with only that net forced, the tracker's ring assertion ``a_ring_credit_range`` stopped the run soon after the hold began, which shows that the tracker does not see that net as its own ready and goes on taking completions that the receive buffers keep. The simulator ignores a force on a net that its build does not mark forceable, without an error, so the top is built with ``dv/tests/forceable.vlt`` and the tests read both nets back. ``CPL_TIMEOUT`` is 0, ``s_axi_rready`` is low until the release in the first two tests, and every read is 128 bytes answered by one completion with RO clear.

================================  ==================================================================  ===========================
Test                              Checks                                                              Covers
================================  ==================================================================  ===========================
``cpl_held_writes_continue``      Two reads answered before the hold. Five times a 64-byte write,     Interface Specification
                                  a completion and 1,300 writes of 4 bytes, 6,505 writes in all, so   5.3, 11
                                  that more than 4,096 pass the first held completion and retire.
                                  A sixth completion follows a write whose B is held. At the
                                  release 3,000 more writes are sent and B is given again. Every
                                  read OKAY with
                                  the endpoint's data, the first cycle in which its R data is
                                  offered after the B of every write burst the partner put on the
                                  link ahead of its completion, no read behind 1,000 or more B
                                  responses of writes sent after the release, no error counted,
                                  every write on the AXI master in order
``cpl_held_writes_stop``          The same with no writes after the release. The read behind the      Interface Specification
                                  held B must not return in the 2,000 cycles before its B is given    5.3, 11
``cpl_held_later_writes_held``    Three completions, each behind a 64-byte write, passed by 4,076,    Interface Specification
                                  4,016 and 3,956 retired writes of 4 bytes. Then B is held and 160   5.3, 11
                                  later writes are received, the first followed by a fourth
                                  completion. At the release, with B still held, each of the three
                                  reads must return within 2,000 cycles and the fourth must not.
                                  Then B is given. Every read OKAY with the endpoint's data, R data
                                  after the B of every write burst ahead of its completion, no error
                                  counted, every write on the AXI master in order
================================  ==================================================================  ===========================

The first two tests pass on this design (``make test``). The hold is forced and released between clock edges, because a force applied at a rising edge takes effect at once in the simulator, so the registers saw the release in the same edge at which the assertions still sampled the hold, and the queue's assertion ``a_cplq_out_hold`` fired on the release in an earlier version of the tests. With the completion queue's stamp ageing taken out (probes p05 and p06, Verification, section 7) both tests fail at the receive buffers' assertion ``a_rxb_cpl_mark_young``.

In ``cpl_held_later_writes_held`` the three completions are 20, 80 and 140 writes short of a stamp range behind the posted count when the later writes begin, so at the release each is just over a stamp range behind while the 160 later writes are received and have no B. A completion that left the queue with its own stamp would then read as that many writes ahead of the retired count and wait for B responses of writes received after it. The documents give no bound from the release of the queue to R data, so 2,000 cycles is taken, about eight rounds of the tracker's 256-cycle scan. The memory model of the AXI master queues two B responses and then takes no more writes, so the test deepens its B queue to 160, and 128 later writes reach the master, its outstanding limit. The wrap cannot make a completion pass an earlier write, because a completion that still owes a write lies less than 1,090 posted TLPs behind the posted count (Inbound Bridge, section 2.4) and its own stamp is read correctly with or without the ageing. The fourth completion checks that rule with its write's B held.

The following table gives the runs of ``cpl_held_later_writes_held``, the first through the pytest entry of ``make test`` with ``-k`` together with the other two tests on two workers, and the probes by ``FRP_MUTANT_TABLE=dv/mutants/probes.csv python3 dv/mutants/run.py p17 p18 --jobs 2``, once as it stands and once with ``--no-assert``. Probes p17 and p18 take the completion queue's stamp ageing out as p05 does, p17 on the shared build and p18 built alone.

=========================  ========  ==================================================================
Run                        Outcome   Note
=========================  ========  ==================================================================
Design                     pass      About 11,300 cycles and 14 s. The three reads return 9, 15 and 21
                                     cycles after the release at cycle 9,199
p17 and p18                fail      ``a_rxb_cpl_mark_young`` at about 3,800 cycles (10.6 us), during
                                     the hold, 8 s and 44 s with p18's build
p17 and p18, assertions    fail      None of the three reads returned within 2,000 cycles of the
off                                  release, at cycle 11,199, 16 s and 47 s with p18's build. The
                                     shared build with no plusarg passes
=========================  ========  ==================================================================

2.15 Completion Retry Status
----------------------------

The following table lists the tests in ``dv/tests/top/test_crs.py``. The partner answers each request with the status under test, and the expected responses come from the reference model's rule for Interface Specification 5.3. Before each completion that is not SC the header log is re-armed, and after it ``HDR_LOG_CTRL`` and ``HDR_LOG_DW0`` to ``HDR_LOG_DW3`` are compared with the states that the model's header log allows. No completion status loads the log, neither one that raises no error nor one that raises CPL_UR_CA, which the Register Map (6.4) leaves out of the logged errors. Each of the first four tests then loads the log with a stray completion (tag 0x005, an Unexpected Completion), sends three status completions that must leave it held, and re-arms it, after which ``valid`` must read 0 and the DWs must keep the stray's header.

==============================  ==================================================================  ===========================
Test                            Checks                                                              Covers
==============================  ==================================================================  ===========================
``crs_configuration_reads``     CRS on Type 0 and Type 1 reads with ``cfg_ur_ones`` set and clear,  Interface Specification
                                then UR and CA: response, all ones, CPL_UR_CA only for UR and CA,   5.3, Register Map 6.4
                                header log after each, first-error hold and re-arm, index reuse
``crs_configuration_writes``    The same for configuration writes                                   Interface Specification
                                                                                                    5.3, Register Map 6.4
``crs_memory_and_io``           CRS on a memory read, an I/O read and an I/O write: DECERR and      Interface Specification
                                CPL_UR_CA, header log, first-error hold and re-arm                  5.3, Register Map 6.4
``reserved_completion_status``  Statuses 3, 5, 6 and 7 handled as UR, all ones included, header     Interface Specification
                                log, first-error hold and re-arm                                    5.3, Register Map 6.4
``crs_split_read``              A 256-byte memory read answered in four completions of 64 bytes     Interface Specification
                                with CRS in place of each in turn: DECERR on both R beats and       5.3, 5.5, 11
                                CPL_UR_CA once. Twice the SC completions after the CRS are sent
                                too, and each is an Unexpected Completion, logged
``crs_reads_outstanding``       Six 128-byte memory reads on six ARIDs held at the partner and      Interface Specification
                                answered in a random order, CRS for one of them (first, fourth,     5.3
                                sixth): DECERR for it, OKAY with the partner's data for the
                                others, CPL_UR_CA once a round, header log
==============================  ==================================================================  ===========================

The error field of ``HDR_LOG_CTRL`` keeps its value after a re-arm, as the DWs do, and is compared in every read. Every read of the two memory read tests is one request, because the Interface Specification does not give the R response of the beats of a read whose requests end with different outcomes.

The following table gives the outcome of the six tests, run on their suite seeds through the pytest entry of ``make test`` with ``-k test_crs`` on two workers, on the design of this revision.

==============================  ========  ================================================================
Test                            Outcome   Note
==============================  ========  ================================================================
``crs_configuration_reads``     pass      10,291 cycles, 23 s
``crs_configuration_writes``    pass      9,346 cycles, 19 s
``crs_memory_and_io``           pass      10,192 cycles, 23 s
``reserved_completion_status``  pass      10,248 cycles, 20 s
``crs_split_read``              pass      2,431 cycles, 4 s. The four SC completions sent after a CRS
                                          each counted once as an Unexpected Completion
``crs_reads_outstanding``       pass      1,181 cycles, 2 s
==============================  ========  ================================================================

2.16 Second Virtual Channel
---------------------------

The tests of the second virtual channel are in ``dv/tests/top/test_vc_targets.py`` (targets) and ``dv/tests/top/test_vc_rules.py`` (rules), on the harness of ``dv/tests/top/test_vc_env.py``. Unless a test says otherwise, both sides enable VC1 with the same maps in one APB write each, TC3, TC5 and TC6 on VC1, TC1 and TC2 on VC0, TC4 and TC7 unmapped, and the test waits for ``VC_STATUS.vc1_ready`` and for the partner's own VC1 negotiation. The partner advertises 127 posted headers and 2,047 posted data credits on VC1. Outbound requests carry their TC in ``s_axi_awuser`` and ``s_axi_aruser``. The harness checks every AXI master AW and AR against the model's map (ID 0 for VC0, ID 1 for VC1, the TLP's TC in the user field), the inbound write order per VC, and the bytes of the outbound writes of each TC in order. Expected AXI responses come from the model's AXI request rule, which ranks DL_Up and containment first, the address windows next and the TC last (Interface Specification 12.4).

The following table lists the target tests. Each prints its figure as a ``MEASURED`` line and fails when the figure misses the target. Section 3 gives the figures on the current design.

========================================  ==================================================================  ==============================
Test                                      Checks and measures                                                 Target
========================================  ==================================================================  ==============================
``vc1_throughput_both_ways``              256-byte posted writes both ways on TC3, TC1 to TC7 on VC1, set up  95% of the link TLP rate,
                                          and measured as ``throughput_both_ways`` over 2,000 TLPs each way.  Interface Specification 12.5
                                          No write on another TC, AXI and endpoint memory against the model
``vc_weights_even``,                      Outbound 256-byte writes of TC0 and TC3 offered on the AXI slave    95% together, each VC's share
``vc_weights_three_to_one``               in the order of the weights, ``VC_ARB`` 1:1 and 3:1, over 2,000     within 5 points of its
                                          TLPs. A VC is loaded while it has writes with a B response that     weight's share, Interface
                                          have not reached the partner. The shares are taken over the TLPs    Specification 12.7
                                          sent while both VCs are loaded, and at least 1,000 of them must be
``vc1_isolated_from_vc0_credits``         The partner withholds every VC0 credit return for 20,000 cycles.    95% of the link TLP rate; at
                                          With 32 VC0 non-posted and 16 posted headers advertised, 256 VC0    most 4 cycles over idle,
                                          reads of 4 bytes (32 sent, 224 held, VC0's share of the tracker)    findings V2 and V7
                                          and 24 VC0 writes (8 held) are offered first. VC1 writes both
                                          ways follow at once over 2,000 TLPs, then eight VC1 3-DW reads
                                          with no VC1 write queued, LPHY ready always high, against eight
                                          taken before the hold. All of it must end within the hold. After
                                          the release every VC0 request completes with the endpoint's data
``vc1_reads_past_held_vc0_b``             80 outbound VC1 reads of 512 bytes (40 KiB, over the 32 KiB of the  Finding V1
                                          VC0 ring) and 16 inbound VC1 reads of 512 bytes, first idle, then
                                          with the B of 64 VC0 inbound writes held and a VC0 read whose
                                          completion comes behind them. Every read returns its data, the
                                          inbound reads issue on ARID 1, the VC0 read waits until the B
                                          responses are given
``vc1_read_latency``                      3-DW read on TC3, AR handshake to first DW on the LPHY, eight       10 cycles
                                          samples
``vc1_write_latency``                     Inbound write on TC3, last DW on the LPHY to AWVALID, eight         16 cycles
                                          samples
``vc_containment_256_both``               256 reads of 1 to 4 beats of 32 bytes, the odd ones on VC1 (128     512 cycles
                                          each, 192 and 256 beats owed), held at the partner. LinkUp loss:
                                          every read SLVERR, cycles to the last, VC1 negotiates again
``vc1_idle_throughput_both_ways``,        The release 1.0 targets on TC0 with VC1 enabled, negotiated and     95%, 85%, 10 cycles,
``vc1_idle_throughput_under_errors``,     idle. The error run uses 3,000 TLPs with errors against 1,500       16 cycles, 4 cycles and
``vc1_idle_read_latency``,                clean. ``vc1_idle_dl_up_fall`` drops LinkUp in six rounds, VC1      512 cycles, the requirements
``vc1_idle_write_latency``,               negotiated in each. ``vc1_idle_containment_256`` holds 224 VC0
``vc1_idle_dl_up_fall``,                  reads and 32 VC1 reads (the four-beat ones, 128 beats owed) at the
``vc1_idle_containment_256``              LinkUp loss
========================================  ==================================================================  ==============================

The held-B test has no figure of its own in the specification, so it accepts up to 10% and 100 cycles over the idle run for the LPHY model's random acceptance and the partner's random delays. The isolation test offers 256 VC0 reads, and only 224 fit VC0's share of tracker entries at the reset ``VC1_SHARE``. It therefore lets the partner answer the first 32, which use the 32 VC0 non-posted credits advertised, and the other 224 stay within the share while the credits are withheld. A VC0 read beyond the share would hold the AR channel for both VCs (Interface Specification 12.6).

The following table lists the rule tests.

=====================================  ==================================================================  ==============================
Test                                   Checks                                                              Covers
=====================================  ==================================================================  ==============================
``vc_every_tc_both_ways``              A write and a read on each of TC0 to TC7 from the AXI slave, then   Interface Specification 12.4,
                                       from the partner, which puts TC4 and TC7 on VC0. Responses from     12.9
                                       the model, TLPs at the partner exactly on the mapped TCs,
                                       VC_UNMAPPED 4 and MALFORMED 4 (made non-fatal), the first unmapped
                                       TLP in the header log, AXI IDs and user fields, completions with
                                       the request's TC
``vc_unnegotiated_tc_in_id_order``     VC1 enabled here only. 16 reads on one ARID and 16 writes on one    Finding V5
                                       AWID alternate TC0 and TC3, the TC0 reads held at the partner
                                       until the DECERRs are due: each response in its ID's order as the
                                       model gives it, no TC3 TLP, VC_UNMAPPED 16. Then TC3 answers once
                                       the partner negotiates VC1
``vc_same_beat_four_per_beat``         64 VC0 and 32 VC1 reads of two one-DW completions each, with 56     Finding V4
                                       VC0 and 24 VC1 one-DW posted writes held in the receive queues by
                                       the AXI master. The completions are then sent with 8 more writes
                                       of each VC among them, filling both queues. Data, memory, no error
                                       counted, and as a check of the stimulus at least 10 receive beats
                                       with four TLP ends of both VCs, one with writes of both VCs and
                                       one with completions of both VCs
``vc1_read_passes_held_vc0_writes``    B of 8 VC0 inbound writes held: the VC1 inbound read issues and     Interface Specification 12.8,
                                       completes and the VC1 outbound read returns R, the VC0 inbound      12.10
                                       read does not issue and the VC0 outbound read does not return
                                       until the B responses are given
``vc1_receiver_overflow``              40 VC1 writes from a partner that ignores its VC1 credits, AXI      Interface Specification 12.9
                                       writes held: RX_OVERFLOW, containment, not every write on AXI
``vc1_flow_control_protocol_error``    A VC1 UpdateFC with 8 completion headers after infinite ones: FCPE  Interface Specification 12.9
                                       and containment
``vc1_starvation_limit``               One VC1 posted header advertised and its return withheld,           Interface Specification 12.9
                                       ``STARVE_LIMIT`` of 2 ticks: STARVE and containment no earlier
                                       than one tick after the writes
``vc_both_loaded_under_errors``        TC0 and TC3 writes both ways, one error in 1,000 TLPs and DLLPs     85% of the error-free figure
                                       each way over 3,000 TLPs against 1,500 clean
``vc_link_loss_any_cycle``             Four LinkUp losses at random cycles under reads and writes of both  Interface Specification 12.2
                                       VCs, two of them while VC1 may still be negotiating. OKAY with the
                                       endpoint's data, SLVERR only with DL_Up low within the request's
                                       span, DECERR only on VC1 while it was not negotiated, one response
                                       each, then a round trip on each VC
``vc_reset_alone_mid_traffic``         The block alone reset under traffic of both VCs with LinkUp high.   Interface Specification 12.3
                                       An AXI read, an AXI write and an APB read in the first cycle
                                       after: SLVERR, ``VC_STATUS`` and ``VC_CTRL`` at reset values. Then
                                       link-disable, both VCs negotiate again, a round trip on each
``vc_completion_on_wrong_vc``          A TC3 read answered with a TC0 completion: UNEXP_CPL once, the      Interface Specification 12.4
                                       read ends in SLVERR by its 4-tick timeout, no containment
=====================================  ==================================================================  ==============================

The link-loss and reset tests check the AXI outcomes and the recovery of both VCs. They do not check the inbound write data across the loss, which the release 1.0 link-loss tests do for VC0.

The following table lists three tests that reach points of the VC1 cover plan that no other test reaches, two in ``dv/tests/top/test_vc_negotiation.py`` and one in ``dv/tests/top/test_cpl_hold.py``. VC0 carries TC0 to TC3 and VC1 carries TC4 to TC7 in the first two, and TC5 is the VC1 TC of all three.

=============================  ==================================================================  ================================
Test                           Checks                                                              Cover point
=============================  ==================================================================  ================================
``vc1_partner_fc_faults``      The partner's own fault injection drops 3, corrupts 3 and repeats   ``partner.vc1_fc_fault_injected``
                               3 of its VC1 InitFC1 and InitFC2 DLLPs. Once negotiated, it drops,
                               corrupts and repeats 2 VC1 UpdateFCs each under VC1 writes both
                               ways. Every fault used, Bad DLLP counted once per corrupted DLLP,
                               writes and read-backs of TC0, TC2 and TC5 against what was sent,
                               ``VC_STATUS`` negotiated and idle, no other error counted
``vc1_linkloss_both_init1``    VC1 InitFCs of both sides lost, so the block and the partner hold   ``partner.link_down_vc1_fc_init1``
                               VC1 in FC_INIT1 (``VC_STATUS`` pending for 2,000 cycles), then
                               LinkUp lost. After DL_Active VC1 negotiates again with traffic
                               checked and the inbound and outbound writes on the scoreboard
``cpl_held_vc1``               The completion queue's handshake held as in ``test_cpl_hold``,      ``g_cpl_age[1]`` of the receive
                               VC1 negotiated. Two 128-byte VC1 reads, each answered behind a      buffers, ``cov_rx_cpl1_aged``
                               64-byte VC1 write and followed by 1,400 VC1 writes of 4 bytes, so
                               that more than 1,280 VC1 posted TLPs pass the first completion and
                               retire. A third follows a VC1 write whose B is held and must not
                               return in the 2,000 cycles before that B. Every read OKAY with the
                               endpoint's data, its R data after the B of every VC1 write burst
                               received ahead of its completion, no error counted
=============================  ==================================================================  ================================


2.17 Read Order, Window Edges, Receive Packing and Credit Gates
---------------------------------------------------------------

The following table lists the tests in ``dv/tests/top/test_read_order_mix.py``, ``dv/tests/top/test_held_read_ids.py``, ``dv/tests/top/test_held_read_passing.py``, ``dv/tests/top/test_split_read_pass.py``, ``dv/tests/top/test_io_read_pass.py``, ``dv/tests/top/test_rside_stress.py``, ``dv/tests/top/test_rside_io_stress.py``, ``dv/tests/top/test_window_edges.py``, ``dv/tests/top/test_ecam_top.py``, ``dv/tests/top/test_rx_pack_mix.py``, ``dv/tests/top/test_ctm_credit_gates.py`` and ``dv/tests/reduced/test_reduced_pack_mix.py``. Their bounds on the R side's pass of a waiting read are the tests' own, because Interface Specification 12.6 gives no figure.

========================================================================================  ==================================================================  ===========================================
Test                                                                                      Checks                                                              Rule
========================================================================================  ==================================================================  ===========================================
``read_order_mix_ids_a`` to ``_c``                                                        160, 120 and 160 reads on 16, 2 and 5 IDs over both VCs, answered   Interface Specification 12.6
                                                                                          after 2 to 3,000 cycles in pieces and out of order across tags:
                                                                                          data, response and RLAST of every beat, the order of each ID, and
                                                                                          the idle R cycles of a complete read behind older incomplete reads
                                                                                          of other IDs within the test's bound
``read_order_timeouts_a`` and ``_b``                                                      ``CPL_TIMEOUT`` 2, a quarter of the reads never answered: SLVERR    Interface Specification 5.5, 12.6
                                                                                          no earlier than the timeout and within the bound, the answered
                                                                                          reads in the order of their ID and within the pass bound
``read_order_containment_a`` and ``_b``                                                   256 reads on 16 and 7 IDs, 448 beats owed, the first read of each   Interface Specification 5.4, 9
                                                                                          ID never answered, LinkUp lost 0 to 400 cycles later: one response
                                                                                          for each read within 512 cycles, in the order of its ID, then
                                                                                          checked traffic on both VCs
``read_order_split_head_waits``                                                           A 1 KiB read split in two TLPs whose second is answered late, and   Interface Specification 12.6
                                                                                          a complete read of another ID, which must return first
``held_read_other_id_passes``                                                             Read A on ID 1 answered after 800 to 900 cycles, then read B on ID  Interface Specification 12.6
                                                                                          2 and read C on ID 1 answered after 2 to 10 cycles: B returns
                                                                                          before A's completion arrives, C after A, data and OKAY
``held_read_passed_by_other_id``                                                          The same with C answered and waiting behind A for the whole hold:   Interface Specification 12.6
                                                                                          B returns while A waits, C never ahead of A
``held_read_timeouts_eight_ids``                                                          ``CPL_TIMEOUT`` 1, 200 reads of 1 KiB on eight IDs with the tags    Interface Specification 5.5, 12.6
                                                                                          past their first generation, a tenth never answered and a fifth
                                                                                          answered after 800 to 900 cycles: the order of each ID, data, and
                                                                                          SLVERR no earlier than the earliest expiry, with R idle in at most
                                                                                          8 cycles past the bound
``split_read_pass_basic``                                                                 A 1 KiB read on ID 1 sent as two TLPs, the second answered 1,500    Interface Specification 5.3, 12.6
                                                                                          cycles late, and a 16-beat read on ID 2 answered at once: the ID 2
                                                                                          read ends within the idle return path measured first, plus its 16
                                                                                          beats, 4 beats of the split read and 24 cycles, and before the
                                                                                          second TLP is answered. The split read ends after it
``split_read_pass_many``                                                                  A 2 KiB read on ID 1 in four TLPs, three held 700 to 1,800 cycles,  Interface Specification 2.6, 12.6
                                                                                          twelve reads on IDs 2 to 4 over both VCs and a later read on ID 1,
                                                                                          RREADY low in 30 % of cycles: the pass bound of
                                                                                          ``read_order_mix_ids_a``, IDs 2 to 4 done before the second TLP is
                                                                                          answered, the later ID 1 read after the split read, R signals
                                                                                          stable while RREADY is low
``split_read_pass_timeout``                                                               ``CPL_TIMEOUT`` 2 and the second TLP never answered: OKAY with      Interface Specification 5.3, 5.5, 12.6
                                                                                          data on the four beats of the first TLP and SLVERR on the others,
                                                                                          no earlier than 1,024 cycles after the AR and within the bound of
                                                                                          section 5.5. Reads on IDs 2 and 3 issued meanwhile return within
                                                                                          the pass bound
``io_read_pass_dword_pair``                                                               VC1 off. An I/O read of one 8-byte beat on ID 1, sent as two DW     Interface Specification 2.6, 5.1, 5.3, 12.6
                                                                                          TLPs whose second is answered 1,500 cycles late, and a 256-byte
                                                                                          read on ID 2 60 cycles later, answered at once: the ID 2 read ends
                                                                                          before the held DW is answered and within the idle return path
                                                                                          measured first, plus its 2 beats and 24 cycles. The I/O read ends
                                                                                          after that answer with the completer's bytes and OKAY, and every
                                                                                          DW TLP is the model's request, sent once and in address order.
                                                                                          Repeated with three 16-beat reads on IDs 2 and 3 and RREADY low in
                                                                                          30 % of cycles: each ends before the held DW is answered and with
                                                                                          R idle no longer than the idle return path of its shape plus 24
                                                                                          cycles, R signals stable
``io_read_pass_narrow_beats``, ``io_read_pass_halfword_beats``                            The same with the I/O read in two beats of 4 bytes, and in eight    Interface Specification 2.6, 5.1, 5.3, 12.6
                                                                                          beats of 2 bytes sent as four DW TLPs. DW 1 is answered late in
                                                                                          both, the beats of DW 0 may go ahead of the ID 2 read, and the
                                                                                          last beat comes only after the answer to DW 1
``cfg_read_pass``                                                                         The same as ``io_read_pass_narrow_beats`` with a configuration      Interface Specification 2.6, 5.1, 5.3, 12.6
                                                                                          read at ``ECAM_BASE`` + 0x100 on bus 0, not the reset
                                                                                          ``SECONDARY_BUS``, so two Type 1 reads of registers 0x100 and
                                                                                          0x104, and the repeat on bus 1 as Type 0
``io_read_pass_lines``                                                                    A 256-byte I/O read on ID 1 (64 DW TLPs) with DW 16 answered 1,500  Interface Specification 2.6, 5.1, 5.3, 12.6
                                                                                          and DW 48 3,000 cycles late, five 16-beat reads on IDs 2 and 3
                                                                                          before the answer to DW 16 and five after it, RREADY low in 30 %
                                                                                          of cycles: the first five end before DW 16 is answered and the
                                                                                          others before DW 48, each with R idle no longer than the idle
                                                                                          return path plus 24 cycles. The I/O read's first beat comes after
                                                                                          the answer to DW 16 and its last after that to DW 48, with the
                                                                                          completer's bytes and OKAY
``io_read_pass_same_id``                                                                  VC1 on. An I/O read of eight 4-byte beats on ID 1 with DW 3         Interface Specification 2.6, 5.1, 5.3, 12.6
                                                                                          answered 1,500 cycles late, a second I/O read on ID 1 20 cycles
                                                                                          later and six reads on IDs 2 and 3, 16-beat memory reads on both
                                                                                          VCs and two configuration reads, RREADY low in 30 % of cycles: the
                                                                                          second ID 1 read after the first, the six before DW 3 is answered,
                                                                                          each with R idle no longer than the idle return path of its shape
                                                                                          and VC plus 24 cycles, data and OKAY on every read
``io_read_pass_timeout``                                                                  ``CPL_TIMEOUT`` 2. An I/O read of eight 4-byte beats on ID 1 whose  Interface Specification 2.6, 5.3, 5.5, 12.6
                                                                                          DW 5 is never answered, an I/O read of two 8-byte beats on ID 4
                                                                                          whose DW 1 is never answered, and 16-beat reads on IDs 2 and 3
                                                                                          every 200 to 400 cycles until both end, RREADY low in 30 % of
                                                                                          cycles: SLVERR on beat 5 of the first and OKAY with data on its
                                                                                          other beats, OKAY with data on beat 1 of the second and OKAY or
                                                                                          SLVERR on its beat 0, which carries both outcomes. No SLVERR
                                                                                          before 1,024 cycles after the AR, the timed-out reads within the
                                                                                          bound of section 5.5, the other reads within the bound of
                                                                                          ``io_read_pass_lines`` and those taken within 512 cycles of the
                                                                                          first I/O read before its last beat
``rside_stress_ids``                                                                      200 single-burst reads on 16 IDs and both VCs, 4 bytes to 4 KiB,    Interface Specification 2.6, 5.3, 12.6
                                                                                          some across 4 KiB, unaligned or of narrow beats, one in twenty
                                                                                          outside every window, in two phases at a random MRRS, completions
                                                                                          after 0 to 2,000 cycles in pieces of 64 to 512 bytes, RREADY low
                                                                                          in up to 70 % of cycles: beat count and RLAST, the AR order of
                                                                                          each ID, data and OKAY or DECERR, R signals stable while RREADY is
                                                                                          low, and R idle from a read's last completion within 64 cycles,
                                                                                          plus 8 and 3 per completion for each burst that ends in between
                                                                                          and 1 per TLP of each incomplete read
``rside_stress_errors``                                                                   ``CPL_TIMEOUT`` 2, 180 reads on 4 to 16 IDs, TLPs answered with     Interface Specification 5.3, 5.5, 12.6
                                                                                          data, UR or CA or never, 12 % outside every window: DECERR for UR,
                                                                                          SLVERR for CA and for a timeout no earlier than 1,024 cycles after
                                                                                          the AR and within the bound of section 5.5, the checks and idle
                                                                                          allowance of ``rside_stress_ids``
``rside_stress_linkloss``                                                                 Two rounds of reads on 16 IDs, most of 1 to 4 beats, a quarter of   Interface Specification 5.3, 5.4, 9, 12.6
                                                                                          the TLPs and the first read of half the IDs never answered, ended
                                                                                          by a LinkUp loss and by a Malformed completion in a random order,
                                                                                          then 50 reads: every read accepted before the event answered
                                                                                          within 512 cycles of it, SLVERR unless its completions had left
                                                                                          the partner before it, SLVERR for a read taken in containment, the
                                                                                          checks of ``rside_stress_ids`` for the other reads
``rside_io_mix_a`` to ``_c``                                                              120, 100 and 100 reads on 16, 6 and 3 IDs, VC1 on, off and on: I/O  Interface Specification 2.6, 5.1, 5.3,
                                                                                          reads of 1 to 64 DWs at ARSIZE 2 to 7 anywhere in the I/O window,   12.4, 12.6
                                                                                          configuration reads of 1 to 32 DWs on several buses, memory reads
                                                                                          and reads outside every window, one TLP in seven of I/O and
                                                                                          configuration answered 1,200 to 2,000 cycles late, UR and CRS on
                                                                                          configuration reads, RREADY low in 10 to 70 % of cycles in one
                                                                                          phase and in up to 70 % in the other: each TLP against the model's
                                                                                          request with TC0 and sent once, beat count and RLAST, data of
                                                                                          every beat against the completer or all ones, OKAY or DECERR, the
                                                                                          AR order of each ID, R signals stable, the counters of Register
                                                                                          Map 6.3 and the idle allowance of ``rside_stress_ids``
``rside_io_timeouts``                                                                     ``CPL_TIMEOUT`` 2, 100 reads of that mix on 8 IDs, TLPs answered    Interface Specification 5.3, 5.5, 12.6,
                                                                                          late, with UR, CA or CRS or never, ``cfg_ur_ones`` set then clear:  Register Map 6.1, 6.3
                                                                                          the response of each outcome, an error response on the beats of a
                                                                                          TLP never answered, SLVERR no earlier than 1,024 cycles after the
                                                                                          AR, a timed-out read ended within the bound of section 5.5, one
                                                                                          outcome per TLP, the ``CPL_TIMEOUT``, ``UNEXP_CPL`` and
                                                                                          ``CPL_UR_CA`` counts, the checks of ``rside_io_mix_a`` for the
                                                                                          others
``rside_io_linkloss``                                                                     Two rounds of that mix on 16 IDs with posted writes beside them, 6  Interface Specification 5.3, 5.4, 9, 12.6
                                                                                          to 10 % of the I/O and configuration TLPs unanswered and a fifth
                                                                                          late, each ended by a LinkUp loss, then 50 reads: every read
                                                                                          accepted before the loss answered within 512 cycles, SLVERR unless
                                                                                          the TLPs of a beat had been answered before the loss, SLVERR and
                                                                                          no TLP for a read taken in containment, no TLP of a read accepted
                                                                                          before the loss sent after it, a complete read not held past the
                                                                                          pass bound up to the loss, writes by the link loss scoreboard, the
                                                                                          checks of ``rside_io_mix_a`` for the other reads
``window_edges_each_window``, ``window_edges_joined_windows``                             First and last bytes on, below and above each base and limit,       Interface Specification 5.1, 5.2
                                                                                          above 4 GiB and at the top of the 64-bit space, every size and
                                                                                          length class, narrow bursts, straddles and overlapping windows,
                                                                                          against the model's decode and requests
``ecam_window_at_top``                                                                    One-bus ECAM window at 0xFFFF_FFFF_FFF0_0000, secondary bus 0:      Interface Specification 5.1, 5.3
                                                                                          single-DW reads and writes at its base, inside it and at its last
                                                                                          DW as Type 0 configuration requests with the model's TLPs, data
                                                                                          and responses, DECERR just below the base
``window_change_memory_bounds``, ``_memory_offset``, ``_io``, ``_ecam``                   One window register written at every offset from 3 cycles before    Register Map 1, 5, Interface
                                                                                          to 3 after the AR or AW handshake of a request of another window,   Specification 5.1
                                                                                          which neither value of the written window holds: the request's
                                                                                          TLPs, data and response as without the write, a later read that
                                                                                          sees the new value. A request that the written window holds is
                                                                                          input that Register Map 1 forbids and is not run
``window_stream_back_to_back``, ``_vc1``                                                  AR and AW offered every cycle over all windows with VALID held and  Interface Specification 2.6, 5.1
                                                                                          READY stalls, each request at the link against the model
``window_read_latency_each_window``, ``_vc1``                                             3-DW memory, I/O, Type 0 and Type 1 reads and a VC1 memory read in  Interface Specification 5.2
                                                                                          10 cycles or fewer
``rx_pack_mix_within_credits``, ``reduced_pack_mix_within_credits``                       MWr, MRd and completions of every length on both VCs, up to four    Interface Specification 6.1, 6.2, 6.4
                                                                                          TLP ends a beat, filled to the advertised credits with the AXI
                                                                                          master stalled, many ring wraps: every TLP delivered once with its
                                                                                          bytes, every credit returned, no error counted (full and reduced
                                                                                          size)
``rx_pack_mix_overflow_masked``, ``_nonfatal``, ``_fatal``                                Floods past the posted and non-posted credits of each VC: the       Interface Specification 6.4, Register Map 6
                                                                                          RX_OVERFLOW count and status of the model, the error outputs of
                                                                                          the severity, traffic within the credits afterwards or containment
                                                                                          and a restart
``ctm_gate_vc0_link_loss``, ``_vc0_malformed``, ``_vc1_link_loss``, ``_vc1_malformed``    Requests held at a VC's credit gate, containment started -40 to     Interface Specification 3.4, 9, 12.2
                                                                                          +40 cycles from the UpdateFC that frees them: one specified
                                                                                          response each, no TLP beat after DL_Up falls, and the next link
                                                                                          with new credits carries checked traffic on both VCs
========================================================================================  ==================================================================  ===========================================


2.18 Request Latency Beside UpdateFCs
-------------------------------------

The following table lists the tests in ``dv/tests/top/test_read_latency_dllp.py`` and ``dv/tests/top/test_updfc_read_latency.py``. An UpdateFC that repeats a limit leaves every credit gate open, so a request whose TLP fits under the old and the new limit must not wait for it. The Interface Specification gives no latency for an outbound write, so ``updfc_p_offset_sweep`` compares each write with the same write made without the UpdateFC. In ``make test`` every write of that test reached the LPHY 12 cycles after its AW handshake at each of the 32 offsets, with and without the UpdateFC, and section 3 gives the read figures.

===============================  ==================================================================  ==============================
Test                             Checks                                                              Rule
===============================  ==================================================================  ==============================
``read_latency_updatefc_vc0``    ``UPDFC_INTERVAL`` 24, 120 reads of 4 bytes, each at a random       Interface Specification 5.2
                                 phase of the block's UpdateFC timer once the link is idle, LPHY
                                 ready always high: every read TLP on the LPHY within 10 cycles of
                                 its AR handshake, data and OKAY
``read_latency_updatefc_vc1``    The same with VC1 negotiated, so that both VCs send UpdateFCs       Interface Specification 5.2
``updfc_np_offset_sweep``        A partner UpdateFC-NP that repeats the limit it last gave, timed    Interface Specification 4.2,
                                 so that one 3-DW read's AR handshake falls at each offset from 16   5.2
                                 cycles before to 15 after the edge at which the block samples the
                                 UpdateFC's end, each offset measured at the ports and tried up to
                                 four times: every read TLP within 10 cycles, one TLP per read
                                 checked by the model, data and OKAY
``updfc_np_offset_sweep_vc1``    The same for a TC3 read beside a VC1 UpdateFC-NP, VC1 negotiated    Interface Specification 4.2,
                                                                                                     5.2, 12.5
``updfc_np_random_phase``        The partner's UpdateFC timer at 16 cycles, 120 reads at random      Interface Specification 4.2,
                                 phases of it, with AR handshakes at every phase from 0 to 15        5.2
                                 cycles after an UpdateFC-NP: every read TLP within 10 cycles
``updfc_p_offset_sweep``         A 4-byte posted write at each offset of the NP sweep from a         Interface Specification 4.2
                                 repeated UpdateFC-P, and once more at the same offset with no
                                 UpdateFC: the write TLP leaves the same number of cycles after its
                                 AW handshake in both runs, and every write gets OKAY with the
                                 model's bytes
===============================  ==================================================================  ==============================


3 Target Measurements
=====================

Each measurement is printed by its test as a line starting with ``MEASURED`` and written to ``build/dv/measurements``. A missed target fails the test. The following table gives the targets and the figures of one run of ``make test`` on the current design, in which every test passed.

=========================================  ===================================  =============  ==============================  ==========
Figure                                     Test                                 Target         Measured                        Target met
=========================================  ===================================  =============  ==============================  ==========
3-DW read, AR handshake to first LPHY DW   ``read_latency``                     10 cycles      10 cycles                       yes
Inbound write, last LPHY DW to AWVALID     ``inbound_write_latency``            16 cycles      14 cycles                       yes
3-DW read beside UpdateFCs                 ``read_latency_updatefc_*``,         10 cycles      10 cycles in all 424 reads      yes
                                           ``updfc_np_*`` (five tests)
256-byte posted writes both ways, share    ``throughput_both_ways``             95%            97.1% (outbound 97.1%, inbound  yes
of the link TLP rate                                                                           99.6%)
The same with errors, share of the         ``throughput_under_errors``          85%            98.7% (outbound 99.1%, inbound  yes
error-free rate                                                                                98.7%)
LinkUp loss to the last of 256 error       ``containment_256_reads``            512 cycles     459 cycles                      yes
responses
The same with 256 reads on 16 and 7 IDs    ``read_order_containment_a``,        512 cycles     460 and 459 cycles              yes
of both VCs                                ``_b``
T0 to the end of containment under an      ``ctm_stream_*`` (three tests)       1,024 + W + L  259 (2 W beats owed), 7 (0)     yes
address stream                                                                  cycles         and 2 (0) cycles, L of 0
The same with W beats owed at T0           ``ctm_owed_*`` (four with a bound)   the same       185 (180 owed), 234 (229), 200  yes
                                                                                               (195) and 1,026 (1,021)
                                                                                               cycles, L of 0
A 256-beat write taken in or after T0      ``ctm_late_burst_after_t0``          the same       264, 265 and 265 cycles with L  yes
                                                                                               of 266 and no W owed, the
                                                                                               burst taken in T0, T0 + 1 and
                                                                                               T0 + 1
T0 set by the last inbound R beat, R held  ``ctm_read_held_r``                  the same       4 cycles in each of three       yes
3,000 to 5,000 cycles into containment                                                         rounds, T0 3,004 to 5,004
                                                                                               cycles after LinkUp low, no W
                                                                                               owed and L of 0
VC1 256-byte posted writes both ways,      ``vc1_throughput_both_ways``         95%            97.3% (outbound 97.3%, inbound  yes
share of the link TLP rate                                                                     99.7%)
Both VCs outbound at weights 1:1 and 3:1   ``vc_weights_even``,                 95%, shares    100.3% and 98.8%, shares        yes
                                           ``vc_weights_three_to_one``          within 5       50.0/50.0 and 75.0/25.0
                                                                                points
VC0 credits withheld, VC1 writes both      ``vc1_isolated_from_vc0_credits``    95%            97.0% (outbound 97.0%, inbound  yes
ways                                                                                           99.6%)
VC0 credits withheld, VC1 3-DW read        ``vc1_isolated_from_vc0_credits``    4 cycles over  0 cycles over idle (10 against  yes
against idle                                                                    idle           10)
B of 64 VC0 writes held, 40 KiB of VC1     ``vc1_reads_past_held_vc0_b``        idle + 10% +   818 cycles against 809 idle     yes
reads                                                                           100 cycles
VC1 3-DW read and inbound write            ``vc1_read_latency``,                10 and 16      10 and 14 cycles in all eight   yes
                                           ``vc1_write_latency``                cycles         samples
256 reads of both VCs, LinkUp loss to the  ``vc_containment_256_both``          512 cycles     459 cycles                      yes
last error response
Release 1.0 targets with VC1 enabled and   ``vc1_idle_*`` (six tests)           as above, and  97.9% (outbound 97.9%, inbound  yes
idle                                                                            4 cycles for   99.6%), 98.4%, 10, 14, 2 and
                                                                                DL_Up          459 cycles
Both VCs loaded with errors, share of the  ``vc_both_loaded_under_errors``      85%            98.4% (outbound 99.0%, inbound  yes
error-free rate                                                                                98.4%)
=========================================  ===================================  =============  ==============================  ==========

The link TLP rate is that of 256-byte writes with 4-DW headers, 70 DWs each with the sequence DW and LCRC, at 0.684 beats of 32 DWs per cycle (0.313 TLP per cycle). The throughput tests queue writes far enough ahead that neither the AXI manager nor the partner waits, give the partner 127 header and 2047 data credits returned in batches every 32 cycles, and measure over 2,000 TLPs each way (1,500 clean and 5,000 with errors in the second test).

4 Status
========

``make test`` ran every test of sections 2.1 to 2.12 on their suite seeds on the design of this revision, and none failed. The tests of ``test_ctm_owed.py`` and the present checks of ``test_ctm_stream.py`` came after that run. They were run on their suite seeds through the pytest entry of ``make test`` with ``-k`` only, on the same design, and the following table gives their outcome. The two tests of section 2.13 were run alone on their suite seeds, and both failed on the design before the completion ring and completion header queue fixes. ``ctm_late_burst_after_t0`` and the present check of ``containment_256_reads`` that all 256 reads are accepted and unanswered at the LinkUp loss came later still. Both were run on their suite seeds through the pytest entry of ``make test`` with ``-k`` only, on the design with the DL_Init timeout escalation, and both pass.

The following table gives the outcome of the new tests, each run on its suite seed through the pytest entry of ``make test`` with ``-k``, on the design before the MPS setting and on the design with the MPS setting, the unbounded read order and the containment end. During the round ``mps_256_partner`` also found a write TLP cut after a first DW alone when the write's first beat held only two bytes, and ``mps_128_partner`` and ``mps_512_credits_256`` found completions that waited for completion data credits the partner never gives. Both faults are fixed in the design of the last column.

====================================  ==========================================  ==========================================
Test                                  Before                                      With the changes
====================================  ==========================================  ==========================================
``mps_128_partner``                   fail, FCPE on the InitFC of 8 data credits  pass
``mps_256_partner``                   fail, FCPE on the InitFC of 16 data         pass
                                      credits
``mps_512_credits_256``               fail, FCPE                                  pass
``malformed_over_mps_128``,           fail, MALFORMED counted 0 of 4              pass
``malformed_over_mps_256``
``mps_register``                      fail, ``VERSION`` 0x00010001                pass
``read_wait_5000_writes``             fail, the third read (stamp 2,603 of        pass
                                      6,505 writes) never issued after the
                                      release
``read_wait_dropped_writes``          fail, the same read                         pass, 2,167 of the writes dropped
``ctm_stream_surprise_down``          fail, containment ended 3,223 cycles after  pass, 248 cycles
                                      T0, when the stream stopped
``ctm_stream_surprise_down_held_b``   fail, 2,820 cycles                          pass, 8 cycles
``ctm_stream_fatal_error``            fail, 2,923 cycles                          pass, 8 cycles
``illegal_initfc_posted_data``        pass                                        pass
====================================  ==========================================  ==========================================

``illegal_initfc_completion_data`` and ``test_credit_design.below_minimum_credits_contained`` advertised 16 completion or posted data credits, which the InitFC minimum of 8 makes legal, so both failed on the design with the MPS setting. Their advertisements were lowered to 7 credits, below the new minimum, as for ``illegal_initfc_posted_data``.

The tests of section 2.10 that failed before the fixes of this revision are ``posted_order_wrap`` (the inbound bridge's assertion ``a_wr_retired_behind`` fired while the first write's B was held), ``fcpe_four_per_beat``, ``dlpe_two_per_beat`` and ``rx_overflow_per_beat`` (one event counted per cycle). They pass now, and so do the two 64 KiB tests and the discard count tests.

The tests of ``test_mps_change`` (section 2.11) and ``test_cpl_wait`` (section 2.13) were each run on their suite seeds through the pytest entry of ``make test`` with ``-k`` on the design of this revision. The following table gives the outcome, with the simulated length and the wall-clock time of the test reported by cocotb.

====================================  ========  ====================================================================
Test                                  Outcome   Note
====================================  ========  ====================================================================
``mps_change_between_transfers``      pass      5,463 cycles, 32 s
``mps_change_in_flight``              pass      5,278 cycles, 29 s. With the model told to expect the new limit
                                                for the requests taken before each change, it fails on the split
                                                of the held write and on the partner read's completions
``mps_change_in_flight_16_credits``   pass      3,880 cycles, 9 s
``malformed_after_mps_change``        pass      3 Malformed of 9 writes, 2.1 us simulated, 1 s
``mps_change_queued_writes``          pass      AWs taken at cycles 50 to 53, change at cycle 251, limits kept 512,
                                                512, 512 and 128 bytes. Expecting 128 for the third fails
``cpl_wait_5000_writes``              pass      6,500 writes retired behind 200 held reads by cycle 13,127,
                                                44.8 us simulated, 55 s
``cpl_wait_writes_stop``              pass      49.3 us simulated, 60 s
``cpl_wait_one_id``                   pass      49.3 us simulated, 41 s
====================================  ========  ====================================================================

After the response ranking, the write decode point, the received read's limit and the third term of the containment bound were written into the specifications, the tests that check them, and a new test of ``CPL_TIMEOUT`` at 0, were run on their suite seeds with ``-k`` on the same design, and all passed. The following table gives their outcome.

====================================  ========  ====================================================================
Test                                  Outcome   Note
====================================  ========  ====================================================================
``ctm_owed_*`` (five tests)           pass      Ends 185, 231, 200 and 1,026 cycles after T0 as before, and 5,164
                                                with gaps. The 10 out-of-window reads taken with DL_Up low outside
                                                containment (7, 2 and 1 in three tests) all got SLVERR
``ctm_stream_*`` (three tests)        pass      Ends 248, 9 and 9 cycles after T0. No request was taken after T0
                                                in any of the seven tests with a bound, so the third term was 0
``mps_change_queued_writes``          pass      Limits 512, 512, 512 and 128 bytes, each from the model's decode
                                                cycle. Expecting 128 bytes for the third write fails
``mps_change_in_flight``,             pass      Every partner read's completions match the exact split
``mps_change_in_flight_16_credits``
``mps_change_read_ar_held``           pass      Largest completion payload 512 bytes for the read held at its AR
                                                and 128 for the next. Expecting 128 for the held read fails
``cpl_timeout_off``                   pass      With ``CPL_TIMEOUT`` at 0 a read held 6 ticks at the partner gets
                                                OKAY with the endpoint's data and no timeout is counted. With 2
                                                ticks written instead, the read is answered while held and the
                                                test fails
====================================  ========  ====================================================================

The held-completion tests were written for a completion that waits in the completion queue while 2,048 or more posted TLPs pass it and retire, found by reasoning. They pass on the design before the completion stamp ageing of the receive buffers and also with it (commits 359413c and 8d752ca, which have the same RTL, where they took 44 s to 64 s each and the ``test_mps_change`` tests passed as well), so they do not show that such a wait can be reached from the ports.

The under-errors figure is a ratio to the error-free rate of the same run.

When the last inbound R beat was added to T0 in the Interface Specification (9), the reference model and the test helpers were brought to the new T0 and given the L term and the W offer rule of open cycles, and ``ctm_read_held_r`` was added. The containment tests and ``test_regs_ctm`` were then run on their suite seeds through the pytest entry of ``make test`` with ``-k`` on two workers, together with ``dv/tests/test_model_checks.py``, and all 72 passed. In the tests of ``test_ctm_stream.py`` and ``test_ctm_owed.py`` no R handshake of the AXI master came during containment, and their figures equal those of the earlier runs. The following table gives their outcome, as cycles from T0 to the first cycle with ``contain_o`` low against the bound.

=================================  ========  ====================================================================
Test                               Outcome   Note
=================================  ========  ====================================================================
``ctm_read_held_r``                pass      4 of 1,024 cycles in each round, T0 set by the last R beat 3,008,
                                             4,008 and 5,008 cycles after LinkUp low
``ctm_stream_*`` (three tests)     pass      248 of 1,026, 9 of 1,025 (T0 set by the held B) and 9 of 1,025
``ctm_owed_*`` (four with a        pass      185 of 1,204, 231 of 1,250, 200 of 1,219 (T0 set by the held B)
bound)                                       and 1,026 of 2,045
``ctm_owed_gaps_through``          pass      5,164 cycles with WVALID low in 4,746 of them, no bound claimed
``ctm_late_burst_after_t0``        pass      263 of 1,280 (burst before T0, 256 W owed), 264, 265 and 265 of
                                             1,290 (L of 266), 2 and 2 of 1,024 (burst after containment)
``test_regs_ctm`` (22 tests)       pass
=================================  ========  ====================================================================
