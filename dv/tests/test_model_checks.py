# =============================================================================
# test_model_checks.py : model checks fail on the faults they target
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from frp_model import Config, containment, discard, events, link_control  # noqa: E402
from frp_model import dl_transmit, linkdown, outbound, outcomes, regmap, transaction, vc  # noqa: E402
from frp_model.dl_receive import lcrc  # noqa: E402
from frp_model import tlp as tlpmod  # noqa: E402
from frp_model.inbound import InboundWriteOrder  # noqa: E402

FULL = (1 << 128) - 1


def lanes(first, last):
    return ((1 << (last + 1)) - 1) & ~((1 << first) - 1)


# =============================================================================
# Inbound strobes
# =============================================================================

def delivered(*writes):
    order = InboundWriteOrder(Config())
    for address, size in writes:
        order.link_delivered(tlpmod.mem_write(address, bytes(range(size))))
    return order


def test_strobes_exact_pass():
    order = delivered((0x1003, 200), (0x2000, 8))
    order.axi_strobes(0x1000, 7, [FULL & ~0x7, lanes(0, 74)])
    order.axi_strobes(0x2000, 7, [lanes(0, 7)])
    assert not order.strobe_errors


def test_strobes_zero_beat_fails():
    order = delivered((0x1000, 256))
    order.axi_strobes(0x1000, 7, [FULL, 0])
    assert len(order.strobe_errors) == 1 and "beat 1" in order.strobe_errors[0]


def test_strobes_extra_lane_fails():
    order = delivered((0x1004, 8))
    order.axi_strobes(0x1000, 7, [lanes(3, 11)])
    assert len(order.strobe_errors) == 1


def test_strobes_pass_over_discarded_tlp():
    order = delivered((0x1000, 64), (0x2000, 64), (0x3000, 64))
    order.axi_strobes(0x1000, 7, [lanes(0, 63)])
    order.axi_strobes(0x3000, 7, [lanes(0, 63)])
    assert not order.strobe_errors
    order.link_delivered(tlpmod.mem_write(0x4000, bytes(16)))
    order.axi_strobes(0x4000, 7, [0])
    assert len(order.strobe_errors) == 1


# =============================================================================
# Split, discards and error events
# =============================================================================

def test_split_at_page_and_limit():
    assert discard.split_spans(0xFF40, 0x10300, 512) == [(0xFF40, 0x10000), (0x10000, 0x10200),
                                                        (0x10200, 0x10300)]
    assert discard.request_tlps(0xFFFD, 0x10002, 512) == [(0xFFFC, 1, 0xE, 0), (0x10000, 1, 0x3, 0)]
    assert discard.request_tlps(0x1001, 0x100A, 512) == [(0x1000, 3, 0xE, 0x3)]


def test_discard_model_saturates_and_clears():
    model = discard.DiscardModel()
    model.link_discards(0xFFF0)
    model.link_discards(0x20)
    model.containment_discards(3)
    assert model.read() == 0x0003_FFFF
    assert model.read() == 0


def test_acknak_protocol_error():
    assert not events.acknak_protocol_error(4095, 0, 4095)
    assert events.acknak_protocol_error(4095, 0, 0)
    assert not events.acknak_protocol_error(10, 15, 14)
    assert events.acknak_protocol_error(10, 15, 15)


def test_receive_credits_overflow():
    credits = events.ReceiveCredits(2, 64)
    assert credits.sent(1, 1) and credits.sent(1, 1)
    assert not credits.sent(1, 1)
    credits.advertised(3, 64)
    assert not credits.sent(1, 1)
    credits.advertised(5, 64)
    assert credits.sent(1, 1)
    assert credits.overflows == 2


# =============================================================================
# Containment bound
# =============================================================================

def test_bound_starts_at_latest_of_link_and_b():
    assert containment.bound_start(100) == 100
    assert containment.bound_start(100, 90) == 100
    assert containment.bound_start(100, 130) == 130


def test_bound_starts_at_last_r_beat():
    assert containment.bound_start(100, None, 5020) == 5020
    assert containment.bound_start(100, 130, 120) == 130
    assert containment.bound_start(100, 90, 95) == 100
    assert containment.bound_start(100, 4000, 5020) == 5020


def test_owed_beats_count_writes_before_t0_only():
    writes = [(10, 4), (12, 32), (50, 256)]
    beats = [11, 12, 13, 20, 21, 30]
    # at 40 the first two writes owe 36 - 6 beats, the third is not yet accepted
    assert containment.owed_w_beats(writes, beats, 40) == 30
    # beats taken in T0 itself are still owed at T0
    assert containment.owed_w_beats(writes, beats, 30) == 31
    assert containment.owed_w_beats(writes, beats, 60) == 286


def test_owed_beats_ignore_w_ahead_of_its_address():
    # the fabric sent W beats before the AW: they belong to that write
    assert containment.owed_w_beats([(20, 2)], [5, 6, 7], 10) == 0
    assert containment.owed_w_beats([(20, 2)], [5, 6, 7], 21) == 0


def test_deadline_adds_owed_beats():
    end = containment.END_MAX_CYCLES
    assert containment.end_deadline(100) == 100 + end
    assert containment.end_deadline(containment.bound_start(100, 130), 17) == 130 + end + 17


def test_deadline_adds_late_term():
    end = containment.END_MAX_CYCLES
    t0 = containment.bound_start(100, 130, 5020)
    late = containment.late_term([(5000, 256, False), (5022, 4, False), (5022, 64, True)], t0)
    assert late == 64 + containment.LATE_CYCLES_64K
    assert containment.end_deadline(t0, 3, late) == 5020 + end + 3 + 76
    # the worst case of the Interface Specification, section 9
    assert containment.end_deadline(0, containment.OWED_MAX_BEATS,
                                    containment.LATE_MAX_CYCLES) == 2316


