# =============================================================================
# test_vc_rules.py : TC mapping, ordering and errors of the two VCs
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model import vc
from frp_model.config import THROUGHPUT_UNDER_ERRORS_MIN
from test_cpl_ring_hold import legal_completions, straddle_address
from test_tl_env import pattern, record
from test_tl_perf import ERROR_RATE, Stream, steady
from test_tl_review import EP_ID, held_reads
from test_vc_env import (TC_VC0, TC_VC1, UNMAPPED_TCS, VC0_TCS, VC1_TCS, TcReadCapture, VcTb,
                         is_read, is_write, tc_mask, tc_of, wait_all, with_tc)
from test_vc_targets import VC1_INBOUND_BASE, VC1_OUTBOUND_BASE, TcStream, finish_streams, perf_tb

ERR_FCPE = 9
ERR_STARVE = 18
ERR_SEVERITY = 0x108
SEVERITY_RESET = 0x01040760
HDR_LOG_CTRL = 0x110
HDR_LOG_DW0 = 0x120
CONTAIN = 2
PREFILL = (56, 24)
LINK_LOSS_ROUNDS = 4
VC1_READY_MARGIN = 100


def response_for(tb, tc, negotiated=True):
    """The model's AXI response of a memory request on TC tc with the link up."""
    _, response, _ = vc.axi_request(tb.map, negotiated, tc)
    return tl.AXI_OKAY if response is None else response


async def counts(tb):
    counted = []
    for error in range(25):
        counted.append(await tb.read_reg(tl.REG_ERR_COUNT + 4 * error))
    return counted


def moved(before, after):
    return {e: after[e] - before[e] for e in range(len(before)) if after[e] != before[e]}


def contained(tb):
    return [cycle for cycle, levels in tb.levels if levels[CONTAIN]]


# =============================================================================
# Every TC in both directions
# =============================================================================

