# =============================================================================
# test_vc_targets.py : throughput, latency and containment targets of VC1
# =============================================================================

import cocotb

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR32, EP_BAR64, RAM_SIZE, FrpTb
from frp_model import transaction as tl
from frp_model import vc
from frp_model.config import (CONTAINMENT_ERRORS_MAX_CYCLES, DL_UP_FALL_MAX_CYCLES,
                              READ_TO_PHY_MAX_CYCLES, THROUGHPUT_MIN, THROUGHPUT_UNDER_ERRORS_MIN,
                              WRITE_TO_AXI_MAX_CYCLES, link_tlp_rate)
from test_tl_env import pattern, record
from test_tl_perf import CREDIT_BATCH, ERROR_RATE, HEADER_DWS, PAYLOAD, Stream, steady
from test_tl_review import held_reads
from test_vc_env import (LARGE_CREDITS, TC_VC0, TC_VC1, VC1, TcReadCapture, VcTb, is_read, is_write,
                         read_latency_samples, tc_of, wait_all, write_latency_samples)

ISOLATION_CYCLES = 20_000
ISOLATION_SLOWDOWN_MAX = 4
SHARE_TOLERANCE = 0.05
HELD_B_WRITES = 64
HELD_B_READS = 80
HELD_B_READ_BYTES = 512
IDLE_SLACK = 1.10
IDLE_SLACK_CYCLES = 100
VC1_INBOUND_BASE = 0x1_0080_0000
VC1_OUTBOUND_BASE = EP_BAR64 + 0x8_0000


# =============================================================================
# Streams on one TC
# =============================================================================

class TcStream(Stream):
    """256-byte posted writes both ways on one TC, each direction in its own address range."""

    def __init__(self, tb, tc, out_base=EP_BAR64, in_base=0x1_0000_0000, axi_id=0):
        super().__init__(tb)
        self.tc = tc
        self.out_base = out_base
        self.in_base = in_base
        self.axi_id = axi_id

    def queue_outbound(self, count):
        tb = self.tb
        for _ in range(count):
            n = self.out_sent
            address = self.out_base + (n * PAYLOAD) % 0x8_0000
            data = pattern(n + 131 * self.tc, PAYLOAD)
            tb.axi_write(address, data, tc=self.tc, awid=self.axi_id)
            self.out_sent += 1

    def queue_inbound(self, count):
        for _ in range(count):
            n = self.in_sent
            self.tb.send_write(self.in_base + (n * PAYLOAD) % 0x40_0000,
                               pattern(n + 7 + 131 * self.tc, PAYLOAD), self.tc)
            self.in_sent += 1

    def top_up(self):
        partner = self.tb.partner
        outbound, _ = self.counts()
        if self.out_sent - outbound < 400:
            self.queue_outbound(200)
        queue = partner.vc1.queue if partner.vc_map.vc_of(self.tc) == VC1 else partner.tl_queue
        if len(queue) < 400:
            self.queue_inbound(200)

    def in_range(self, address):
        return self.in_base <= address < self.in_base + 0x40_0000

    def counts(self):
        tb = self.tb
        outbound = sum(1 for _, raw in tb.partner_log if is_write(raw) and tc_of(raw) == self.tc)
        inbound = sum(1 for _, _, _, address in tb.m_aw_vc if self.in_range(address))
        return outbound, inbound


def batch_credit_returns(tb):
    """The partner returns credits in batches, as in test_tl_perf. Its VC1 returns go with VC0's."""
    return_credits = tb.partner._return_credits

    def batched():
        if tb.partner.cycle % CREDIT_BATCH == 0:
            return_credits()
    tb.partner._return_credits = batched


async def perf_tb(dut, seed, vc1_tcs=None, **args):
    """The throughput set-up of test_tl_perf, with VC1 enabled when vc1_tcs is given."""
    tb = VcTb(dut, seed=seed, budget=2_000_000, slave_backpressure=False, axi_backpressure=False,
              credits=LARGE_CREDITS, **args)
    batch_credit_returns(tb)
    await tb.reset()
    await tb.bring_up()
    if vc1_tcs is not None:
        await tb.vc1_on(vc1_tcs)
    return tb


async def start_stream(tb, stream):
    stream.queue_outbound(600)
    stream.queue_inbound(600)
    await tb.wait_for(lambda: min(stream.counts()) >= 200, 20_000, "traffic running")