def test_w_offer_gaps_follow_open_cycles():
    def low(*cycles):
        return lambda cycle: cycle not in cycles

    # a write taken before containment owes from the next cycle
    assert containment.w_offer_gaps([(10, 2, False)], [], low(11, 12), 11, 14) == [11, 12]
    # taken in open cycle 20, first beat due in 23
    writes = [(20, 2, True)]
    assert containment.w_offer_gaps(writes, [], low(21, 22), 20, 24) == []
    assert containment.w_offer_gaps(writes, [], low(21, 22, 23), 20, 24) == [23]
    assert containment.w_offer_gaps(writes, [23], low(24), 20, 26) == [24]
    # an older write still owing takes no grace from a newer one
    writes = [(10, 1, False), (20, 1, True)]
    assert containment.w_offer_gaps(writes, [], low(21), 20, 22) == [21]
    # nothing owed, no gap
    assert containment.w_offer_gaps([(10, 1, False)], [11], low(12, 13), 12, 13) == []


def test_late_term_takes_last_open_cycle():
    assert containment.late_term([(90, 256, False)], 100) == 0
    assert containment.late_term([(100, 256, False)], 100) == 266
    # the later open cycle counts, with its longer burst
    assert containment.late_term([(120, 256, False), (400, 4, False), (400, 32, False)], 100) == 42
    assert containment.late_term([(150, 256, True)], 100) == containment.LATE_MAX_CYCLES


def test_crosses_64k():
    assert not containment.crosses_64k(0x1_F000, 256, 4)
    assert containment.crosses_64k(0x1_F800, 256, 4)


# =============================================================================
# DL_Init timeout
# =============================================================================

def test_init_timeout_retrain_then_disable():
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.advance(1000)
    assert model.events() == [(110, "retrain"), (210, "disable")]
    assert model.current is None and model.error_count() == 2


def test_init_timeout_ends_with_dl_active():
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.close(150)
    model.advance(1000)
    assert model.events() == [(110, "retrain")]


def test_init_timeout_link_loss_starts_over():
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.close(160)
    model.enter(500)
    model.advance(1000)
    assert [kind for _, kind in model.events()] == ["retrain", "retrain", "disable"]
    assert model.disables() == [700]


def test_init_timeout_held_entry_wins():
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.pend(90)
    model.advance(400)
    assert model.events() == []
    model.close(400)
    model.advance(1000)
    assert model.events() == [] and model.error_count() == 0


def test_init_timeout_held_second_expiry():
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.pend(190)
    model.close(260)
    assert model.events() == [(110, "retrain")]


def test_init_timeout_held_then_link_loss():
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.pend(90)
    model.close(302, loss=True)
    assert model.events() == [(301, "retrain")]
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.pend(190)
    model.close(302, loss=True)
    assert model.events() == [(110, "retrain"), (301, "disable")]


def test_init_timeout_pending_after_due():
    model = link_control.InitTimeout(100)
    model.enter(10)
    model.pend(150)
    model.close(160)
    assert model.events() == [(110, "retrain")]


def test_init_timeout_zero_never_expires():
    model = link_control.InitTimeout(0)
    model.enter(10)
    model.advance(1 << 26)
    assert model.events() == [] and model.next_due() is None


def test_init_timeout_pins():
    links = [(100, True), (600, False), (1200, True)]
    model = link_control.pin_schedule(300, links, [(1600, 1)], 5000)
    first = 100 + link_control.ENTRY_EDGES + link_control.READ_EDGES
    second = 1200 + link_control.ENTRY_EDGES + link_control.READ_EDGES
    assert link_control.pin_events(model) == [(first + 300, "retrain"), (second + 300, "retrain")]


# =============================================================================
# Outbound decode
# =============================================================================

def test_link_down_ranks_above_out_of_window():
    assert outbound.immediate_response(False, False, None) == outbound.AXI_SLVERR
    assert outbound.immediate_response(True, True, None) == outbound.AXI_SLVERR
    assert outbound.immediate_response(True, False, None, incr=False) == outbound.AXI_SLVERR
    assert outbound.immediate_response(True, False, None) == outbound.AXI_DECERR
    assert outbound.immediate_response(True, False, "mem") is None


def test_fourth_write_waits_for_first_last_beat():
    aw = [10, 11, 12, 13]
    last_w = [500, 900, 1300]
    assert outbound.write_decode_earliest(aw, last_w) == [11, 12, 13, 501]
    assert [outbound.write_decoded_at_once(aw, last_w, n) for n in range(4)] == [True, True, True, False]
    assert outbound.write_decoded_at_once([10, 11, 12, 600], last_w, 3)



def test_overlap_takes_memory_then_io():
    cfg = Config()
    cfg.io_base, cfg.io_limit = 0x1000, 0x1FFF
    cfg.ecam_base, cfg.ecam_buses = 0x0, 1
    assert outbound.decode_window(cfg, 0x1800) == "mem"
    cfg.mem_base = 0x1800
    assert outbound.decode_burst(cfg, 0x1000, 0x10FF) == "io"
    assert outbound.decode_burst(cfg, 0x0F80, 0x0FFF) == "cfg"
    assert outbound.decode_burst(cfg, 0x1FF0, 0x200F) == "mem"
    assert outbound.decode_burst(cfg, 0x17F0, 0x180F) == "io"
    assert not outbound.decode_burst_settled(cfg, 0x17F0, 0x180F)


