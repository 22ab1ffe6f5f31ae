# =============================================================================
# test_ctm_stream.py : containment end under a stream of AXI slave addresses
# =============================================================================

import collections
import logging
import random

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import containment
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern, record
from test_tl_inbound import REQUESTER, ReadCapture

INTX, PME, CONTAIN, DISABLE, COR, NONFATAL, FATAL = range(7)

STREAM_WRITES = 0x1_0000           # endpoint offsets of the stream's writes
STREAM_READS = 0x8_0000            # endpoint offsets the stream only reads
CHECKED_WRITES = 0x4_0000          # endpoint offsets of the writes after the restart
FILL_SEED = 23
STREAM_BYTES = 64
AHEAD = 16                         # requests kept queued in the manager per channel
SETTLE = 4                         # cycles before a handshake that must agree


def stream_data(address):
    return pattern(address // STREAM_BYTES, STREAM_BYTES)


# =============================================================================
# AXI slave monitor
# =============================================================================

class SlaveIds:
    """Handshakes by ID on the AXI slave, and the levels of every cycle."""

    def __init__(self, tb):
        self.tb = tb
        self.aw = []
        self.ar = []
        self.b = []
        self.r = []
        self.cycles = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        dut = tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if tb.in_reset:
                continue
            cycle = tb.cycle
            awvalid = int(dut.s_axi_awvalid.value)
            arvalid = int(dut.s_axi_arvalid.value)
            self.cycles[cycle] = (awvalid, arvalid, int(dut.contain_o.value), int(dut.dl_up_o.value))
            if awvalid and int(dut.s_axi_awready.value):
                self.aw.append((cycle, int(dut.s_axi_awid.value)))
            if arvalid and int(dut.s_axi_arready.value):
                self.ar.append((cycle, int(dut.s_axi_arid.value)))
            if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
                self.b.append((cycle, int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value)))
            if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value) and int(dut.s_axi_rlast.value):
                self.r.append((cycle, int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value)))

    def steady(self, cycle, index, value):
        return all(self.cycles.get(c, (None,) * 4)[index] == value
                   for c in range(cycle - SETTLE, cycle + 1))

    def pairs(self, requests, responses, what, errors):
        """Each request with its response, in order per ID."""
        by_id = collections.defaultdict(collections.deque)
        for cycle, ident, resp in responses:
            by_id[ident].append((cycle, resp))
        out = []
        for cycle, ident in requests:
            if not by_id[ident]:
                errors.append(f"{what} accepted at cycle {cycle} on ID {ident} got no response")
                continue
            out.append((cycle, ident) + by_id[ident].popleft())
        extra = sum(len(queue) for queue in by_id.values())
        if extra:
            errors.append(f"{extra} {what} responses with no request")
        return out


# =============================================================================
# Address stream
# =============================================================================

class SlaveStream:
    """A new write and read address offered on the AXI slave every cycle."""

    def __init__(self, tb, ids):
        self.tb = tb
        self.ids = ids
        self.running = False
        self.writes = []
        self.reads = []
        self.next_write = 0
        self.next_read = 0
        for channel in (tb.axi.write_if, tb.axi.read_if):
            channel.log.setLevel(logging.WARNING)

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        tb = self.tb
        while self.running:
            while len(self.writes) - len(self.ids.aw) < AHEAD:
                address = EP_BAR32 + STREAM_WRITES + STREAM_BYTES * (self.next_write % 2048)
                self.next_write += 1
                self.writes.append((address, tb.axi.init_write(address, stream_data(address))))
            while len(self.reads) - len(self.ids.ar) < AHEAD:
                address = EP_BAR32 + STREAM_READS + STREAM_BYTES * (self.next_read % 4096)
                self.next_read += 1
                self.reads.append((address, tb.axi.init_read(address, STREAM_BYTES)))
            await RisingEdge(tb.dut.clk_i)

    def done(self):
        return all(event.is_set() for _, event in self.writes + self.reads)


# =============================================================================
# Test body
# =============================================================================

class StreamTb(TlTb):
    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed, budget=300_000, slave_backpressure=False, link_loss=True)
        self.written = {}
        self.write_checks = 0
        self.scoreboard.outbound.tlp_received = self._write_tlp

    def _write_tlp(self, raw):
        head = tlpmod.decode(raw)
        try:
            tl.check_write_tlp(self.cfg, head)
        except tl.RuleError as exc:
            self.scoreboard.error(str(exc))
            return
        for address, value in tlpmod.enabled_bytes(head):
            if self.written.get(address) != value:
                self.scoreboard.error(f"write TLP byte {address:#x}={value:#04x}, written "
                                      f"{self.written.get(address)}")
                return
        self.write_checks += 1