async def finish_streams(tb, streams):
    await tb.wait_for(tb.partner_drained, 200_000, "inbound writes sent")
    for stream in streams:
        await tb.wait_for(lambda: stream.counts()[1] >= stream.in_sent, 200_000,
                          f"TC{stream.tc} inbound writes on AXI")
    await tb.axi.write_if.wait()
    await tb.quiesce(200_000)
    for stream in streams:
        for n in range(stream.in_sent):
            address = (stream.in_base + n * PAYLOAD) % RAM_SIZE
            assert tb.ram.read(address, PAYLOAD) == pattern(n + 7 + 131 * stream.tc, PAYLOAD), \
                f"TC{stream.tc} inbound write {n} differs in AXI memory"
    if any(stream.in_sent for stream in streams):
        tb.scoreboard.check_inbound_writes()
    if any(stream.out_sent for stream in streams):
        tb.scoreboard.check_outbound_writes()
    for address, value in tb.scoreboard.mirror.items():
        if tb.endpoint_bytes(address, 1)[0] != value:
            raise AssertionError(f"endpoint memory at {address:#x} differs from the writes")
    tb.check_exactly_one_outcome()
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# VC1 throughput
# =============================================================================

@cocotb.test()
async def vc1_throughput_both_ways(dut):
    """256-byte posted writes both ways on a TC of VC1: at least 95% of the link TLP rate."""
    tb = await perf_tb(dut, 1701, vc1_tcs=(1, 2, 3, 4, 5, 6, 7))
    stream = TcStream(tb, TC_VC1, axi_id=1)
    await start_stream(tb, stream)
    out_rate, in_rate, cycles = await steady(tb, stream, 2000)
    link = link_tlp_rate(PAYLOAD, HEADER_DWS)
    share = min(out_rate, in_rate) / link
    record(tb, "vc1_throughput_share", f"{share:.3f}", "of the link TLP rate",
           f">= {THROUGHPUT_MIN}; outbound {out_rate / link:.3f}, inbound {in_rate / link:.3f}")
    others = [raw for _, raw in tb.partner_log if is_write(raw) and tc_of(raw) != TC_VC1]
    assert not others, f"{len(others)} writes at the partner on another TC than TC{TC_VC1}"
    await finish_streams(tb, [stream])
    assert share >= THROUGHPUT_MIN, f"VC1 throughput {share:.3f} of the link rate, target {THROUGHPUT_MIN}"


# =============================================================================
# VC arbitration
# =============================================================================

class Occupancy:
    """Outbound writes of each VC that have their B but are not yet at the partner.

    A posted write gets its B when it enters its VC's transmit queue, so a
    VC is loaded while this count is above zero.
    """

    def __init__(self, tb, tcs):
        self.tb = tb
        self.tcs = tcs
        self.b_seen = 0
        self.tlps_seen = 0
        self.b_count = {tc: 0 for tc in tcs}
        self.tlp_count = {tc: 0 for tc in tcs}
        self.window = {tc: 0 for tc in tcs}

    def step(self):
        tb = self.tb
        for _, bid, _ in tb.s_b[self.b_seen:]:
            self.b_count[self.tcs[bid]] += 1
        self.b_seen = len(tb.s_b)
        loaded = all(self.b_count[tc] - self.tlp_count[tc] > 0 for tc in self.tcs)
        for _, raw in tb.partner_log[self.tlps_seen:]:
            if is_write(raw) and tc_of(raw) in self.tcs:
                self.tlp_count[tc_of(raw)] += 1
                if loaded:
                    self.window[tc_of(raw)] += 1
        self.tlps_seen = len(tb.partner_log)