def test_straddle_is_decerr():
    cfg = Config()
    cfg.mem_limit = 0x2_0000_0FFF
    cfg.io_base, cfg.io_limit = 0x2_0000_1000, 0x2_0000_1FFF
    cfg.ecam_base = 0x2_0010_0000
    assert outbound.decode_burst(cfg, 0x2_0000_0FF0, 0x2_0000_100F) is None
    assert outbound.decode_burst(cfg, 0x2_0000_1FF0, 0x2_0000_2000) is None
    assert outbound.decode_burst(cfg, 0x2_0000_1FF0, 0x2_0000_1FFF) == "io"


def test_read_requests_cut_at_mrrs():
    cfg = Config()
    cfg.mem_offset = 0x1_0000_0ABC
    requests = outbound.read_requests(cfg, "mem", 0xFFFF_F1F2, 4, size=7)
    assert [(r.address, r.dws, r.first_be, r.last_be, r.four_dw) for r in requests] == [
        (0x1_FFFF_F1F0, 4, 0xC, 0xF, True), (0x1_FFFF_F200, 96, 0xF, 0xF, True)]


def test_write_requests_lone_dw_and_narrow_beats():
    cfg = Config()
    beats = [[(0x100 + k, k) for k in range(16) if k != 6]]
    requests = outbound.write_requests(cfg, "mem", beats)
    assert [(r.address, r.dws, r.first_be, r.last_be) for r in requests] == [
        (0x100, 1, 0xF, 0), (0x104, 1, 0xB, 0), (0x108, 2, 0xF, 0xF)]
    narrow = [[(0x201, 1)], [(0x202, 2), (0x203, 3)]]
    requests = outbound.write_requests(cfg, "mem", narrow, size=1)
    assert [(r.address, r.first_be) for r in requests] == [(0x200, 0x2), (0x200, 0xC)]


def test_dw_requests_of_io_and_ecam():
    cfg = Config()
    io = outbound.read_requests(cfg, "io", cfg.io_base + 0x12, 2, size=1)
    assert [(r.kind, r.address, r.first_be) for r in io] == [("IORd", 0x10, 0xC), ("IORd", 0x14, 0x3)]
    address = cfg.ecam_base + (3 << 20) + (5 << 15) + (2 << 12) + 0x104
    beats = outbound.axi_write_beat_bytes(address, [bytes(range(128))], [0xF << (address & 127)], 2)
    (request,) = outbound.write_requests(cfg, "cfg", beats, size=2)
    assert (request.kind, request.target, request.address) == ("CfgWr1", 0x032A, 0x104)


def test_exact_completion_split_names_the_limit():
    head = tlpmod.decode(transaction.mem_read(0x1040, 960, tag=3))
    memory = lambda address, count: bytes((address + k) & 0xFF for k in range(count))  # noqa: E731
    cfg = Config(mps=128, root_id=0x0000)
    small = transaction.completions_for_read(head, memory, cfg.root_id, chunk=128)
    transaction.check_completions(cfg, head, small, memory, exact=True)
    wide = Config(mps=512, root_id=0x0000)
    transaction.check_completions(wide, head, small, memory)
    try:
        transaction.check_completions(wide, head, small, memory, exact=True)
    except transaction.RuleError:
        return
    raise AssertionError("a split at 128 bytes passed the exact check at 512")


# =============================================================================
# Outbound writes across LinkUp loss
# =============================================================================

class Link:
    def __init__(self):
        self.period = 1
        self.link_up = True


SPLIT_ADDRESS = 0x1EEE0
SPLIT_DATA = bytes((k * 13 + 5) & 0xFF for k in range(1024))
PAGE_END = 0x1F000


def split_write_tlps(cfg, start, end):
    """The TLPs of the bytes [start, end) of the split write, at the payload limit."""
    return [tlpmod.mem_write(first, SPLIT_DATA[first - SPLIT_ADDRESS:stop - SPLIT_ADDRESS],
                             requester_id=cfg.root_id)
            for first, stop in outbound.write_spans(start, end, cfg.posted_limit)]


def split_write(first_period, second_period, b_before_tlps=True):
    """A 1 KiB write across 4 KiB, its first burst SLVERR, its second OKAY."""
    cfg = Config(mps=128)
    link = Link()
    board = linkdown.OutboundPeriods(cfg, link)
    board.follow_bursts()
    link.period = first_period
    index = board.write_issued(SPLIT_ADDRESS, SPLIT_DATA)
    first = board.burst_started(SPLIT_ADDRESS, 3, 128)
    if b_before_tlps:
        board.burst_response(first, linkdown.AXI_SLVERR)
    link.period = second_period
    second = board.burst_started(PAGE_END, 6, 128)
    end = SPLIT_ADDRESS + len(SPLIT_DATA)
    tlps = split_write_tlps(cfg, PAGE_END, end)
    board.tlp_received(tlps[0])
    if not b_before_tlps:
        board.burst_response(first, linkdown.AXI_SLVERR)
    for raw in tlps[1:]:
        board.tlp_received(raw)
    board.burst_response(second, linkdown.AXI_OKAY)
    board.response(index, linkdown.AXI_SLVERR)
    return board, cfg


def test_split_write_bursts_judged_alone():
    for first_period, b_before_tlps in ((1, True), (2, True), (2, False)):
        board, _ = split_write(first_period, 2, b_before_tlps)
        assert board.complete()
        board.finish()
        assert not board.errors, (first_period, b_before_tlps, board.errors)
        assert board.checks == 6 and board.lost_bursts == 0