@cocotb.test()
async def vc_every_tc_both_ways(dut):
    """Every TC outbound and inbound: VC1, VC0 or unmapped by the maps, each outcome from the model."""
    tb = VcTb(dut, seed=1801, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on(VC1_TCS, VC0_TCS)
    tb.fill_endpoint(21)

    # unmapped inbound TLPs are Malformed, made non-fatal here so the test
    # goes on past them
    await tb.write_reg(ERR_SEVERITY, SEVERITY_RESET & ~(1 << tl.ERR_MALFORMED))
    before = await counts(tb)

    # outbound
    start = len(tb.partner_log)
    for tc in range(8):
        address = EP_BAR32 + 0x1000 * tc
        data = pattern(tc, 96)
        want = response_for(tb, tc)
        if want == tl.AXI_OKAY:
            tb.scoreboard.axi_slave_write(address, data, tc)
        result = await tb.axi.write(address, data, awid=tc, user=tc)
        assert result.resp == want, f"TC{tc} write: response {result.resp}, model {want}"
        result = await tb.axi.read(address + 0x800, 64, arid=tc, user=tc)
        assert result.resp == want, f"TC{tc} read: response {result.resp}, model {want}"
        if want == tl.AXI_OKAY:
            assert result.data == tb.endpoint_bytes(address + 0x800, 64), f"TC{tc} read data"
    await tb.quiesce()
    sent = {tc_of(raw) for _, raw in tb.partner_log[start:] if is_write(raw) or is_read(raw)}
    mapped = {tc for tc in range(8) if tb.map.vc_of(tc) is not None}
    assert sent == mapped, f"TLPs at the partner on TCs {sorted(sent)}, mapped {sorted(mapped)}"
    tb.scoreboard.check_outbound_writes()

    # inbound: the partner files the unmapped TCs under VC0, as a partner
    # whose map differs would
    tb.partner.set_vc_map(vc0=0xFF & ~tc_mask(VC1_TCS), vc1=tc_mask(VC1_TCS))
    capture = TcReadCapture(tb, 0)
    tb.ram.write(0x40_0000, pattern(3, 0x8000))
    tags = {}
    for tc in range(8):
        tb.send_write(0x50_0000 + 0x1000 * tc, pattern(tc + 40, 128), tc)
        capture.tc = tc
        tags[tc] = capture.send(0x40_0000 + 0x1000 * tc, 128)
    await tb.wait_for(tb.partner_drained, 20_000, "inbound sent")
    for tc, tag in tags.items():
        if tb.map.vc_of(tc) is not None:
            await tb.wait_for(lambda: capture.done(tag), 20_000, f"TC{tc} read completions")
            capture.check(tag)
    await tb.cycles(500)
    after = await counts(tb)
    for tc in range(8):
        address = 0x50_0000 + 0x1000 * tc
        landed = any(entry[3] == address for entry in tb.m_aw_vc)
        if tb.map.vc_of(tc) is None:
            assert not landed, f"TC{tc} write reached AXI with TC{tc} unmapped"
            assert tags[tc] not in capture.by_tag, f"TC{tc} read answered with TC{tc} unmapped"
        else:
            assert landed and tb.ram.read(address, 128) == pattern(tc + 40, 128), f"TC{tc} write on AXI"
    unmapped = len(UNMAPPED_TCS)
    changes = moved(before, after)
    assert changes.get(vc.ERR_VC_UNMAPPED) == 2 * unmapped, f"errors counted {changes}"
    assert changes.get(tl.ERR_MALFORMED) == 2 * unmapped, f"errors counted {changes}"
    assert not contained(tb), "containment with MALFORMED non-fatal"
    first = tlpmod.mem_write(0x50_0000 + 0x1000 * UNMAPPED_TCS[0], pattern(UNMAPPED_TCS[0] + 40, 128),
                             tc=UNMAPPED_TCS[0])
    log_ctrl = await tb.read_reg(HDR_LOG_CTRL)
    log_dw0 = await tb.read_reg(HDR_LOG_DW0)
    assert log_ctrl & 1 and log_ctrl >> 8 & 0x1F == tl.ERR_MALFORMED, f"HDR_LOG_CTRL {log_ctrl:#x}"
    assert log_dw0 == int.from_bytes(first[0:4], "big"), \
        f"HDR_LOG_DW0 {log_dw0:#010x}, first unmapped TLP {first[0:4].hex()}"
    tb.scoreboard.check_inbound_writes()
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    tb.final_check()


# =============================================================================
# One AXI ID, negotiated and unnegotiated TCs (finding V5)
# =============================================================================

@cocotb.test()
async def vc_unnegotiated_tc_in_id_order(dut):
    """Requests on one ID alternate TC0 and a TC of VC1 still negotiating: each response in order."""
    tb = VcTb(dut, seed=1802, budget=200_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(22)
    await tb.maps_on()
    status = await tb.vc_status()
    assert status["pending"] and not status["ready"], \
        f"VC_STATUS {status['value']:#x} with VC1 enabled here only"
    before = await counts(tb)

    # the TC0 reads are held at the partner, so each DECERR is ready before
    # the data of the read ahead of it on the ID
    held = held_reads(tb)
    reads, writes = [], []
    for n in range(16):
        tc = TC_VC1 if n % 2 else TC_VC0
        address = EP_BAR32 + 0x200 * n
        reads.append((tc, address, cocotb.start_soon(tb.axi.read(address, 64, arid=5, user=tc))))
        data = pattern(n, 64)
        if tc == TC_VC0:
            tb.scoreboard.axi_slave_write(EP_BAR32 + 0x8_0000 + 0x100 * n, data, tc)
        writes.append((tc, cocotb.start_soon(tb.axi.write(EP_BAR32 + 0x8_0000 + 0x100 * n, data,
                                                          awid=6, user=tc))))
    await tb.wait_for(lambda: len(held) >= 8, 5000, "the TC0 reads at the partner")
    await tb.cycles(300)
    for _, head in held:
        for raw in legal_completions(tb, head):
            tb.partner.send_tlp(with_tc(raw, head.tc))
    await wait_all(tb, [task for _, _, task in reads] + [task for _, task in writes], 20_000, "responses")
    for tc, address, task in reads:
        result = task.result()
        want = response_for(tb, tc, negotiated=False)
        assert result.resp == want, f"TC{tc} read at {address:#x}: response {result.resp}, model {want}"
        if want == tl.AXI_OKAY:
            assert result.data == tb.endpoint_bytes(address, 64), f"TC{tc} read at {address:#x} data"
    for n, (tc, task) in enumerate(writes):
        want = response_for(tb, tc, negotiated=False)
        assert task.result().resp == want, f"TC{tc} write {n}: response {task.result().resp}, model {want}"
    assert all(head.tc == TC_VC0 for _, head in held), "a read of the unnegotiated VC left"
    assert not tb.partner_tlps(kind=lambda raw: True, tcs=(TC_VC1,)), "a TLP of the unnegotiated VC left"
    changes = moved(before, await counts(tb))
    assert changes == {vc.ERR_VC_UNMAPPED: 16}, f"errors counted {changes}"

    # once the partner enables VC1 the same TC is answered
    tb.request_filter = None
    tb.partner_on()
    await tb.wait_vc1_negotiated()
    result = await tb.axi.read(EP_BAR32 + 0x7000, 64, arid=5, user=TC_VC1)
    assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(EP_BAR32 + 0x7000, 64)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.check_exactly_one_outcome()
    tb.final_check()


# =============================================================================
# Both VCs ending in the same beats (finding V4)
# =============================================================================

@cocotb.test()
async def vc_same_beat_four_per_beat(dut):
    """Completions and posted writes of both VCs four to a beat, receive buffers near full."""
    tb = VcTb(dut, seed=1803, budget=200_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(23)
    before = await counts(tb)

    # reads of both VCs held at the partner, each answered by two one-DW completions
    held = held_reads(tb)
    reads = []
    for n in range(96):
        tc = TC_VC1 if n % 3 == 2 else TC_VC0
        address = straddle_address(EP_BAR32, n)
        reads.append((address, cocotb.start_soon(tb.axi.read(address, 8, arid=n % 16, size=2, user=tc))))
    await tb.wait_for(lambda: len(held) >= 96, 10_000, "reads at the partner")

    # posted writes fill both VCs' receive queues to eight headers short
    tb.hold_writes(True)
    writes = []
    for n in range(PREFILL[0] + PREFILL[1]):
        tc = TC_VC1 if n >= PREFILL[0] else TC_VC0
        address = 0x60_0000 + 0x40 * n
        writes.append((address, tc))
        tb.send_write(address, n.to_bytes(4, "little"), tc)
    await tb.wait_for(tb.partner_drained, 10_000, "writes sent")

    # completions of both VCs with the last eight writes of each VC among
    # them, sent in pairs so the partner's arbiter puts both VCs in a beat
    first_end = len(tb.vc_ports.rx)
    by_vc = {0: [], 1: []}
    for _, head in held:
        by_vc[1 if head.tc == TC_VC1 else 0].extend(legal_completions(tb, head))
    extra = [(0x68_0000 + 0x40 * n, TC_VC1 if n % 2 else TC_VC0) for n in range(16)]
    for position, (address, tc) in enumerate(extra):
        write = tlpmod.mem_write(address, address.to_bytes(4, "little"), tc=tc)
        by_vc[1 if tc == TC_VC1 else 0].insert(8 * (position // 2) + 4, write)
    for raw in [raw for pair in zip(by_vc[0], by_vc[1]) for raw in pair] + \
            by_vc[0][len(by_vc[1]):] + by_vc[1][len(by_vc[0]):]:
        tb.partner.send_tlp(raw)
    await tb.wait_for(tb.partner_drained, 10_000, "completions sent")
    beats = {}
    for edge, header in tb.vc_ports.rx[first_end:]:
        beats.setdefault(edge, []).append(header)
    mixed = [headers for headers in beats.values()
             if len(headers) == 4 and {tb.map.vc_of(tc_of(h)) for h in headers} == {vc.VC0, vc.VC1}]
    posted_both = sum(1 for headers in beats.values()
                      if {tb.map.vc_of(tc_of(h)) for h in headers if is_write(h)} == {vc.VC0, vc.VC1})
    cpl_both = sum(1 for headers in beats.values()
                   if {tb.map.vc_of(tc_of(h)) for h in headers if h[0] & 0x1F == tlpmod.TYPE_CPL} ==
                   {vc.VC0, vc.VC1})
    tb.log.info("%d receive beats, %d with four TLP ends of both VCs, %d with writes of both VCs, "
                "%d with completions of both VCs", len(beats), len(mixed), posted_both, cpl_both)

    tb.hold_writes(False)
    results = await wait_all(tb, [task for _, task in reads], 20_000, "reads")
    for (address, _), result in zip(reads, results):
        assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(address, 8), \
            f"read at {address:#x}: response {result.resp}"
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes on AXI")
    for address, _ in writes:
        assert tb.ram.read(address, 4) == ((address - 0x60_0000) // 0x40).to_bytes(4, "little")
    for address, _ in extra:
        assert tb.ram.read(address, 4) == address.to_bytes(4, "little")
    changes = moved(before, await counts(tb))
    assert not changes, f"errors counted {changes}"
    assert not contained(tb), "containment"
    assert len(mixed) >= 10 and posted_both and cpl_both, \
        f"stimulus: {len(mixed)} beats with four TLP ends of both VCs, {posted_both} with writes " \
        f"and {cpl_both} with completions of both VCs"
    tb.scoreboard.check_inbound_writes()
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    tb.final_check()


# =============================================================================
# Ordering per VC
# =============================================================================

@cocotb.test()
async def vc1_read_passes_held_vc0_writes(dut):
    """B of VC0 writes held: VC1 reads issue and return, VC0 reads wait for the B."""
    tb = VcTb(dut, seed=1804, budget=200_000, slave_backpressure=False, axi_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(24)
    tb.ram.write(0x40_0000, pattern(4, 0x4000))

    tb.hold_b(True)
    for n in range(8):
        tb.send_write(0x10_0000 + 0x100 * n, pattern(n, 256), TC_VC0)
    await tb.wait_for(lambda: tb.m_aw and tb.partner_drained(), 5000, "VC0 writes acknowledged")

    # inbound reads of each VC behind the writes
    capture = TcReadCapture(tb, TC_VC1)
    vc1_tag = capture.send(0x40_0000, 256)
    capture.tc = TC_VC0
    vc0_tag = capture.send(0x40_1000, 256)

    # outbound reads of each VC, whose completions come after the writes
    vc1_read = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x100, 64, arid=1, user=TC_VC1))
    vc0_read = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x200, 64, arid=2, user=TC_VC0))

    await tb.wait_for(lambda: capture.done(vc1_tag) and vc1_read.done(), 5000,
                      "the VC1 reads with the VC0 B held")
    capture.check(vc1_tag)
    result = vc1_read.result()
    assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(EP_BAR32 + 0x100, 64)
    await tb.cycles(1000)
    vc0_ars = [entry for entry in tb.m_ar_vc if entry[3] == 0x40_1000]
    assert not vc0_ars, f"the VC0 read issued on AR at cycle {vc0_ars[0][0]} with the B held"
    assert not vc0_read.done(), "the VC0 read returned R with the B of earlier writes held"
    released = tb.cycle
    tb.hold_b(False)
    await tb.wait_for(lambda: capture.done(vc0_tag) and vc0_read.done(), 5000, "the VC0 reads")
    capture.check(vc0_tag)
    result = vc0_read.result()
    assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(EP_BAR32 + 0x200, 64)
    first_b = tb.m_b[0] if tb.m_b else None
    assert first_b is not None and first_b >= released
    tb.scoreboard.check_inbound_writes()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Errors on VC1
# =============================================================================

async def fatal_on_vc1(tb, error, what):
    """The error counted once or more, and containment."""
    await tb.wait_for(lambda: tb.level(CONTAIN), 10_000, f"{what}: containment")
    changes = moved(tb.before, await counts(tb))
    assert changes.get(error, 0) >= 1, f"{what}: errors counted {changes}"
    tb.log.info("%s: errors counted %s, containment at cycle %d", what, changes, contained(tb)[0])


@cocotb.test()
async def vc1_receiver_overflow(dut):
    """The partner sends VC1 writes past the 32 posted headers advertised: Receiver Overflow."""
    tb = VcTb(dut, seed=1805, budget=100_000)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.before = await counts(tb)
    tb.hold_writes(True)
    tb.partner.ignore_vc1_credits = True
    for n in range(40):
        tb.send_write(0x20_0000 + 0x100 * n, pattern(n, 64), TC_VC1)
    await fatal_on_vc1(tb, tl.ERR_RX_OVERFLOW, "VC1 overflow")
    tb.partner.ignore_vc1_credits = False
    tb.hold_writes(False)
    await tb.cycles(2000)
    landed = {entry[3] for entry in tb.m_aw_vc if 0x20_0000 <= entry[3] < 0x20_0000 + 0x100 * 40}
    assert len(landed) < 40, "every write reached AXI, those beyond the advertised credits included"


@cocotb.test()
async def vc1_flow_control_protocol_error(dut):
    """A VC1 UpdateFC with nonzero completion credits after infinite ones: FCPE."""
    tb = VcTb(dut, seed=1806, budget=100_000)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.before = await counts(tb)
    tb.partner.send_fc_dllp("UpdateFC", FC_CPL, 1, 8, 0)
    await fatal_on_vc1(tb, ERR_FCPE, "VC1 FCPE")


@cocotb.test()
async def vc1_starvation_limit(dut):
    """A VC1 posted write held on VC1 credits past STARVE_LIMIT: starvation, containment."""
    tb = VcTb(dut, seed=1807, budget=100_000, slave_backpressure=False,
              vc1_credits={FC_P: (1, 16), FC_NP: (32, 32), FC_CPL: (0, 0)})
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    await tb.write_reg(0x03C, 2)
    tb.before = await counts(tb)
    tb.partner.hold_credits(1)
    for n in range(3):
        await tb.axi.write(EP_BAR32 + 0x100 * n, pattern(n, 64), user=TC_VC1)
    start = tb.cycle
    await fatal_on_vc1(tb, ERR_STARVE, "VC1 starvation")
    waited = contained(tb)[0] - start
    assert waited >= tl.TICK_CYCLES, f"starvation after only {waited} cycles"


class PairStream(Stream):
    """Two TC streams measured together."""

    def __init__(self, tb, streams):
        super().__init__(tb)
        self.streams = streams

    def counts(self):
        pairs = [stream.counts() for stream in self.streams]
        return sum(p[0] for p in pairs), sum(p[1] for p in pairs)

    def top_up(self):
        for stream in self.streams:
            stream.top_up()


@cocotb.test()
async def vc_both_loaded_under_errors(dut):
    """Both VCs loaded both ways, one error in 1,000 TLPs and DLLPs each way: 85% of error-free."""
    tb = await perf_tb(dut, 1808, vc1_tcs=VC1_TCS)
    streams = [TcStream(tb, TC_VC0, EP_BAR64, 0x1_0000_0000, axi_id=0),
               TcStream(tb, TC_VC1, VC1_OUTBOUND_BASE, VC1_INBOUND_BASE, axi_id=1)]
    pair = PairStream(tb, streams)
    for stream in streams:
        stream.queue_outbound(300)
        stream.queue_inbound(300)
    await tb.wait_for(lambda: min(pair.counts()) >= 200, 20_000, "traffic running")
    clean_out, clean_in, _ = await steady(tb, pair, 1500)
    partner = tb.partner
    partner.tlp_error_rate = partner.dllp_error_rate = ERROR_RATE
    partner.rx_tlp_error_rate = partner.rx_dllp_error_rate = ERROR_RATE
    noisy_out, noisy_in, _ = await steady(tb, pair, 3000)
    partner.tlp_error_rate = partner.dllp_error_rate = 0.0
    partner.rx_tlp_error_rate = partner.rx_dllp_error_rate = 0.0
    ratio = min(noisy_out / clean_out, noisy_in / clean_in)
    record(tb, "vc_both_under_errors", f"{ratio:.3f}", "of the error-free rate",
           f">= {THROUGHPUT_UNDER_ERRORS_MIN}; outbound {noisy_out / clean_out:.3f}, "
           f"inbound {noisy_in / clean_in:.3f}")
    await finish_streams(tb, streams)
    assert partner.stats["tx_tlp_corrupted"] and partner.stats["rx_tlp_corrupted"], "no TLP error injected"
    assert ratio >= THROUGHPUT_UNDER_ERRORS_MIN, f"both VCs under errors {ratio:.3f} of error-free"


# =============================================================================
# LinkUp loss and reset under traffic of both VCs
# =============================================================================

class Vc1Watch:
    """Cycles in which DL_Up was low or the partner had not negotiated VC1."""

    def __init__(self, tb):
        self.tb = tb
        self.spans = []
        self.open = None
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        while True:
            await RisingEdge(tb.dut.clk_i)
            ready = tb.dl_up and tb.partner.vc1_ready()
            if not ready and self.open is None:
                self.open = tb.cycle
            elif ready and self.open is not None:
                self.spans.append((self.open, tb.cycle))
                self.open = None

    def not_ready_between(self, start, end, margin):
        spans = self.spans + ([(self.open, self.tb.cycle)] if self.open is not None else [])
        return any(first <= end and last >= start - margin for first, last in spans)

    def dl_up_low_between(self, start, end, margin):
        level = 0
        for cycle, value in self.tb.dl_up_events:
            if cycle <= start - margin:
                level = value
                continue
            if cycle > end:
                break
            if not value:
                return True
        return not level


async def timed(tb, operation):
    start = tb.cycle
    result = await operation
    return start, tb.cycle, result


async def both_vc_traffic(tb, gap, stop):
    """Reads and writes of both VCs until stop is set; returns (tc, kind, address, task) per request."""
    issued = []
    n = 0
    while not stop["set"]:
        tc = TC_VC1 if n % 2 else TC_VC0
        address = EP_BAR32 + 0x4_0000 + 0x100 * (n % 512)
        write = tb.axi.write(address, pattern(n, 128), awid=n % 4, user=tc)
        read = tb.axi.read(address + 0x2_0000, 128, arid=n % 4, user=tc)
        issued.append((tc, "write", address, cocotb.start_soon(timed(tb, write))))
        issued.append((tc, "read", address + 0x2_0000, cocotb.start_soon(timed(tb, read))))
        if tb.partner.state == "DL_Active" and len(tb.partner.tl_queue) + len(tb.partner.vc1.queue) < 8:
            tb.send_write(0x70_0000 + 0x100 * (n % 512), pattern(n + 1, 128), tc)
        n += 1
        await tb.cycles(gap)
    return issued


async def check_outcomes(tb, watch, issued, what):
    """One response each: OKAY with the endpoint's data, SLVERR only with DL_Up low in its span,
    DECERR only on VC1 while VC1 was not negotiated in its span."""
    await wait_all(tb, [task for _, _, _, task in issued], 20_000, what)
    counted = {}
    for tc, kind, address, task in issued:
        start, end, result = task.result()
        where = f"{what}: TC{tc} {kind} at {address:#x} from cycle {start} to {end}"
        if result.resp == tl.AXI_OKAY:
            if kind == "read":
                assert result.data == tb.endpoint_bytes(address, 128), f"{where}: OKAY with wrong data"
        elif result.resp == tl.AXI_SLVERR:
            assert watch.dl_up_low_between(start, end, 4), f"{where}: SLVERR with DL_Up high"
        elif result.resp == tl.AXI_DECERR:
            assert tb.map.vc_of(tc) == vc.VC1 and watch.not_ready_between(start, end, VC1_READY_MARGIN), \
                f"{where}: DECERR with VC1 negotiated"
        else:
            raise AssertionError(f"{where}: response {result.resp}")
        counted[(tc, int(result.resp))] = counted.get((tc, int(result.resp)), 0) + 1
    tb.log.info("%s: outcomes by (TC, response) %s", what, counted)
    tb.check_exactly_one_outcome()
    return counted


async def round_trip_both(tb, what):
    for tc in (TC_VC0, TC_VC1):
        address = EP_BAR32 + 0x9_0000 + 0x1000 * tc
        data = pattern(tc + 77, 200)
        tb.scoreboard.axi_slave_write(address, data, tc)
        result = await tb.axi.write(address, data, user=tc)
        assert result.resp == tl.AXI_OKAY, f"{what}: TC{tc} write {result.resp}"
        await tb.quiesce()
        result = await tb.axi.read(address, 200, user=tc)
        assert result.resp == tl.AXI_OKAY and result.data == data, f"{what}: TC{tc} read back"


@cocotb.test()
async def vc_link_loss_any_cycle(dut):
    """LinkUp lost at random cycles under traffic of both VCs: one outcome each, both VCs return."""
    tb = VcTb(dut, seed=1809, budget=400_000)
    await tb.reset()
    await tb.maps_on()
    tb.partner_on()
    tb.fill_endpoint(25)
    watch = Vc1Watch(tb)
    totals = {}
    for index in range(LINK_LOSS_ROUNDS):
        await tb.bring_up(limit=30_000)
        if index % 2 == 0:
            await tb.wait_vc1_negotiated()
        stop = {"set": False}
        traffic = cocotb.start_soon(both_vc_traffic(tb, 7, stop))
        await tb.cycles(tb.rng.randint(1, 800))
        tb.lphy.drop_link(tb.rng.randint(50, 400))
        await tb.cycles(50)
        stop["set"] = True
        issued = await traffic
        for key, count in (await check_outcomes(tb, watch, issued, f"round {index}")).items():
            totals[key] = totals.get(key, 0) + count
    await tb.bring_up(limit=30_000)
    await tb.wait_vc1_negotiated()
    await round_trip_both(tb, "after the last loss")
    tb.log.info("outcomes of %d rounds by (TC, response) %s", LINK_LOSS_ROUNDS, totals)
    assert totals.get((TC_VC1, tl.AXI_OKAY)) and totals.get((TC_VC0, tl.AXI_OKAY)), \
        "no request of one VC was answered OKAY"
    tb.final_check()


@cocotb.test()
async def vc_reset_alone_mid_traffic(dut):
    """The block alone reset under traffic of both VCs with LinkUp high, then accesses at once."""
    tb = VcTb(dut, seed=1810, budget=300_000)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(26)
    stop = {"set": False}
    traffic = cocotb.start_soon(both_vc_traffic(tb, 9, stop))
    await tb.cycles(tb.rng.randint(200, 900))
    stop["set"] = True
    issued = await traffic
    assert tb.lphy.link_up, "LinkUp fell before the reset"
    events_before = len(tb.lphy.link_events)
    await tb.reset(cycles=20)
    for _, _, _, task in issued:
        task.cancel()
    tb.tags.restart()
    tb.cfg.vc_map = vc.TcMap()

    # the first cycle after the reset ends
    read_task = cocotb.start_soon(tb.axi.read(EP_BAR32, 64, user=TC_VC1))
    write_task = cocotb.start_soon(tb.axi.write(EP_BAR32 + 0x40, bytes(64), user=TC_VC0))
    status = await tb.vc_status()
    ctrl = await tb.read_reg(vc.REG_VC_CTRL)
    await tb.wait_for(lambda: read_task.done() and write_task.done(), 200, "AXI responses after the reset")
    for name, task in (("read", read_task), ("write", write_task)):
        assert task.result().resp == tl.AXI_SLVERR, f"{name} answered {task.result().resp} with DL_Up low"
    assert status["value"] == vc.VC_STATUS_RESET and ctrl == vc.VC_CTRL_RESET, \
        f"VC_STATUS {status['value']:#x}, VC_CTRL {ctrl:#x} after the reset"

    # the block takes the link down, and both VCs negotiate again
    await tb.wait_for(lambda: any(e == "disable" for _, e in tb.lphy.link_events[events_before:]),
                      2000, "link disable after the block reset")
    await tb.wait_for(lambda: not tb.lphy.link_up, 400, "LinkUp low")
    await tb.bring_up(limit=30_000)
    await tb.vc1_on()
    await round_trip_both(tb, "after the reset")
    tb.final_check()


# =============================================================================
# Completion on the wrong VC
# =============================================================================

@cocotb.test()
async def vc_completion_on_wrong_vc(dut):
    """A VC1 read answered on VC0: Unexpected Completion, and the read ends by its timeout."""
    tb = VcTb(dut, seed=1811, budget=100_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(27)
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 4)
    before = await counts(tb)
    held = held_reads(tb)
    read = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x300, 64, user=TC_VC1))
    await tb.wait_for(lambda: held, 5000, "the VC1 read at the partner")
    head = held[0][1]
    assert head.tc == TC_VC1, f"the read left on TC{head.tc}"

    # the read covers its whole 128-byte beat, so two completions answer it
    # and each is an Unexpected Completion of its own
    completions = tl.completions_for_read(head, tb.endpoint_bytes, EP_ID)
    for raw in completions:
        tb.partner.send_tlp(with_tc(raw, TC_VC0))
    result = await read
    changes = moved(before, await counts(tb))
    assert result.resp == tl.AXI_SLVERR, f"the read answered {result.resp}"
    assert changes.get(tl.ERR_UNEXP_CPL) == len(completions) and changes.get(tl.ERR_CPL_TIMEOUT) == 1, \
        f"errors counted {changes} for {len(completions)} completions on VC0"
    assert not contained(tb), "containment"
    tb.request_filter = None
    await round_trip_both(tb, "after the wrong-VC completion")
    tb.check_exactly_one_outcome()
    tb.final_check()