async def weighted_shares(dut, seed, weights, name):
    """Both VCs loaded outbound at the given weights: total rate and each VC's share."""
    tb = await perf_tb(dut, seed, vc1_tcs=(1, 2, 3, 4, 5, 6, 7))
    await tb.set_vc_weights(*weights)
    tcs = (TC_VC0, TC_VC1)
    streams = [TcStream(tb, TC_VC0, EP_BAR64, 0x1_0000_0000, axi_id=0),
               TcStream(tb, TC_VC1, VC1_OUTBOUND_BASE, VC1_INBOUND_BASE, axi_id=1)]
    occupancy = Occupancy(tb, tcs)

    # AXI order follows the weights, so both queues stay loaded when the
    # arbiter keeps them
    def offer(rounds):
        for _ in range(rounds):
            for stream, weight in zip(streams, weights):
                stream.queue_outbound(weight)

    offer(300 // sum(weights))
    for _ in range(20_000):
        occupancy.step()
        if sum(occupancy.tlp_count.values()) >= 100:
            break
        await tb.cycles(1)
    start = dict(occupancy.window)
    first_cycle = tb.cycle
    first_total = sum(occupancy.tlp_count.values())
    while sum(occupancy.tlp_count.values()) - first_total < 2000:
        if sum(s.out_sent for s in streams) - sum(occupancy.tlp_count.values()) < 400:
            offer(100 // sum(weights))
        await tb.cycles(1)
        occupancy.step()
        if tb.cycle - first_cycle > 60 * 2000:
            raise AssertionError("2,000 TLPs not sent within the measurement limit")
    cycles = tb.cycle - first_cycle
    total = sum(occupancy.tlp_count.values()) - first_total
    link = link_tlp_rate(PAYLOAD, HEADER_DWS)
    rate = total / cycles / link
    loaded = {tc: occupancy.window[tc] - start[tc] for tc in tcs}
    loaded_total = sum(loaded.values())
    assert loaded_total >= 1000, f"both VCs loaded for only {loaded_total} of {total} TLPs"
    shares = [loaded[tc] / loaded_total for tc in tcs]
    wanted = [w / sum(weights) for w in weights]
    record(tb, f"vc_weights_{name}", f"{rate:.3f}", "of the link TLP rate",
           f">= {THROUGHPUT_MIN}; VC0 share {shares[0]:.3f} (weight share {wanted[0]:.3f}), "
           f"VC1 share {shares[1]:.3f} (weight share {wanted[1]:.3f}) over {loaded_total} TLPs")
    await finish_streams(tb, streams)
    assert rate >= THROUGHPUT_MIN, f"both VCs {rate:.3f} of the link rate, target {THROUGHPUT_MIN}"
    for vc_index in range(2):
        assert abs(shares[vc_index] - wanted[vc_index]) <= SHARE_TOLERANCE, \
            f"VC{vc_index} share {shares[vc_index]:.3f}, weight share {wanted[vc_index]:.3f}"


@cocotb.test()
async def vc_weights_even(dut):
    """Both VCs loaded outbound at VC_ARB weights 1:1: 95% together, shares within 5 points."""
    await weighted_shares(dut, 1702, (1, 1), "1_1")


@cocotb.test()
async def vc_weights_three_to_one(dut):
    """Both VCs loaded outbound at VC_ARB weights 3:1: 95% together, shares within 5 points."""
    await weighted_shares(dut, 1703, (3, 1), "3_1")


# =============================================================================
# VC1 while VC0 credits are withheld
# =============================================================================

VC0_HELD_CREDITS = {FC_P: (16, 256), FC_NP: (32, 32), FC_CPL: (0, 0)}
VC0_HELD_READS = 256
VC0_EXTRA_WRITES = 8

# The VC1 reads use an ARID of their own, because a read behind a held VC0
# read on its ID would wait for it.
LATENCY_ARID = 100


@cocotb.test()
async def vc1_isolated_from_vc0_credits(dut):
    """VC0 credits withheld 20,000 cycles: VC1 writes both ways 95%, a VC1 read 4 cycles of idle."""
    tb = VcTb(dut, seed=1704, budget=400_000, slave_backpressure=False, axi_backpressure=False,
              credits=VC0_HELD_CREDITS)
    batch_credit_returns(tb)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on((1, 2, 3, 4, 5, 6, 7))
    tb.fill_endpoint(17)

    tb.lphy.tx_rate = 1.0
    idle = await read_latency_samples(tb, TC_VC1, arid=LATENCY_ARID)
    tb.lphy.tx_rate = 0.684
    tb.log.info("idle VC1 read latency samples %s", idle)

    # VC0 requests within VC0's share of entries and its queues. The reads
    # go first and the writes once the NP credits are spent, because a read
    # accepted behind a write that waits for P credits may not pass it.
    tb.partner.hold_credits(0)
    started = tb.cycle
    reads = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x8_0000 + 0x40 * n, 4, arid=4 + n % 64,
                                           user=TC_VC0))
             for n in range(VC0_HELD_READS)]
    np_credits = VC0_HELD_CREDITS[FC_NP][0]
    await tb.wait_for(lambda: len(tb.partner_tlps(kind=is_read, tcs=(TC_VC0,))) >= np_credits, 5000,
                      "VC0 reads on every NP credit")
    vc0_writes = VC0_HELD_CREDITS[FC_P][0] + VC0_EXTRA_WRITES
    for n in range(vc0_writes):
        address = EP_BAR32 + 0x4_0000 + 0x100 * n
        data = pattern(n + 900, 256)
        tb.axi_write(address, data, tc=TC_VC0, awid=2)

    # VC1 writes both ways. The AW intake is free, while the AR intake waits
    # for the quarantine of the 32 answered VC0 reads.
    stream = TcStream(tb, TC_VC1, VC1_OUTBOUND_BASE, VC1_INBOUND_BASE, axi_id=1)
    await start_stream(tb, stream)
    out_rate, in_rate, cycles = await steady(tb, stream, 2000)
    link = link_tlp_rate(PAYLOAD, HEADER_DWS)
    share = min(out_rate, in_rate) / link
    await tb.wait_for(lambda: tb.partner_drained() and stream.counts()[1] >= stream.in_sent, 50_000,
                      "VC1 inbound writes on AXI")
    await tb.wait_for(lambda: stream.counts()[0] >= stream.out_sent, 50_000, "VC1 outbound writes sent")
    await tb.wait_for(lambda: len(tb.s_ar) >= 8 + VC0_HELD_READS, 10_000, "VC0 reads taken")
    vc0_sent = len(tb.partner_tlps(kind=is_read, tcs=(TC_VC0,)))
    tb.log.info("VC0: %d reads taken, %d at the partner by cycle %d", VC0_HELD_READS, vc0_sent, tb.cycle)

    # VC1 reads with no VC1 write queued ahead
    tb.lphy.tx_rate = 1.0
    loaded = await read_latency_samples(tb, TC_VC1, base=EP_BAR32 + 0x2000,
                                        quiet=lambda: FrpTb.quiesce(tb), arid=LATENCY_ARID)
    tb.lphy.tx_rate = 0.684
    slowdown = max(loaded) - max(idle)
    still_held = tb.cycle - started < ISOLATION_CYCLES
    record(tb, "vc1_isolation_throughput_share", f"{share:.3f}", "of the link TLP rate",
           f">= {THROUGHPUT_MIN}; outbound {out_rate / link:.3f}, inbound {in_rate / link:.3f}")
    record(tb, "vc1_isolation_read_slowdown", slowdown, "cycles",
           f"<= {ISOLATION_SLOWDOWN_MAX}; idle {idle}, VC0 held {loaded}")
    assert still_held, f"the VC1 figures took {tb.cycle - started} cycles, longer than the hold"
    assert not any(task.done() for task in reads[vc0_sent:]), "a VC0 read returned without NP credits"

    # release after 20,000 cycles: the VC0 requests complete
    await tb.cycles(max(0, ISOLATION_CYCLES - (tb.cycle - started)))
    tb.partner.hold_credits(0, False)
    results = await wait_all(tb, reads, 60_000, "VC0 reads after the release")
    for n, result in enumerate(results):
        address = EP_BAR32 + 0x8_0000 + 0x40 * n
        assert result.resp == tl.AXI_OKAY, f"VC0 read {n}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 4), f"VC0 read {n}: data differs"
    await finish_streams(tb, [stream])
    assert share >= THROUGHPUT_MIN, f"VC1 throughput {share:.3f} with VC0 credits withheld"
    assert slowdown <= ISOLATION_SLOWDOWN_MAX, \
        f"VC1 read {max(loaded)} cycles with VC0 credits withheld, {max(idle)} idle"