def test_split_write_tlp_after_slverr_fails():
    board, cfg = split_write(1, 2)
    board.tlp_received(split_write_tlps(cfg, SPLIT_ADDRESS, PAGE_END)[0])
    board.finish()
    assert board.errors and "matches no write" in board.errors[0]

    # a TLP of the burst that got SLVERR, after that response
    cfg = Config(mps=128)
    link = Link()
    board = linkdown.OutboundPeriods(cfg, link)
    board.follow_bursts()
    index = board.write_issued(SPLIT_ADDRESS, SPLIT_DATA)
    first = board.burst_started(SPLIT_ADDRESS, 3, 128)
    tlps = split_write_tlps(cfg, SPLIT_ADDRESS, PAGE_END)
    board.tlp_received(tlps[0])
    board.burst_response(first, linkdown.AXI_SLVERR)
    board.tlp_received(tlps[1])
    assert board.errors and "answered SLVERR" in board.errors[0]
    board.burst_started(PAGE_END, 6, 128)
    board.response(index, linkdown.AXI_SLVERR)


def test_split_write_end_checks_fail():
    # a burst that stops short of the 4 KiB boundary is not a split the AXI master makes
    board = linkdown.OutboundPeriods(Config(), Link())
    board.follow_bursts()
    board.write_issued(SPLIT_ADDRESS, SPLIT_DATA)
    board.burst_started(SPLIT_ADDRESS, 2, 128)
    assert board.errors and "short of a 4 KiB boundary" in board.errors[0]

    # the second burst never seen, and a combined response that its bursts do not give
    board = linkdown.OutboundPeriods(Config(), Link())
    board.follow_bursts()
    index = board.write_issued(SPLIT_ADDRESS, SPLIT_DATA)
    board.burst_response(board.burst_started(SPLIT_ADDRESS, 3, 128), linkdown.AXI_SLVERR)
    board.response(index, linkdown.AXI_SLVERR)
    board.finish()
    assert board.errors and "288 of 1024 bytes" in board.errors[0]
    board, _ = split_write(2, 2)
    board.response(0, linkdown.AXI_OKAY)
    board.finish()
    assert board.errors and "reported response 0" in board.errors[0]


# =============================================================================
# Completion order behind posted writes
# =============================================================================

def outbound_link(cpl_attr=0):
    write = tlpmod.decode(tlpmod.mem_write(0x4000, bytes(64), requester_id=0x0000))
    cpl = tlpmod.decode(transaction.completion(0x0000, tlpmod.CPL_SC, 64, 0x0100, 3, 0, bytes(64)))
    cpl.attr = cpl_attr
    order = transaction.OutboundCplOrder()
    order.write_queued(0x4000, 10)
    order.read_data(0x8000, 11)
    return order, write, cpl


def test_outbound_cpl_after_older_write_passes():
    order, write, cpl = outbound_link()
    assert not order.check_link([(0x4000, write), (None, cpl)], lambda head: 0x8000)
    assert order.checked == 1 and order.required == 1


def test_outbound_cpl_ahead_of_older_write_fails():
    order, write, cpl = outbound_link()
    assert order.check_link([(None, cpl), (0x4000, write)], lambda head: 0x8000)


def test_outbound_cpl_ahead_by_ro_passes():
    order, write, cpl = outbound_link(transaction.ATTR_RO)
    assert not order.check_link([(None, cpl), (0x4000, write)], lambda head: 0x8000)


def test_outbound_cpl_ido_same_id_fails():
    order, write, cpl = outbound_link(transaction.ATTR_IDO)
    assert order.check_link([(None, cpl), (0x4000, write)], lambda head: 0x8000)


def test_outbound_cpl_ahead_of_write_queued_later_passes():
    order, write, cpl = outbound_link()
    order.write_b[0x4000] = 11
    assert not order.check_link([(None, cpl), (0x4000, write)], lambda head: 0x8000)


def test_inbound_r_data_in_the_b_cycle_fails():
    order = transaction.InboundCplOrder()
    order.write_received(0x1000, 4)
    order.cpl_received(0x8000, 0)
    order.r_data(20, 0x8000, [20])
    assert order.errors
    order.r_data(21, 0x8000, [20])
    assert len(order.errors) == 1


def test_inbound_r_data_by_ro_passes():
    order = transaction.InboundCplOrder()
    order.write_received(0x1000, 4)
    order.cpl_received(0x8000, transaction.ATTR_RO)
    order.r_data(20, 0x8000, [])
    assert not order.errors and order.checked == 1
# Owed Acks, Naks and UpdateFCs
# =============================================================================

ADVERTISED = Config().advertised


def frame(seq, raw, good=True):
    value = lcrc(seq, raw) ^ (0 if good else 1)
    return bytes([seq >> 8, seq & 0xFF, 0, 0]) + raw + value.to_bytes(4, "little")


def acknak_dw(code, seq):
    return int.from_bytes(bytes([code, 0, seq >> 8, seq & 0xFF]), "little")


def updatefc_dw(fc_type, header, data):
    word = (dl_transmit.UPDATEFC_CODES[fc_type] << 24) | (header << 14) | data
    return int.from_bytes(word.to_bytes(4, "big"), "little")