async def dma_writes(tb, seed, state):
    """Partner writes of 256 bytes while the test runs."""
    rng = random.Random(seed)
    n = 0
    while state["dma"]:
        address = 0x10_0000 + 0x100 * (n % 4096)
        tb.partner.send_tlp(tlpmod.mem_write(address, pattern(seed + n, 256), requester_id=REQUESTER))
        n += 1
        await tb.cycles(rng.randint(10, 40))


async def release_b(tb, cycles):
    await tb.cycles(cycles)
    tb.hold_b(False)


def containment_span(tb, after):
    """(rise, fall) of contain_o after a cycle, fall None while it is high."""
    rise = fall = None
    for cycle, levels in tb.levels:
        if cycle < after:
            continue
        if rise is None and levels[CONTAIN]:
            rise = cycle
        elif rise is not None and not levels[CONTAIN]:
            fall = cycle
            break
    return rise, fall


def start_of_bound(tb, rise, fall):
    """T0: LinkUp first sampled low in the containment, or the last inbound write's B."""
    falls = [cycle for cycle, event in tb.lphy.link_events if event is False and cycle >= rise - 10]
    assert falls, "LinkUp never fell during the containment"
    link_low = max(falls[0] + 1, rise)
    last_b = [cycle for cycle in tb.m_b if rise <= cycle <= (fall or tb.cycle)]
    return link_low, (last_b[-1] if last_b else None)