# =============================================================================
# VC1 reads while the B of VC0 writes is held
# =============================================================================

async def vc1_read_round(tb, out_base, in_base, what):
    """80 outbound reads of 512 bytes and 16 inbound reads of 512 bytes, all on VC1.

    Returns the cycles from the first outbound read's start to the last one's
    end. Data and responses are checked against the endpoint and AXI memory.
    """
    capture = TcReadCapture(tb, TC_VC1)
    tags = [capture.send(in_base + 0x200 * n, 512) for n in range(16)]
    first_ar = len(tb.m_ar_vc)
    start = tb.cycle
    tasks = [cocotb.start_soon(tb.axi.read(out_base + HELD_B_READ_BYTES * n, HELD_B_READ_BYTES,
                                           arid=8 + n % 32, user=TC_VC1))
             for n in range(HELD_B_READS)]
    results = await wait_all(tb, tasks, 40_000, f"{what}: VC1 reads")
    cycles = tb.cycle - start
    for n, result in enumerate(results):
        address = out_base + HELD_B_READ_BYTES * n
        assert result.resp == tl.AXI_OKAY, f"{what}: VC1 read {n} response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, HELD_B_READ_BYTES), f"{what}: VC1 read {n} data"
    for tag in tags:
        await tb.wait_for(lambda: capture.done(tag), 20_000, f"{what}: VC1 inbound read completions")
        capture.check(tag)
    issued = [entry for entry in tb.m_ar_vc[first_ar:] if entry[1] == vc.AXI_ID[VC1]]
    assert issued, f"{what}: no VC1 read issued on the AXI master"
    tb.request_filter = None
    return cycles