def schedule_run(events, last=400, ack_latency=4):
    """Feed (edge, what, args) events with the LPHY ready at every edge."""
    schedule = dl_transmit.DllpSchedule(ack_latency, 1, ADVERTISED)
    schedule.dl_active(0)
    pending = sorted(events, key=lambda event: event[0])
    for edge in range(1, last + 1):
        schedule.edge(edge, True)
        for at, what, args in [event for event in pending if event[0] == edge]:
            if what == "rx":
                schedule.tlp_end(edge, *args)
            elif what == "tx":
                schedule.beat(edge, args)
            elif what == "axi":
                schedule.posted_written(edge, args)
    return schedule.finish(last)


WRITE = tlpmod.mem_write(0x9_0000, bytes(range(64)))
WRITE_LAST = max(address for address, _ in tlpmod.enabled_bytes(tlpmod.decode(WRITE)))
RECEIVED = [(10, "rx", (frame(0, WRITE), False)), (40, "axi", [(WRITE_LAST, 0)])]


def test_schedule_ack_in_time_passes():
    assert not schedule_run(RECEIVED + [(30, "tx", [(0, True, acknak_dw(0x00, 0))]),
                                        (60, "tx", [(0, True, updatefc_dw(0, 65, 1028))])],
                            last=200)


def test_schedule_ack_late_fails():
    errors = schedule_run(RECEIVED + [(200, "tx", [(0, True, acknak_dw(0x00, 0))])])
    assert any("not taken within 104" in text for text in errors)


def test_schedule_ack_before_timer_fails():
    errors = schedule_run(RECEIVED + [(15, "tx", [(0, True, acknak_dw(0x00, 0))])])
    assert any("latency timer" in text for text in errors)


def test_schedule_ack_of_unreceived_tlp_fails():
    errors = schedule_run(RECEIVED + [(30, "tx", [(0, True, acknak_dw(0x00, 1))])])
    assert any("has not held" in text for text in errors)


def test_receive_reserved_sequence_bit_is_bad():
    model = dl_transmit.DlReceiveModel()
    sent = bytearray(frame(0, WRITE))
    sent[0] |= 0x40
    assert model.tlp(bytes(sent), False) == "bad"
    assert model.tlp(frame(0, WRITE), False) == "accepted"


def test_schedule_nak_rule():
    bad = [(10, "rx", (frame(0, WRITE, good=False), False)),
           (12, "rx", (frame(1, WRITE), False))]
    assert not schedule_run(bad + [(30, "tx", [(0, True, acknak_dw(0x10, 4095))])])
    errors = schedule_run(bad + [(30, "tx", [(0, True, acknak_dw(0x10, 4095))]),
                                 (40, "tx", [(0, True, acknak_dw(0x10, 4095))])])
    assert any("no Nak owed" in text for text in errors)
    errors = schedule_run(bad)
    assert any("Nak owed since edge 10" in text for text in errors)


def test_schedule_new_tlp_after_late_ack_fails():
    errors = schedule_run(RECEIVED + [(150, "tx", [(0, False, 0x00000000)]),
                                      (151, "tx", [(0, True, acknak_dw(0x00, 0))])])
    assert any("new TLP 0" in text for text in errors)


def updatefcs(first, last, change, before, after):
    return [(edge, "tx", [(0, True, updatefc_dw(0, *(before if edge < change else after)))])
            for edge in range(first, last, 4)]


def test_schedule_updatefc_repeat_and_return():
    acked = RECEIVED + [(30, "tx", [(0, True, acknak_dw(0x00, 0))])]
    errors = schedule_run(acked + updatefcs(2, 300, 300, (64, 1024), None), last=300)
    assert any("credit return" in text for text in errors)
    assert not any("UpdateFC owed" in text for text in errors)
    assert not schedule_run(acked + updatefcs(2, 300, 60, (64, 1024), (65, 1028)), last=300)
    errors = schedule_run(acked + updatefcs(2, 3, 60, (64, 1024), None), last=300)
    assert any("UpdateFC owed" in text for text in errors)
    errors = schedule_run([(5, "tx", [(0, True, updatefc_dw(0, 65, 1024))])], last=20)
    assert any("above the 64" in text for text in errors)


# =============================================================================
# First-error header log
# =============================================================================

def status_completion(status, tag):
    return transaction.completion(0x0100, status, 64, 0x0010, tag, 0x40)


def test_header_log_first_error_held():
    log = regmap.HeaderLog()
    first, second = status_completion(tlpmod.CPL_SC, 0x105), status_completion(tlpmod.CPL_UR, 0x106)
    log.capture(first, (14,))
    log.capture(second, (None, 16))
    held = regmap.header_log_dws(first)
    assert log.matches(regmap.HDR_LOG_VALID | 14 << 8, held)
    assert not log.matches(regmap.HDR_LOG_VALID | 16 << 8, regmap.header_log_dws(second))
    assert held[3] == 0


def test_header_log_rearm_keeps_dws():
    log = regmap.HeaderLog()
    first = status_completion(tlpmod.CPL_SC, 0x105)
    log.capture(first, (14,))
    log.rearm()
    held = regmap.header_log_dws(first)
    assert not log.matches(regmap.HDR_LOG_VALID | 14 << 8, held)
    assert not log.matches(0, [0, 0, 0, 0])
    assert not log.matches(0, held)
    assert log.matches(14 << 8, held)