async def stream_through_containment(dut, seed, trigger, held_b):
    tb = StreamTb(dut, seed)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(FILL_SEED)
    fill = pattern(FILL_SEED, 1 << 20)
    capture = ReadCapture(tb)
    ids = SlaveIds(tb)
    stream = SlaveStream(tb, ids)
    for offset in range(0, 2048 * STREAM_BYTES, STREAM_BYTES):
        address = EP_BAR32 + STREAM_WRITES + offset
        for k, value in enumerate(stream_data(address)):
            tb.written[address + k] = value
    state = {"dma": True}
    dma = cocotb.start_soon(dma_writes(tb, seed, state))
    stream.start()
    await tb.cycles(600)

    # With held_b, an inbound write waits for its B from before the trigger
    # to 400 cycles into containment, so that T0 is set by the last B.
    if held_b:
        tb.hold_b(True)
        issued = len(tb.m_aw)
        await tb.wait_for(lambda: len(tb.m_aw) > issued, 2000, "an inbound write issued with its B held")
    before = tb.cycle
    await trigger(tb)
    await tb.wait_for(lambda: containment_span(tb, before)[0] is not None, 5000, "containment")
    rise, _ = containment_span(tb, before)
    if held_b:
        cocotb.start_soon(release_b(tb, 400))
    await tb.wait_for(lambda: any(event is False and cycle >= rise - 10
                                  for cycle, event in tb.lphy.link_events), 5000,
                      "LinkUp low in the containment")
    link_low, _ = start_of_bound(tb, rise, None)

    # The stream goes on to well past the bound, then stops so that a block
    # that waits for a quiet slave still ends containment and the test can
    # report by how much it missed.
    give_up = link_low + containment.END_MAX_CYCLES + 1500
    while containment_span(tb, before)[1] is None and tb.cycle < give_up:
        await tb.cycles(1)
    stopped_early = containment_span(tb, before)[1] is None
    if stopped_early:
        stream.stop()
        await tb.wait_for(lambda: containment_span(tb, before)[1] is not None, 30_000,
                          "containment end after the stream stopped")
    rise, fall = containment_span(tb, before)
    link_low, last_b = start_of_bound(tb, rise, fall)
    deadline = containment.end_deadline(link_low, last_b)
    t0 = deadline - containment.END_MAX_CYCLES
    tb.log.info("containment %d to %d, LinkUp low %d, last inbound B %s, end %d cycles after T0",
                rise, fall, link_low, last_b, fall - t0)
    name = f"containment_end_{trigger.__name__}" + ("_held_b" if held_b else "")
    record(tb, name, fall - t0, "cycles", f"<= {containment.END_MAX_CYCLES}")

    # the offer on both channels in every cycle up to the end
    gaps = [cycle for cycle in range(rise, min(fall, give_up))
            if ids.cycles.get(cycle, (0, 0))[:2] != (1, 1)]
    assert not gaps, f"the stream left AWVALID or ARVALID low in {len(gaps)} cycles, first {gaps[0]}"
    if held_b:
        assert last_b is not None and last_b > link_low, "no inbound B held past LinkUp low"
    assert fall <= deadline, \
        f"containment ended {fall - t0} cycles after T0 (cycle {t0}), bound " \
        f"{containment.END_MAX_CYCLES}; stream stopped at {tb.cycle if stopped_early else None}"

    # traffic through the restarted link while the stream goes on
    await tb.bring_up(limit=60_000)
    await tb.cycles(400)
    stream.stop()
    state["dma"] = False
    await tb.wait_for(stream.done, 60_000, "a response to every stream request")
    await dma
    passed = sum(1 for _, event in stream.writes if event.data.resp == tl.AXI_OKAY)
    after = [c for c, _ in ids.aw if c > fall and ids.steady(c, 3, 1)]
    assert after, "no stream write accepted with DL_Up high after the restart"

    # exactly one response each, SLVERR where containment or DL_Up low answered
    errors = []
    for what, requests, responses in (("write", ids.aw, ids.b), ("read", ids.ar, ids.r)):
        for cycle, ident, _, resp in ids.pairs(requests, responses, what, errors):
            if (ids.steady(cycle, 2, 1) or ids.steady(cycle, 3, 0)) and resp != tl.AXI_SLVERR:
                errors.append(f"{what} accepted at cycle {cycle} on ID {ident} with DL_Up low "
                              f"or in containment: response {resp}")
    assert len(ids.aw) == len(stream.writes) and len(ids.ar) == len(stream.reads), \
        f"{len(ids.aw)} AW and {len(ids.ar)} AR for {len(stream.writes)} writes and " \
        f"{len(stream.reads)} reads"
    assert not errors, "; ".join(errors[:5])
    wrong = [address for address, event in stream.reads if event.data.resp == tl.AXI_OKAY
             and event.data.data != fill[address - EP_BAR32:address - EP_BAR32 + STREAM_BYTES]]
    assert not wrong, f"{len(wrong)} stream reads answered OKAY with wrong data, first {wrong[0]:#x}"
    tb.log.info("%d writes, %d reads in the stream, %d writes OKAY, %d write TLPs checked",
                len(stream.writes), len(stream.reads), passed, tb.write_checks)

    # checked traffic after the restart
    rng = random.Random(seed)
    for n in range(12):
        size = rng.choice((4, 64, 300, 512, 1024))
        address = EP_BAR32 + CHECKED_WRITES + 0x1000 * n + rng.randrange(0, 0x400)
        data = pattern(seed + n, size)
        for k, value in enumerate(data):
            tb.written[address + k] = value
        assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY, f"write {address:#x} after restart"
        read = await tb.axi.read(address, size)
        assert read.resp == tl.AXI_OKAY and read.data == data, f"read {address:#x} after restart"
    address = 0x80_0000
    data = pattern(seed, 256)
    tb.partner.send_tlp(tlpmod.mem_write(address, data, requester_id=REQUESTER))
    tag = capture.send(address, 256)
    await tb.wait_for(lambda: capture.done(tag), 20_000, "a partner read after the restart")
    tl.check_completions(tb.cfg, capture.requests[tag], capture.by_tag[tag],
                         lambda start, count: data[start - address:start - address + count])
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# Triggers
# =============================================================================

async def surprise_down(tb):
    tb.lphy.drop_link(300)


async def fatal_error(tb):
    """A write across 4 KiB, a Malformed TLP, fatal at reset."""
    raw = tlpmod.mem_write(0xA_0FFC, pattern(5, 8), requester_id=REQUESTER)
    inbound = tb.scoreboard.inbound
    deliver = inbound.link_delivered

    def delivered(sent):
        if bytes(sent) != raw:
            deliver(sent)
    inbound.link_delivered = delivered
    tb.partner.send_tlp(raw)


@cocotb.test()
async def ctm_stream_surprise_down(dut):
    """Addresses on both AXI slave channels every cycle through a surprise link down."""
    await stream_through_containment(dut, 3601, surprise_down, held_b=False)


@cocotb.test()
async def ctm_stream_surprise_down_held_b(dut):
    """The same with an inbound write's B held 400 cycles into containment."""
    await stream_through_containment(dut, 3603, surprise_down, held_b=True)


@cocotb.test()
async def ctm_stream_fatal_error(dut):
    """Addresses on both AXI slave channels every cycle through a fatal error, a B held."""
    await stream_through_containment(dut, 3602, fatal_error, held_b=True)