@cocotb.test()
async def vc1_reads_past_held_vc0_b(dut):
    """B of 64 VC0 inbound writes held: more than 32 KiB of VC1 reads return as when idle."""
    tb = VcTb(dut, seed=1705, budget=400_000, slave_backpressure=False, axi_backpressure=False,
              tx_rate=1.0)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on((1, 2, 3, 4, 5, 6, 7))
    tb.fill_endpoint(19)
    tb.ram.write(0x30_0000, pattern(5, 0x1_0000))
    idle = await vc1_read_round(tb, EP_BAR32, 0x30_0000, "idle")

    # 64 VC0 writes whose B the fabric holds. The fabric model takes only a
    # few AWs while it holds B, and the rest wait in the block.
    b_before = len(tb.m_b)
    tb.hold_b(True)
    for n in range(HELD_B_WRITES):
        tb.send_write(0x10_0000 + 0x100 * n, pattern(n, 256), TC_VC0)
    await tb.wait_for(tb.partner_drained, 20_000, "the VC0 writes acknowledged")

    # a VC0 read whose completion comes behind them, then VC1 reads both ways
    vc0_read = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0xF_0000, 64, arid=3, user=TC_VC0))
    held = await vc1_read_round(tb, EP_BAR32 + 0x2_0000, 0x30_8000, "VC0 B held")
    b_given = len(tb.m_b) - b_before
    assert not vc0_read.done(), "the VC0 read returned while the B of the writes ahead was held"
    record(tb, "vc1_reads_held_b_cycles", held, "cycles",
           f"<= {IDLE_SLACK:.2f} x idle + {IDLE_SLACK_CYCLES}; idle {idle}, "
           f"{HELD_B_READS * HELD_B_READ_BYTES // 1024} KiB read")

    tb.hold_b(False)
    result = await vc0_read
    assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(EP_BAR32 + 0xF_0000, 64), \
        "the VC0 read after the release"
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    await tb.quiesce()
    tb.final_check()
    assert b_given == 0, f"{b_given} B responses given while held"
    assert held <= IDLE_SLACK * idle + IDLE_SLACK_CYCLES, \
        f"VC1 reads took {held} cycles with VC0 B held, {idle} idle"


# =============================================================================
# VC1 latencies
# =============================================================================