def test_header_log_open_capture_narrows():
    raw = status_completion(tlpmod.CPL_CA, 0x107)
    choices = (None, 16)
    taken, skipped = regmap.HeaderLog(), regmap.HeaderLog()
    for log in (taken, skipped):
        log.capture(raw, choices)
    assert taken.matches(regmap.HDR_LOG_VALID | 16 << 8, regmap.header_log_dws(raw))
    assert skipped.matches(0, [0, 0, 0, 0])
    assert len(taken.states) == len(skipped.states) == 1

    # the request's header or another error number is never allowed
    request = transaction.mem_read(0x1000, 64, requester_id=0x0010, tag=0x107)
    wrong = regmap.HeaderLog()
    wrong.capture(raw, choices)
    assert not wrong.matches(regmap.HDR_LOG_VALID | 16 << 8, regmap.header_log_dws(request))
    assert not wrong.matches(regmap.HDR_LOG_VALID | 13 << 8, regmap.header_log_dws(raw))


def test_completion_log_choices():
    for request in ("cfg_read", "cfg_write"):
        assert outcomes.completion_log_choices(tlpmod.CPL_CRS, request) == (None,)
    for request in ("mem_read", "io_read", "io_write"):
        assert outcomes.completion_log_choices(tlpmod.CPL_CRS, request) == (None,)
    for status in (tlpmod.CPL_UR, tlpmod.CPL_CA, 3, 5, 6, 7):
        assert outcomes.completion_log_choices(status, "cfg_read") == (None,)
    assert outcomes.completion_log_choices(tlpmod.CPL_SC, "mem_read") == (None,)


# =============================================================================
# Virtual channels
# =============================================================================

def test_tc_map_rules():
    tcmap = vc.TcMap(vc0=0x0F, vc1=0xF1, vc1_en=False)
    assert [tcmap.vc_of(tc) for tc in range(8)] == [0, 0, 0, 0, None, None, None, None]
    tcmap.vc1_en = True
    assert [tcmap.vc_of(tc) for tc in range(8)] == [0, 0, 0, 0, 1, 1, 1, 1]

    # VC1 wins where both maps hold a TC, and TC0 never leaves VC0
    both = vc.TcMap(vc0=0xFF, vc1=0xFF, vc1_en=True)
    assert both.vc_of(0) == 0 and all(both.vc_of(tc) == 1 for tc in range(1, 8))
    assert vc.TcMap().vc_of(0) == 0 and vc.TcMap().vc_of(1) is None
    assert vc.TcMap.from_ctrl(vc.VC_CTRL_RESET).ctrl() == vc.VC_CTRL_RESET


def test_vc_ctrl_write_rules():
    # maps and enable in one write, then a map change while enabled fails whole
    value, error = vc.vc_ctrl_write(vc.VC_CTRL_RESET, 0x00F0_0E01)
    assert (value, error) == (0x00F0_0F01, False)
    assert vc.vc_ctrl_write(value, 0x00F2_0E00) == (value, True)
    assert vc.vc_ctrl_write(value, 0x00F0_0E00) == (0x00F0_0F00, False)

    # the same maps with the enable kept pass, and strobes keep lanes
    assert vc.vc_ctrl_write(value, 0x00F0_0E01) == (value, False)
    assert vc.vc_ctrl_write(vc.VC_CTRL_RESET, 0x00FF_FF01, strobe=0x1) == (0x0000_0101, False)
    assert vc.vc_ctrl_write(value, 0x0000_0001, strobe=0x4) == (value, True)

    # RO bits hold
    assert vc.vc_ctrl_write(vc.VC_CTRL_RESET, 0x0001_0000)[0] == vc.VC_CTRL_RESET


def test_regmap_vc_registers():
    names = {"VC_CTRL": 0x00000100, "VC_ARB": 0, "VC1_SHARE": 0x00400020, "VC_DISCARD": 0}
    for name, reset in names.items():
        assert regmap.BY_NAME[name].reset == reset
    assert regmap.BY_NAME["VERSION"].reset == 0x00010001
    assert regmap.BY_NAME["ERR_SEVERITY"].reset == 0x01040760 == regmap.SEVERITY_RESET
    assert regmap.ERRORS == 25 and "ERR_COUNT24" in regmap.BY_NAME
    assert regmap.ERROR_CLASS[23] == regmap.ERROR_CLASS[24] == regmap.UNCOR
    errors = regmap.ErrorModel()
    assert not errors.starts_containment(vc.ERR_VC_UNMAPPED)
    assert errors.starts_containment(vc.ERR_VC_DISABLE)
    errors.report(vc.ERR_VC_UNMAPPED)
    assert errors.levels() == (0, 1, 0)
    discard_reg = regmap.BY_NAME["VC_DISCARD"]
    assert regmap.after_write(discard_reg, 5, 0, strobe=0x1) == 0
    ctrl = regmap.BY_NAME["VC_CTRL"]
    assert regmap.write_error(ctrl, 0x0002_0101, 0x0004_0101)
    assert regmap.after_write(ctrl, 0x0002_0101, 0x0004_0101) == 0x0002_0101
    assert regmap.after_write(regmap.BY_NAME["VC_ARB"], 0, 0xFFFF_FFFF) == 0x003F_003F
    assert regmap.vc_status(vc.VC_CTRL_RESET) == vc.VC_STATUS_RESET
    assert regmap.vc_status(vc.VC_CTRL_RESET | vc.VC_CTRL_VC1_EN) == vc.STATUS_IDLE | vc.STATUS_PENDING


def test_vc_arb_and_share_fields():
    assert vc.weights(0) == (1, 1)
    assert vc.weights(vc.vc_arb_value(3, 64)) == (3, 64)
    assert vc.shares(vc.VC1_SHARE_RESET) == (32, 64)
    assert vc.shares(vc.vc1_share_value(300, 500)) == (256, 448)


