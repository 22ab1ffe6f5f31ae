# =============================================================================
# test_ctm_stream.py : containment end under a stream of AXI slave addresses
# =============================================================================

import collections
import logging
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import containment
from frp_model import outbound as obmodel
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern, record
from test_tl_inbound import REQUESTER, ReadCapture

STREAM_WRITES = 0x1_0000           # endpoint offsets of the stream's writes
STREAM_READS = 0x8_0000            # endpoint offsets the stream only reads
CHECKED_WRITES = 0x4_0000          # endpoint offsets of the writes after the restart
FILL_SEED = 23
STREAM_BYTES = 64
AHEAD = 16                         # requests kept queued in the manager per channel
SETTLE = 4                         # cycles around a handshake that must agree


def stream_data(address):
    return pattern(address // STREAM_BYTES, STREAM_BYTES)


# =============================================================================
# Pin monitor
# =============================================================================

@dataclass
class Levels:
    awvalid: int
    arvalid: int
    wvalid: int
    contain: int
    dl_up: int
    link_up: int
    ready: int
    open: int


class SlaveIds:
    """Handshakes by ID on the AXI slave, and the levels of every cycle.

    Every pin is read at the falling edge, where it holds the value that the
    next rising edge samples, so inputs, outputs and handshakes share one
    cycle count and cycle n ends at the n-th rising edge after the monitor
    starts. The containment figures are taken from this count only.
    """

    def __init__(self, tb):
        self.tb = tb
        self.cycle = 0
        self.aw = []
        self.ar = []
        self.w = []
        self.b = []
        self.r = []
        self.m_b = []
        self.m_r = []
        self.requests = []
        self.r_beats = collections.Counter()
        self.cycles = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        dut = tb.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if tb.in_reset:
                continue
            cycle = self.cycle
            awvalid = int(dut.s_axi_awvalid.value)
            arvalid = int(dut.s_axi_arvalid.value)
            wvalid = int(dut.s_axi_wvalid.value)
            bready = int(dut.s_axi_bready.value)
            rready = int(dut.s_axi_rready.value)
            awready = int(dut.s_axi_awready.value)
            arready = int(dut.s_axi_arready.value)
            contain = int(dut.contain_o.value)
            self.cycles[cycle] = Levels(awvalid, arvalid, wvalid, contain,
                                        int(dut.dl_up_o.value), int(dut.lphy_link_up_i.value),
                                        bready & rready, contain & awready & arready)
            if awvalid and awready:
                beats = int(dut.s_axi_awlen.value) + 1
                self.aw.append((cycle, int(dut.s_axi_awid.value), beats))
                self.requests.append((cycle, beats, containment.crosses_64k(
                    int(dut.s_axi_awaddr.value), beats, int(dut.s_axi_awsize.value))))
            if arvalid and arready:
                beats = int(dut.s_axi_arlen.value) + 1
                self.ar.append((cycle, int(dut.s_axi_arid.value), beats))
                self.requests.append((cycle, beats, containment.crosses_64k(
                    int(dut.s_axi_araddr.value), beats, int(dut.s_axi_arsize.value))))
            if wvalid and int(dut.s_axi_wready.value):
                self.w.append(cycle)
            if int(dut.s_axi_bvalid.value) and bready:
                self.b.append((cycle, int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value)))
            if int(dut.s_axi_rvalid.value) and rready:
                ident = int(dut.s_axi_rid.value)
                self.r_beats[ident] += 1
                if int(dut.s_axi_rlast.value):
                    self.r.append((cycle, ident, int(dut.s_axi_rresp.value), self.r_beats.pop(ident)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.m_b.append(cycle)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                self.m_r.append(cycle)

    def level(self, cycle, name):
        levels = self.cycles.get(cycle)
        return None if levels is None else getattr(levels, name)

    def steady(self, first, last, name, value):
        return all(self.level(c, name) == value for c in range(first, last + 1))

    def pairs(self, requests, responses, what, errors):
        """Each request with its response, in order per ID.

        A read's response is its last R beat, and a burst whose beat count
        differs from its ARLEN is an error.
        """
        by_id = collections.defaultdict(collections.deque)
        for cycle, ident, resp, *beats in responses:
            by_id[ident].append((cycle, resp, beats))
        out = []
        for cycle, ident, count in requests:
            if not by_id[ident]:
                errors.append(f"{what} accepted at cycle {cycle} on ID {ident} got no response")
                out.append((cycle, ident, None, None))
                continue
            answered, resp, beats = by_id[ident].popleft()
            if beats and beats[0] != count:
                errors.append(f"{what} accepted at cycle {cycle} on ID {ident}: {beats[0]} R beats "
                              f"for a burst of {count}")
            out.append((cycle, ident, answered, resp))
        extra = sum(len(queue) for queue in by_id.values())
        if extra:
            errors.append(f"{extra} {what} responses with no request")
        return out

    def last_w(self):
        """Cycle of the last W beat of each write, in AW order."""
        out = []
        beats = iter(self.w)
        for _, _, count in self.aw:
            cycle = None
            for _ in range(count):
                cycle = next(beats, None)
            out.append(cycle)
        return out


# =============================================================================
# Containment bound
# =============================================================================

@dataclass
class Bound:
    rise: int
    fall: int
    link_low: int
    last_b: int
    last_r: int
    t0: int
    owed: int
    late: int
    deadline: int
    w_gaps: list
    ready_low: list
    late_beats: list
    longest_late: int


def containment_span(ids, after):
    """(rise, fall) of contain_o after a cycle, fall None while it is high."""
    rise = fall = None
    for cycle in range(after, ids.cycle + 1):
        contain = ids.level(cycle, "contain")
        if rise is None and contain:
            rise = cycle
        elif rise is not None and contain == 0:
            fall = cycle
            break
    return rise, fall


def link_low_in(ids, rise, last):
    """First cycle from the rise of contain_o on with LinkUp sampled low."""
    return next((c for c in range(rise, last + 1) if ids.level(c, "link_up") == 0), None)


def last_in(cycles, rise, fall):
    """Last cycle of a handshake list inside the containment, or None."""
    return max((c for c in cycles if rise <= c < fall), default=None)


def containment_bound(ids, rise, fall):
    """T0, the W beats owed at T0, the late term and the deadline, from the pins alone."""
    link_low = link_low_in(ids, rise, fall - 1)
    assert link_low is not None, f"containment {rise} to {fall} ended without LinkUp sampled low"
    last_b = last_in(ids.m_b, rise, fall)
    last_r = last_in(ids.m_r, rise, fall)
    t0 = containment.bound_start(link_low, last_b, last_r)
    writes = [(cycle, beats) for cycle, _, beats in ids.aw]
    owed = containment.owed_w_beats(writes, ids.w, t0)
    late = containment.late_term([r for r in ids.requests if rise <= r[0] < fall], t0)
    late_bursts = [beats for cycle, _, beats in ids.aw + ids.ar if t0 <= cycle < fall]
    longest_late = max(late_bursts, default=0)
    deadline = containment.end_deadline(t0, owed, late)

    # the conditions of the bound: the W offer, and every R and B beat
    # taken, from T0 to the end
    offered = [(cycle, beats, ids.level(cycle, "open") == 1) for cycle, _, beats in ids.aw]
    gaps = containment.w_offer_gaps(offered, ids.w, lambda c: ids.level(c, "wvalid") == 1,
                                    t0, fall - 1)
    ready_low = [c for c in range(t0, fall) if not ids.level(c, "ready")]
    late_writes = [beats for cycle, beats in writes if t0 <= cycle < fall]
    return Bound(rise, fall, link_low, last_b, last_r, t0, owed, late, deadline, gaps, ready_low,
                 late_writes, longest_late)


def check_bound(tb, bound, name):
    """Record the end of containment from T0 and hold it to the bound."""
    assert not bound.ready_low, \
        f"testbench: BREADY or RREADY low in {len(bound.ready_low)} cycles after T0, " \
        f"first {bound.ready_low[0]}"
    assert not bound.w_gaps, \
        f"testbench: WVALID low with W beats owed in {len(bound.w_gaps)} cycles after T0, " \
        f"first {bound.w_gaps[0]}"
    assert bound.owed <= containment.OWED_MAX_BEATS, \
        f"{bound.owed} W beats owed at T0, more than {containment.OWED_MAX_BEATS}"
    allowed = bound.deadline - bound.t0
    tb.log.info("containment %d to %d, LinkUp low %d, last inbound B %s, last inbound R %s, T0 %d, "
                "%d W beats owed, L %d, end %d cycles after T0, bound %d, writes of %s beats "
                "accepted after T0, longest burst after T0 %d beats",
                bound.rise, bound.fall, bound.link_low, bound.last_b, bound.last_r, bound.t0,
                bound.owed, bound.late, bound.fall - bound.t0, allowed, bound.late_beats,
                bound.longest_late)
    record(tb, name, bound.fall - bound.t0, "cycles", f"<= {allowed}")
    assert bound.fall <= bound.deadline, \
        f"containment ended {bound.fall - bound.t0} cycles after T0 (cycle {bound.t0}), " \
        f"bound {allowed} with {bound.owed} W beats owed and L {bound.late}, longest burst " \
        f"after T0 {bound.longest_late} beats"


def response_deadline(bound):
    """Last cycle for the response of each request accepted before the end."""
    def deadline_for(accepted):
        return bound.deadline if accepted < bound.fall - 1 else None
    return deadline_for


# =============================================================================
# Address stream
# =============================================================================

@dataclass
class Request:
    kind: str                      # mem, io, cfg0, cfg1 or none
    address: int
    length: int
    size: int = 7
    data: bytes = b""
    event: object = None


def memory_writes(number):
    address = EP_BAR32 + STREAM_WRITES + STREAM_BYTES * (number % 2048)
    return Request("mem", address, STREAM_BYTES, data=stream_data(address))


def memory_reads(number):
    return Request("mem", EP_BAR32 + STREAM_READS + STREAM_BYTES * (number % 4096), STREAM_BYTES)


class SlaveStream:
    """A new write and read address offered on the AXI slave every cycle."""

    def __init__(self, tb, ids, write_source=memory_writes, read_source=memory_reads):
        self.tb = tb
        self.ids = ids
        self.write_source = write_source
        self.read_source = read_source
        self.running = False
        self.writes = []
        self.reads = []
        for channel in (tb.axi.write_if, tb.axi.read_if):
            channel.log.setLevel(logging.WARNING)

        # The manager queues two W beats and stops making AWs while they
        # wait, so it would leave AWVALID low whenever W beats are owed. Its
        # queues are unbounded here so that an address is offered every cycle.
        for channel in (tb.axi.write_if.aw_channel, tb.axi.write_if.w_channel,
                        tb.axi.read_if.ar_channel):
            channel.queue_occupancy_limit = -1

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        tb = self.tb
        while self.running:
            while len(self.writes) - len(self.ids.aw) < AHEAD:
                request = self.write_source(len(self.writes))
                request.event = tb.axi.init_write(request.address, request.data, size=request.size)
                self.writes.append(request)
            while len(self.reads) - len(self.ids.ar) < AHEAD:
                request = self.read_source(len(self.reads))
                request.event = tb.axi.init_read(request.address, request.length, size=request.size)
                self.reads.append(request)
            await RisingEdge(tb.dut.clk_i)

    def done(self):
        return all(request.event.is_set() for request in self.writes + self.reads)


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


async def release_b(tb, cycles, then=None):
    await tb.cycles(cycles)
    if then is not None:
        then()
    tb.hold_b(False)


async def hold_inbound_b(tb):
    """Hold the B of an inbound write issued from now on."""
    tb.hold_b(True)
    issued = len(tb.m_aw)
    await tb.wait_for(lambda: len(tb.m_aw) > issued, 2000, "an inbound write issued with its B held")


@dataclass
class Run:
    bound: Bound
    give_up: int
    stopped: int


async def through_containment(tb, ids, stream, trigger, held_b, on_release=None):
    """Trigger containment under the stream and wait for its end."""
    before = ids.cycle
    await trigger(tb)
    await tb.wait_for(lambda: containment_span(ids, before)[0] is not None, 5000, "containment")
    rise, _ = containment_span(ids, before)

    # With held_b, an inbound write waits for its B from before the trigger
    # to 400 cycles into containment, so that T0 is set by the last B.
    if held_b:
        cocotb.start_soon(release_b(tb, 400, on_release))
    await tb.wait_for(lambda: link_low_in(ids, rise, ids.cycle) is not None, 5000,
                      "LinkUp low in the containment")
    link_low = link_low_in(ids, rise, ids.cycle)

    # The stream goes on to well past the bound, then stops so that a block
    # that waits for a quiet slave still ends containment and the test can
    # report by how much it missed.
    give_up = link_low + containment.END_MAX_CYCLES + containment.OWED_MAX_BEATS + 1500
    while containment_span(ids, before)[1] is None and ids.cycle < give_up:
        await tb.cycles(1)
    stopped = None
    if containment_span(ids, before)[1] is None:
        stopped = ids.cycle
        tb.log.info("stream stopped at cycle %d with containment still on", stopped)
        stream.stop()
        await tb.wait_for(lambda: containment_span(ids, before)[1] is not None, 30_000,
                          "containment end after the stream stopped")
    rise, fall = containment_span(ids, before)
    bound = containment_bound(ids, rise, fall)
    if held_b:
        assert bound.last_b is not None and bound.last_b > bound.link_low, \
            "no inbound B held past LinkUp low"
    return Run(bound, give_up, stopped)


def check_offer(ids, run):
    """Addresses on both channels in every cycle of the containment."""
    bound = run.bound
    gaps = [cycle for cycle in range(bound.rise, min(bound.fall, run.give_up))
            if (ids.level(cycle, "awvalid"), ids.level(cycle, "arvalid")) != (1, 1)]
    assert not gaps, \
        f"the stream left AWVALID or ARVALID low in {len(gaps)} cycles, first {gaps[0]} " \
        f"(AWVALID low in {sum(1 for c in gaps if not ids.level(c, 'awvalid'))}, " \
        f"containment {bound.rise} to {bound.fall})"


async def drain_after_restart(tb, ids, stream, state, dma, fall):
    """Traffic through the restarted link, then every stream request answered."""
    await tb.bring_up(limit=60_000)
    await tb.cycles(400)
    stream.stop()
    state["dma"] = False
    await tb.wait_for(stream.done, 60_000, "a response to every stream request")
    await dma
    after = [c for c, _, _ in ids.aw if c > fall and ids.level(c, "dl_up") == 1]
    assert after, "no stream write accepted with DL_Up high after the restart"
    assert len(ids.aw) == len(stream.writes) and len(ids.ar) == len(stream.reads), \
        f"{len(ids.aw)} AW and {len(ids.ar)} AR for {len(stream.writes)} writes and " \
        f"{len(stream.reads)} reads"


def first_low(ids, start, last, name):
    return next((c for c in range(start, last + 1) if ids.level(c, name) == 0), None)


def allowed_responses(ids, request, write, accepted, last_w, answered, normal):
    """Responses that the Interface Specification (sections 5.3 and 9) allows.

    normal is the response with the link up. A request the block takes with
    DL_Up low or in containment gets SLVERR, also outside every window. A
    write whose last W beat meets or follows the first cycle with DL_Up low
    (F) gets SLVERR. A posted or
    undecodable write finished before F, with containment well clear of its
    decode, keeps its normal response, and so does any request whose whole
    life passed with the link up. The rest may also get SLVERR from
    containment.
    """
    link_up = ids.level(accepted, "dl_up") == 1
    contain = ids.level(accepted, "contain") == 1
    if not link_up or contain:
        window = None if request.kind == "none" else request.kind
        return {obmodel.immediate_response(link_up, contain, window)}
    last = answered if answered is not None else ids.cycle
    settled = (last_w if write else accepted) + SETTLE
    down = first_low(ids, accepted, max(last, settled), "dl_up")
    if write and last_w is not None and down is not None and last_w >= down:
        return {tl.AXI_SLVERR}
    if write and request.kind in ("mem", "none") and (down is None or last_w < down) \
            and ids.steady(accepted, settled, "contain", 0):
        return {normal}
    span = (accepted - SETTLE, max(last, settled))
    if ids.steady(*span, "contain", 0) and ids.steady(*span, "dl_up", 1):
        return {normal}
    return {normal, tl.AXI_SLVERR}


def check_responses(ids, stream, expect, deadline_for):
    """Exactly one response per request, with the code the rules allow.

    expect(request, write) gives the normal response and read data, and
    deadline_for(accepted) the last cycle its response may take, or None.
    """
    errors = []
    last_w = ids.last_w()
    counts = collections.Counter()
    for what, write, requests, handshakes, responses in (
            ("write", True, stream.writes, ids.aw, ids.b),
            ("read", False, stream.reads, ids.ar, ids.r)):
        for n, (accepted, ident, answered, resp) in enumerate(
                ids.pairs(handshakes, responses, what, errors)):
            if resp is None or n >= len(requests):
                continue
            request = requests[n]
            normal, data = expect(request, write)
            allowed = allowed_responses(ids, request, write, accepted,
                                        last_w[n] if write else None, answered, normal)
            counts[(what, request.kind, resp)] += 1
            counts["one code allowed" if len(allowed) == 1 else "normal or SLVERR"] += 1
            if not write and request.kind == "none" and ids.level(accepted, "dl_up") == 0 \
                    and ids.level(accepted, "contain") == 0:
                counts[("out-of-window read, DL_Up low", resp)] += 1
            if resp not in allowed:
                errors.append(f"{what} {request.kind} {request.address:#x} of {request.length} bytes "
                              f"accepted at cycle {accepted} on ID {ident}: response {resp} at "
                              f"cycle {answered}, allowed {sorted(allowed)}")
            if data is not None and resp == normal and request.event.data.data != data:
                errors.append(f"read {request.kind} {request.address:#x} answered {resp} with wrong data")
            if request.event.data.resp != resp:
                errors.append(f"{what} {request.address:#x}: the manager saw response "
                              f"{int(request.event.data.resp)}, the pins {resp}")
            deadline = deadline_for(accepted)
            if deadline is not None and answered > deadline:
                errors.append(f"{what} accepted at cycle {accepted} answered at cycle {answered}, "
                              f"after the bound at cycle {deadline}")
    return errors, counts


async def checked_traffic(tb, capture, seed):
    """Checked writes and reads both ways after the restart."""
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


async def stream_tb_up(dut, seed):
    """Link up, endpoint memory filled, partner reads captured."""
    tb = StreamTb(dut, seed)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(FILL_SEED)
    fill = pattern(FILL_SEED, 1 << 20)
    capture = ReadCapture(tb)
    return tb, fill, capture


async def stream_through_containment(dut, seed, trigger, held_b):
    tb, fill, capture = await stream_tb_up(dut, seed)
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
    if held_b:
        await hold_inbound_b(tb)
    run = await through_containment(tb, ids, stream, trigger, held_b)
    bound = run.bound
    name = f"containment_end_{trigger.__name__}" + ("_held_b" if held_b else "")
    check_offer(ids, run)
    check_bound(tb, bound, name)
    await drain_after_restart(tb, ids, stream, state, dma, bound.fall)

    # exactly one response each, by the rules of the link state it met
    def expect(request, write):
        offset = request.address - EP_BAR32
        return tl.AXI_OKAY, (None if write else fill[offset:offset + request.length])

    errors, counts = check_responses(ids, stream, expect, response_deadline(bound))
    assert not errors, f"{len(errors)} responses wrong: " + "; ".join(errors[:5])
    tb.log.info("%d writes, %d reads in the stream, responses %s, %d write TLPs checked",
                len(stream.writes), len(stream.reads), dict(counts), tb.write_checks)

    await checked_traffic(tb, capture, seed)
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