async def read_latency_test(dut, seed, tc, name, failure):
    """Worst 3-DW read on a TC, AR handshake to first DW on the LPHY, with VC1 enabled."""
    tb = VcTb(dut, seed=seed, slave_backpressure=False, tx_rate=1.0, axi_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(1)
    samples = await read_latency_samples(tb, tc)
    worst = max(samples)
    record(tb, name, worst, "cycles", f"<= {READ_TO_PHY_MAX_CYCLES}; {samples}")
    tb.scoreboard.checks += 1
    tb.final_check()
    assert worst <= READ_TO_PHY_MAX_CYCLES, failure.format(worst)


async def write_latency_test(dut, seed, tc, name, failure):
    """Worst inbound write on a TC, last DW on the LPHY to AWVALID, with VC1 enabled."""
    tb = VcTb(dut, seed=seed, slave_backpressure=False, axi_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    samples = await write_latency_samples(tb, tc)
    worst = max(samples)
    record(tb, name, worst, "cycles", f"<= {WRITE_TO_AXI_MAX_CYCLES}; {samples}")
    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()
    assert worst <= WRITE_TO_AXI_MAX_CYCLES, failure.format(worst)


@cocotb.test()
async def vc1_read_latency(dut):
    """A 3-DW read on a TC of VC1 from the AR handshake to its first DW on the LPHY."""
    await read_latency_test(dut, 1706, TC_VC1, "vc1_read_to_phy_cycles", "VC1 3-DW read took {} cycles to the LPHY")


@cocotb.test()
async def vc1_write_latency(dut):
    """An inbound write on a TC of VC1 from its last DW on the LPHY to AWVALID."""
    await write_latency_test(dut, 1707, TC_VC1, "vc1_write_to_axi_cycles",
                             "VC1 inbound write took {} cycles to AWVALID")


# =============================================================================
# Containment with requests of both VCs
# =============================================================================

async def containment_mixed(dut, seed, on_vc1, name):
    """256 reads outstanding, those for which on_vc1(n) holds on VC1, LinkUp lost: answered in 512 cycles."""
    tb = VcTb(dut, seed=seed, budget=300_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    held = held_reads(tb)
    tasks = []
    for n in range(256):
        # narrow beats keep the owed R beats of 256 reads at 448, and the
        # VC0 reads within VC0's share of entries and beats
        beats = (1, 1, 2, 1, 4, 1, 1, 3)[n % 8]
        tc = TC_VC1 if on_vc1(n) else TC_VC0
        tasks.append(cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x1000 * (n % 200) + 0x80 * (n % 8),
                                                   32 * beats, size=5, user=tc)))
    await tb.wait_for(lambda: len(tb.s_ar) >= 256, 20_000, "256 reads taken")
    await tb.cycles(500)
    accepted = len(tb.s_ar)
    answered = len(tb.s_r_last)
    vc1_count = sum(1 for n in range(256) if on_vc1(n))
    vc1_at_partner = sum(1 for _, head in held if head.tc == TC_VC1)
    tb.log.info("%d reads accepted, %d answered, %d at the partner, %d of them on VC1",
                accepted, answered, len(held), vc1_at_partner)
    tb.lphy.drop_link(2000)
    for task in tasks:
        result = await task
        assert result.resp == tl.AXI_SLVERR, f"read answered {result.resp} after LinkUp loss"
    await tb.cycles(2)
    cycles = tb.s_r_last[-1][0] - tb.lphy.last_fall
    record(tb, f"containment_error_cycles_{name}", cycles, "cycles",
           f"<= {CONTAINMENT_ERRORS_MAX_CYCLES}; {vc1_count} of 256 reads on VC1")
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.bring_up(limit=60_000)
    await tb.wait_vc1_negotiated()
    tb.final_check()
    assert accepted == 256 and answered == 0, f"{accepted} reads accepted and {answered} answered"
    assert cycles <= CONTAINMENT_ERRORS_MAX_CYCLES, \
        f"last error response {cycles} cycles after LinkUp fell, target {CONTAINMENT_ERRORS_MAX_CYCLES}"


@cocotb.test()
async def vc_containment_256_both(dut):
    """128 VC0 and 128 VC1 reads outstanding at a LinkUp loss: all answered within 512 cycles."""
    # VC1 on the odd reads owes 192 beats, VC0 256 of its 384
    await containment_mixed(dut, 1708, lambda n: n % 2 == 1, "both_vcs")


# =============================================================================
# Release 1.0 targets with VC1 enabled and idle
# =============================================================================

@cocotb.test()
async def vc1_idle_throughput_both_ways(dut):
    """VC1 enabled and idle: TC0 writes both ways at 95% of the link TLP rate."""
    tb = await perf_tb(dut, 1711, vc1_tcs=(3, 5, 6))
    stream = TcStream(tb, TC_VC0)
    await start_stream(tb, stream)
    out_rate, in_rate, cycles = await steady(tb, stream, 2000)
    link = link_tlp_rate(PAYLOAD, HEADER_DWS)
    share = min(out_rate, in_rate) / link
    record(tb, "vc1_idle_throughput_share", f"{share:.3f}", "of the link TLP rate",
           f">= {THROUGHPUT_MIN}; outbound {out_rate / link:.3f}, inbound {in_rate / link:.3f}")
    await finish_streams(tb, [stream])
    assert share >= THROUGHPUT_MIN, f"throughput {share:.3f} with VC1 idle, target {THROUGHPUT_MIN}"


@cocotb.test()
async def vc1_idle_throughput_under_errors(dut):
    """VC1 enabled and idle: one error in 1,000 TLPs and DLLPs each way, 85% of error-free."""
    tb = await perf_tb(dut, 1712, vc1_tcs=(3, 5, 6))
    stream = TcStream(tb, TC_VC0)
    await start_stream(tb, stream)
    clean_out, clean_in, _ = await steady(tb, stream, 1500)
    partner = tb.partner
    partner.tlp_error_rate = partner.dllp_error_rate = ERROR_RATE
    partner.rx_tlp_error_rate = partner.rx_dllp_error_rate = ERROR_RATE
    noisy_out, noisy_in, cycles = await steady(tb, stream, 3000)
    partner.tlp_error_rate = partner.dllp_error_rate = 0.0
    partner.rx_tlp_error_rate = partner.rx_dllp_error_rate = 0.0
    ratio = min(noisy_out / clean_out, noisy_in / clean_in)
    record(tb, "vc1_idle_throughput_under_errors", f"{ratio:.3f}", "of the error-free rate",
           f">= {THROUGHPUT_UNDER_ERRORS_MIN}")
    await finish_streams(tb, [stream])
    assert partner.stats["tx_tlp_corrupted"] and partner.stats["rx_tlp_corrupted"], "no TLP error injected"
    assert ratio >= THROUGHPUT_UNDER_ERRORS_MIN, f"throughput under errors {ratio:.3f} with VC1 idle"


@cocotb.test()
async def vc1_idle_read_latency(dut):
    """VC1 enabled and idle: a TC0 3-DW read within 10 cycles."""
    await read_latency_test(dut, 1713, TC_VC0, "vc1_idle_read_to_phy_cycles",
                            "TC0 3-DW read took {} cycles with VC1 idle")


@cocotb.test()
async def vc1_idle_write_latency(dut):
    """VC1 enabled and idle: a TC0 inbound write within 16 cycles."""
    await write_latency_test(dut, 1714, TC_VC0, "vc1_idle_write_to_axi_cycles",
                             "TC0 inbound write took {} cycles with VC1 idle")


@cocotb.test()
async def vc1_idle_dl_up_fall(dut):
    """VC1 enabled and negotiated: DL_Up falls within 4 cycles of LinkUp at any cycle."""
    tb = VcTb(dut, seed=1715, budget=400_000)
    await tb.reset()
    await tb.maps_on()
    tb.partner_on()
    for round_index in range(6):
        await tb.bring_up(limit=30_000)
        await tb.wait_vc1_negotiated()
        if round_index % 2:
            for n in range(8):
                tb.send_write(0x10000 + 256 * n, bytes(256), TC_VC1 if n % 2 else TC_VC0)
        await tb.cycles(tb.rng.randint(1, 300))
        tb.lphy.drop_link(tb.rng.randint(50, 400))
        await tb.wait_for(lambda: not tb.dl_up, 50, "DL_Up falling")
        await tb.cycles(2)
    worst = max(tb.dl_up_fall)
    record(tb, "vc1_idle_dl_up_fall_cycles", worst, "cycles", f"<= {DL_UP_FALL_MAX_CYCLES}; {tb.dl_up_fall}")
    assert len(tb.dl_up_fall) == 6
    tb.scoreboard.checks += 1
    tb.final_check()
    assert worst <= DL_UP_FALL_MAX_CYCLES, f"DL_Up fell {worst} cycles after LinkUp with VC1 in use"


@cocotb.test()
async def vc1_idle_containment_256(dut):
    """VC1 enabled: 224 VC0 and 32 VC1 reads outstanding at a LinkUp loss, answered in 512 cycles."""
    # VC1 on the four-beat reads owes 128 beats, VC0 320 of its 384
    await containment_mixed(dut, 1716, lambda n: n % 8 == 4, "vc1_share")