def test_vc1_enabled_in_dl_active_starts_at_once():
    channel = vc.Vc1Channel()
    channel.entered_dl_active()
    assert channel.status() == vc.STATUS_IDLE
    channel.enable()
    assert channel.state == vc.FC_INIT1
    assert channel.status() == vc.STATUS_PENDING | vc.FC_INIT1 << 2 | vc.STATUS_IDLE


def negotiate(channel):
    for fc_type in range(3):
        channel.initfc(1, fc_type, 32, 512)
    channel.init2_set_sent()
    channel.initfc(2, 0, 32, 512)
    channel.step()


def test_vc1_enabled_before_dl_active_waits():
    channel = vc.Vc1Channel()
    channel.enable()
    assert channel.state == vc.NOT_IN_USE and channel.status() & vc.STATUS_PENDING
    assert channel.tlp() == "malformed"
    channel.entered_dl_active()
    assert channel.state == vc.FC_INIT1
    negotiate(channel)
    assert channel.ready and channel.status() & vc.STATUS_READY
    assert not channel.status() & vc.STATUS_PENDING


def test_vc1_fc_init2_needs_fi2_and_a_set_sent():
    channel = vc.Vc1Channel()
    channel.entered_dl_active()
    channel.enable()
    for fc_type in range(3):
        channel.initfc(2, fc_type, 32, 512)
    assert channel.state == vc.FC_INIT2
    channel.tlp()
    channel.step()
    assert channel.state == vc.FC_INIT2
    channel.init2_set_sent()
    channel.step()
    assert channel.ready


def test_vc1_tlp_in_fc_init_is_accepted():
    channel = vc.Vc1Channel()
    channel.entered_dl_active()
    channel.enable()
    assert channel.tlp() == "accepted" and channel.state == vc.FC_INIT1
    for fc_type in range(3):
        channel.initfc(1, fc_type, 32, 512)
    assert channel.tlp() == "accepted" and channel.fi2


def test_vc1_fc_dllps_discarded():
    channel = vc.Vc1Channel()
    counter = vc.VcDiscardCounter()
    for vc_id in range(8):
        assert channel.fc_dllp_discarded(vc_id) == (vc_id >= 1)
        counter.received(vc_id, vc1_en=False)
    assert counter.count == 7
    channel.enable()
    assert not channel.fc_dllp_discarded(1) and channel.fc_dllp_discarded(2)
    counter.received(1, vc1_en=True)
    assert counter.count == 7
    counter.received(5, vc1_en=True, times=0x10000)
    assert counter.count == 0xFFFF


def test_vc1_torn_down_and_renegotiated():
    channel = vc.Vc1Channel()
    channel.enable()
    channel.entered_dl_active()
    negotiate(channel)
    channel.torn_down()
    assert channel.state == vc.NOT_IN_USE and not channel.partner_credits
    assert channel.status() & vc.STATUS_PENDING
    channel.entered_dl_active()
    assert channel.state == vc.FC_INIT1
    negotiate(channel)
    assert channel.ready


def test_vc1_disable_idle_and_busy():
    channel = vc.Vc1Channel()
    channel.enable()
    channel.entered_dl_active()
    negotiate(channel)
    assert channel.disable(idle=True) is None
    assert channel.state == vc.NOT_IN_USE and channel.status() == vc.STATUS_IDLE
    tcmap = vc.TcMap(vc0=0x0F, vc1=0xF0, vc1_en=False)
    assert tcmap.vc_of(5) is None

    channel.enable()
    negotiate(channel)
    assert channel.disable(idle=False) == vc.ERR_VC_DISABLE
    channel.torn_down()
    channel.entered_dl_active()
    assert channel.state == vc.NOT_IN_USE and not channel.enabled


def test_map_written_while_disabled_applies():
    tcmap, error = vc.map_write(vc.TcMap(), vc.VC_CTRL_RESET, 0x0000_0600)
    assert not error and tcmap.vc_of(1) == 0 and tcmap.vc_of(2) == 0 and tcmap.vc_of(3) is None
    tcmap, error = vc.map_write(tcmap, tcmap.ctrl(), tcmap.ctrl() | 0x0008_0001)
    assert not error and tcmap.vc_of(3) == 1
    same, error = vc.map_write(tcmap, tcmap.ctrl(), tcmap.ctrl() | 0x0010_0000)
    assert error and same.vc_of(4) is None


def test_axi_request_tc_rules():
    tcmap = vc.TcMap(vc0=0x03, vc1=0x0C, vc1_en=True)
    assert vc.axi_request(tcmap, True, 1) == (0, None, None)
    assert vc.axi_request(tcmap, True, 2) == (1, None, None)
    assert vc.axi_request(tcmap, False, 2) == (None, transaction.AXI_DECERR, vc.ERR_VC_UNMAPPED)
    assert vc.axi_request(tcmap, True, 5) == (None, transaction.AXI_DECERR, vc.ERR_VC_UNMAPPED)
    assert vc.axi_request(tcmap, False, 5, kind="io") == (0, None, None)
    assert vc.request_tc("cfg", 6) == 0 and vc.request_tc("mem", 6) == 6


def test_received_tc_rules():
    tcmap = vc.TcMap(vc0=0x03, vc1=0x0C, vc1_en=True)
    write = tlpmod.decode(tlpmod.mem_write(0x1000, bytes(8), tc=3))
    assert vc.received_tlp(tcmap, write) == (1, None)
    write = tlpmod.decode(tlpmod.mem_write(0x1000, bytes(8), tc=6))
    assert vc.received_tlp(tcmap, write) == (None, "malformed")
    message = bytearray(transaction.message(transaction.MSG_ASSERT_INTA, transaction.MSG_ROUTE_LOCAL))
    message[1] = 1 << 4
    assert vc.received_tlp(tcmap, tlpmod.decode(bytes(message))) == (None, "malformed")
    assert vc.completion_vc_matches(tcmap, 1, 0) and not vc.completion_vc_matches(tcmap, 1, 2)
    tcmap.vc1_en = False
    assert vc.received_tlp(tcmap, tlpmod.decode(tlpmod.mem_write(0x1000, bytes(8), tc=3)))[0] is None


def test_master_fields():
    tcmap = vc.TcMap(vc0=0x03, vc1=0x0C, vc1_en=True)
    assert vc.inbound_axi_fields(tcmap, 2) == (1, 2)
    assert vc.check_master_fields(tcmap, 1, 3, "AW") is None
    assert vc.check_master_fields(tcmap, 0, 3, "AW") is not None
    assert vc.check_master_fields(tcmap, 0, 5, "AR") is not None
    assert vc.check_master_fields(vc.TcMap(), 0, 0, "AR") is None


def test_admission_shares():
    admission = vc.Admission(vc1_en=True)
    while admission.admit(vc.VC0):
        pass
    assert admission.entries[vc.VC0] == 224
    while admission.admit(vc.VC1):
        pass
    assert admission.entries[vc.VC1] == 32
    admission.release(vc.VC1)
    assert not admission.can_admit(vc.VC0) and admission.can_admit(vc.VC1)

    beats = vc.Admission(vc1_en=True)
    assert beats.admit(vc.VC0, 384) and not beats.can_admit(vc.VC0, 1)
    assert beats.admit(vc.VC1, 64) and not beats.can_admit(vc.VC1, 1)

    alone = vc.Admission(vc1_en=False)
    assert alone.limits(vc.VC0) == (256, 448)


def test_weighted_round_robin():
    for weights in ((1, 1), (3, 1), (1, 5)):
        arbiter = vc.WeightedRoundRobin(*weights)
        picks = [arbiter.pick({0: True, 1: True}) for _ in range(600)]
        counts = {v: picks.count(v) for v in vc.VCS}
        assert vc.share_error_points(counts, *weights) < 1.0, (weights, counts)

    # a VC with nothing to send gives its turn away
    arbiter = vc.WeightedRoundRobin(1, 1)
    assert [arbiter.pick({0: True, 1: False}) for _ in range(3)] == [0, 0, 0]
    assert arbiter.pick({0: False, 1: True}) == 1
    assert arbiter.pick({0: False, 1: False}) is None


def test_response_order_per_id():
    order = vc.ResponseOrder("B")
    order.request(3, {transaction.AXI_OKAY}, "VC0 write")
    order.request(3, {transaction.AXI_DECERR}, "TC not negotiated")
    order.response(10, 3, transaction.AXI_DECERR)
    order.response(11, 3, transaction.AXI_OKAY)
    assert len(order.errors) == 2
    order = vc.ResponseOrder("R")
    order.request(3, {transaction.AXI_OKAY})
    order.request(3, {transaction.AXI_DECERR})
    order.response(10, 3, transaction.AXI_OKAY)
    order.response(11, 3, transaction.AXI_DECERR)
    order.response(12, 4, transaction.AXI_OKAY)
    assert order.checked == 2 and len(order.errors) == 1 and "none owed" in order.errors[0]


def test_per_vc_payload_limit_and_write_check():
    cfg = Config()
    cfg.partner = {0: (64, 512), 1: (32, 32), 2: (0, 0)}
    cfg.partner_vc1 = {0: (32, 16), 1: (32, 32), 2: (0, 24)}
    cfg.vc_map = vc.TcMap(vc0=0x01, vc1=0x02, vc1_en=True)
    assert cfg.posted_limit_of(0) == 512 and cfg.posted_limit_of(1) == 256
    assert cfg.cpl_limit_of(0) == 512 and cfg.cpl_limit_of(1) == 256
    data = bytes(range(256)) * 2
    expected = [(0x1000 + k, b) for k, b in enumerate(data)]
    halves = [tlpmod.mem_write(0x1000, data[:256], requester_id=0, tc=1),
              tlpmod.mem_write(0x1100, data[256:], requester_id=0, tc=1)]
    outbound.check_mem_write_tlps(cfg, expected, halves, tc=1)
    try:
        whole = tlpmod.mem_write(0x1000, data, requester_id=0, tc=1)
        outbound.check_mem_write_tlps(cfg, expected, [whole], tc=1)
    except outbound.OutboundError as exc:
        assert "payload limit 256" in str(exc)
    else:
        raise AssertionError("a 512-byte VC1 write passed a 256-byte limit")
    try:
        outbound.check_mem_write_tlps(cfg, expected, [tlpmod.mem_write(0x1000, data, requester_id=0)], tc=1)
    except outbound.OutboundError as exc:
        assert "TC0" in str(exc)
    else:
        raise AssertionError("a TC0 write passed as TC1")


def test_completion_on_other_vc_is_stray():
    tcmap = vc.TcMap(vc0=0x03, vc1=0x0C, vc1_en=True)
    head = tlpmod.decode(transaction.completion(0x0100, 0, 4, 0, 0x105, 0, bytes(4), tc=1))
    assert outcomes.stray_reason(head, {0x105: 4}, 0, {0x105: 1}, tcmap) is None
    assert outcomes.stray_reason(head, {0x105: 4}, 0, {0x105: 2}, tcmap) == "vc"
    assert outcomes.stray_reason(head, {0x105: 4}, 0) is None
