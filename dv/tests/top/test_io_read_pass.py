# =============================================================================
# test_io_read_pass.py : complete reads pass a waiting I/O or configuration read
# =============================================================================

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from frp_model import outbound
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.outcomes import tick_window
from test_rdata_error_stable import RStability
from test_read_order_mix import (BEAT_BYTES, EP_COMPLETER, MIX_BASE, OUTCOME_AFTER_TICK, SLOT,
                                 Partner, RChannel, Read, check_waits, issue, match_beats, start,
                                 wait_all)
from test_split_read_pass import PROMPT, RETURN_MARGIN, check_pass, idle_return, narrow_read
from test_tl_env import pause
from test_vc_env import VC1_TCS
from test_window_edges import cfg_byte, io_byte, read_byte

# =============================================================================
# Stimulus
# =============================================================================

LATE = 1500
LATER = 3000
PAIR_OFFSET = 0x100
LOW_RATE = 0.3
DW_KINDS = (tlpmod.TYPE_IO, tlpmod.TYPE_CFG0, tlpmod.TYPE_CFG1)


# =============================================================================
# I/O and configuration reads
# =============================================================================

@dataclass
class DwRead(Read):
    """An I/O or configuration read, sent as one TLP per DW (Interface Specification 5.1).

    delay is the partner's wait for every DW not in held, which maps the
    index of a DW in the read to its own wait, or to None when it is never
    answered. The read starts on a beat boundary, and a DW is counted from
    the DW that holds the read's first byte.
    """

    window: str = "io"
    held: dict = field(default_factory=dict)
    requests: list = field(default_factory=list)
    seen: dict = field(default_factory=dict)
    answered: dict = field(default_factory=dict)
    order: list = field(default_factory=list)

    @property
    def tlps(self):
        return len(self.requests)

    def dw_delay(self, dw):
        return self.held.get(dw, self.delay)

    def beat_span(self, beat):
        width = 1 << self.size
        return self.address + beat * width, self.address + (beat + 1) * width

    def beat_dws(self, beat):
        first, end = self.beat_span(beat)
        base = self.address & ~3
        return range((first - base) // 4, (end - 1 - base) // 4 + 1)

    def beat_bytes(self, tb, beat):
        """Lane offset and completer bytes of the answered DWs of one R beat."""
        dws = [dw for dw in self.beat_dws(beat) if self.dw_delay(dw) is not None]
        first, end = self.beat_span(beat)
        base = self.address & ~3
        first = max(first, base + 4 * dws[0])
        end = min(end, base + 4 * dws[-1] + 4)
        return first % BEAT_BYTES, bytes(read_byte(tb.cfg, self.window, address)
                                         for address in range(first, end))

    def beat_responses(self, beat):
        """Responses of Interface Specification 5.3 for the outcomes of a beat's DWs.

        A beat whose DWs all complete gets OKAY and one whose DWs all time
        out SLVERR. The specification does not give the response of a beat
        with DWs of both outcomes, so either is taken there.
        """
        never = {self.dw_delay(dw) is None for dw in self.beat_dws(beat)}
        responses = set()
        if True in never:
            responses.add(tl.AXI_SLVERR)
        if False in never:
            responses.add(tl.AXI_OKAY)
        return responses

    def leading_beats(self):
        """Beats before the first one that carries a held DW."""
        for beat in range(self.beats):
            if any(dw in self.held for dw in self.beat_dws(beat)):
                return beat
        return self.beats


def dw_read(tb, index, window, offset, beats, size, axi_id, held=None, delay=PROMPT):
    """A read at offset in the I/O window or the ECAM window, with the model's requests."""
    base = tb.cfg.io_base if window == "io" else tb.cfg.ecam_base
    read = DwRead(index, base + offset, beats, size, axi_id, 0, delay, window=window,
                  held=dict(held or {}))
    last = outbound.burst_last_byte(read.address, beats, size)
    if read.address % (1 << size):
        raise ValueError("a DW read here starts on a beat boundary")
    if outbound.decode_burst(tb.cfg, read.address, last) != window:
        raise AssertionError(f"the model decodes {read.address:#x}..{last:#x} outside the "
                             f"{window} window")
    read.requests = outbound.read_requests(tb.cfg, window, read.address, beats, size)
    for beat in range(beats):
        dws = [dw for dw in read.beat_dws(beat) if read.dw_delay(dw) is not None]
        if dws and dws[-1] - dws[0] + 1 != len(dws):
            raise ValueError(f"beat {beat}: the answered DWs must be contiguous")
    return read


def full_read(index, axi_id, tc=0):
    """256 bytes in two beats of 128 bytes at the start of its slot."""
    return Read(index, MIX_BASE + SLOT * index, 2, 7, axi_id, tc, PROMPT)


def completer_dw(head):
    """The four bytes that the completer holds for an I/O or configuration read."""
    if head.kind == tlpmod.TYPE_IO:
        return bytes(io_byte(head.address + k) for k in range(4))
    return bytes(cfg_byte(head.completer_id, head.address + k) for k in range(4))


# =============================================================================
# Partner answers
# =============================================================================

class DwPartner(Partner):
    """The memory read partner of read_order_mix, which also answers each DW TLP alone.

    A DW TLP is matched to its read by the model's request, answered after
    the delay of its DW with one completion of the completer's four bytes
    (Byte Count 4, Lower Address 0), or never.
    """

    def __init__(self, tb):
        super().__init__(tb, [], SLOT)
        self.by_request = {}
        self.dw_due = []
        self.dw_owner = {}
        cocotb.start_soon(self._answer_dws())

    def add(self, read):
        if not isinstance(read, DwRead):
            super().add(read)
            return
        for dw, request in enumerate(read.requests):
            self.by_request[(request.kind, request.address, request.target)] = (read, dw)

    def _take(self, raw, head):
        if head.has_data or head.kind not in DW_KINDS:
            return super()._take(raw, head)
        tb = self.tb
        request = outbound.request_of(head)
        entry = self.by_request.get((request.kind, request.address, request.target))
        if entry is None:
            tb.scoreboard.error(f"{request.kind} at {request.address:#x} target "
                                f"{request.target:#06x} matches no AXI read")
            return True
        read, dw = entry
        tb.tags.issued(head.tag)
        if request != read.requests[dw]:
            tb.scoreboard.error(f"read {read.index} DW {dw}: TLP {request}, the model gives "
                                f"{read.requests[dw]}")
        if dw in read.seen:
            tb.scoreboard.error(f"read {read.index}: DW {dw} sent twice")
        read.seen[dw] = tb.cycle
        read.order.append(dw)
        read.tlps_seen += 1
        read.requested_at = tb.cycle
        delay = read.dw_delay(dw)
        if delay is not None and self.enabled:
            self.dw_due.append((tb.cycle + delay, read, dw, head))
        return True

    async def _answer_dws(self):
        tb = self.tb
        while True:
            await RisingEdge(tb.dut.clk_i)
            if not self.enabled:
                self.dw_due.clear()
                continue
            ready = [entry for entry in self.dw_due if entry[0] <= tb.cycle]
            for entry in ready:
                self.dw_due.remove(entry)
                _, read, dw, head = entry
                self.owner[head.tag] = read
                self.waiting[head.tag] = 1
                self.dw_owner[head.tag] = (read, dw)
                tb.partner.send_tlp(tl.completion(EP_COMPLETER, tlpmod.CPL_SC, 4,
                                                  head.requester_id, head.tag, 0,
                                                  completer_dw(head), tc=head.tc))

    def _sent(self, raw):
        head = tlpmod.decode(raw)
        if head.is_cpl and head.tag in self.dw_owner and head.tag in self.owner:
            read, dw = self.dw_owner.pop(head.tag)
            read.answered[dw] = self.tb.cycle
        super()._sent(raw)


# =============================================================================
# Checks
# =============================================================================

def check_requests(tb, reads):
    """Every DW of a DW read reached the partner exactly once, in address order."""
    for read in reads:
        if not isinstance(read, DwRead):
            continue
        tb.scoreboard.checks += 1
        if read.order != list(range(read.tlps)):
            tb.scoreboard.error(f"read {read.index} at {read.address:#x}: DW TLPs at the partner "
                                f"in the order {read.order}, the model gives {read.tlps} in "
                                f"address order")


def check_responses(tb, reads):
    """The response of every beat of a DW read by the outcomes of its DWs."""
    for read in reads:
        if not isinstance(read, DwRead):
            continue
        for beat, resp in enumerate(read.responses):
            wanted = read.beat_responses(beat)
            tb.scoreboard.checks += 1
            if resp not in wanted:
                tb.scoreboard.error(f"read {read.index} at {read.address:#x}: beat {beat} "
                                    f"response {resp}, expected {sorted(wanted)}")


def allowed_responses(read):
    if not isinstance(read, DwRead):
        return {tl.AXI_OKAY}
    return set().union(*(read.beat_responses(beat) for beat in range(read.beats)))


async def idle_latencies(tb, channel, partner, shapes):
    """Return path of each shape of read, measured alone with RREADY high.

    shapes maps a name to a read of that shape on an ID no other read in
    flight uses. Gives the cycles from its last completion leaving the
    partner to its first R beat.
    """
    latencies = {}
    for name, read in shapes.items():
        partner.add(read)
        latencies[name] = await idle_return(tb, channel, read)
    return latencies


def check_idle_pass(tb, channel, read, latency, what):
    """A complete read ends with the R channel idle no longer than the idle return path and margin.

    From the cycle its last completion leaves the partner to its last R
    beat, the cycles without RVALID may not exceed the return path of an
    idle read of its shape plus RETURN_MARGIN. Beats of any read and beats
    held by a low RREADY are not counted, so with RREADY high this is the
    bound of split_read_pass_basic with every beat returned meanwhile
    counted as going ahead.
    """
    tb.scoreboard.checks += 1
    if read.arrived is None or read.done is None:
        tb.scoreboard.error(f"{what} on ID {read.axi_id}: completions left at {read.arrived}, "
                            f"last R beat at {read.done}")
        return None
    idle = channel.idle_between(read.arrived, read.done)
    if idle > latency + RETURN_MARGIN:
        tb.scoreboard.error(f"{what} {read.index} on ID {read.axi_id}: complete at {read.arrived}, "
                            f"last R beat at {read.done}, R idle in {idle} cycles against "
                            f"{latency} + {RETURN_MARGIN} allowed")
    return idle


def check_before_cycle(tb, reads, cycle, what, event):
    """Each read returned before the cycle of an event."""
    for read in reads:
        tb.scoreboard.checks += 1
        if cycle is None or read.done is None or read.done >= cycle:
            tb.scoreboard.error(f"{what} {read.index} on ID {read.axi_id} returned at cycle "
                                f"{read.done}, not before {event} at {cycle}")


def check_before(tb, reads, waiting, dw, what):
    """Each read returned before the held DW of the waiting read was answered."""
    check_before_cycle(tb, reads, waiting.answered.get(dw), what,
                       f"the answer to DW {dw} of read {waiting.index} on ID {waiting.axi_id}")


def check_after(tb, read, dw):
    """The waiting read's last beat came only after its held DW was answered."""
    answered = read.answered.get(dw)
    tb.scoreboard.checks += 1
    if answered is None or read.done is None or read.done <= answered:
        tb.scoreboard.error(f"read {read.index} on ID {read.axi_id} ended at {read.done}, "
                            f"before its DW {dw} was answered at {answered}")


def check_stalls(tb, stability):
    stability.report()
    tb.scoreboard.checks += 1
    if not sum(stability.stalled.values()):
        tb.scoreboard.error("RREADY was never low under an R beat")


def rready_low(tb, rate):
    tb.axi.read_if.r_channel.set_pause_generator(pause(rate, tb.seed + 30))


async def finish(tb, timed_out=False):
    tb.check_exactly_one_outcome()
    if timed_out:
        # A timed-out tag is never retired at the partner, so its reuse is legal here.
        tb.tags.errors = [text for text in tb.tags.errors if "while outstanding" not in text]
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# A two-DW read and a complete memory read
# =============================================================================

async def dw_pair(dut, seed, window, beats, size, second_offset):
    """The two-DW case, then the same shape again with RREADY low at random."""
    tb = await start(dut, seed=seed, budget=30_000, vc1=False)
    channel = RChannel(tb)
    stability = RStability(tb)
    partner = DwPartner(tb)
    latencies = await idle_latencies(tb, channel, partner,
                                     {"full": full_read(8, 2), "narrow": narrow_read(9, 2, PROMPT)})

    # RREADY high
    read_a = dw_read(tb, 0, window, PAIR_OFFSET, beats, size, 1, held={1: LATE})
    read_b = full_read(1, 2)
    for read in (read_a, read_b):
        partner.add(read)
    issue(tb, read_a)
    await tb.cycles(60)
    issue(tb, read_b)
    first = [read_a, read_b]
    await wait_all(first)
    await tb.cycles(4)

    match_beats(tb, first, channel, allowed_responses)
    ahead = read_a.leading_beats()
    bound = check_pass(tb, read_b, latencies["full"], ahead, "read B")
    check_before(tb, [read_b], read_a, 1, "read")
    check_after(tb, read_a, 1)
    tb.log.info("idle return %s; from A's AR at %s: B complete %s, B last beat %s (bound %s), "
                "A's DW 1 answered %s, A last beat %s", latencies, read_a.ar_cycle,
                read_b.arrived - read_a.ar_cycle, read_b.done - read_a.ar_cycle,
                bound - read_a.ar_cycle, read_a.answered.get(1, 0) - read_a.ar_cycle,
                read_a.done - read_a.ar_cycle)

    # RREADY low in 30 % of cycles
    channel.beats.clear()
    rready_low(tb, LOW_RATE)
    read_c = dw_read(tb, 10, window, second_offset, beats, size, 1, held={1: LATE})
    passing = [narrow_read(11 + k, 2 + k % 2, PROMPT) for k in range(3)]
    second = [read_c] + passing
    for read in second:
        partner.add(read)
    issue(tb, read_c)
    for read in passing:
        await tb.cycles(60 if read is passing[0] else 200)
        issue(tb, read)
    await wait_all(second)
    await tb.cycles(4)

    match_beats(tb, second, channel, allowed_responses)
    for read in passing:
        check_idle_pass(tb, channel, read, latencies["narrow"], "narrow read")
    check_before(tb, passing, read_c, 1, "narrow read")
    check_after(tb, read_c, 1)
    check_stalls(tb, stability)
    check_requests(tb, first + second)
    check_responses(tb, first + second)
    tb.log.info("RREADY low: C's DW 1 answered %s, C last beat %s, narrow reads done %s after "
                "C's AR; beats held by RREADY %s", read_c.answered.get(1, 0) - read_c.ar_cycle,
                read_c.done - read_c.ar_cycle, [read.done - read_c.ar_cycle for read in passing],
                stability.stalled)
    await finish(tb)


@cocotb.test()
async def io_read_pass_dword_pair(dut):
    """A read on ID 2 returns while an I/O read of one 8-byte beat on ID 1 waits for its second DW.

    Reset register values, VC1 disabled. Read A on ID 1 is an I/O read of
    8 bytes at IO_BASE + 0x100 (ARLEN 0, ARSIZE 3). I/O requests carry one
    DW (Interface Specification 5.1), so it is sent as I/O reads of 0x100
    and 0x104, which the partner answers after 4 and 1,500 cycles. Read B
    on ID 2 of 256 bytes (ARLEN 1, ARSIZE 7) follows 60 cycles after A and
    is answered at once. By Interface Specification 12.6 B returns while A
    waits, so its last R beat comes before A's second DW is answered and
    within the bound of split_read_pass_basic: the return path of an idle
    read of B's shape on ID 2, measured first, from B's last completion
    leaving the partner, plus B's 2 beats and a margin of 24 cycles. A's one
    beat carries both DWs, so none of A goes ahead. A gets the completer's
    bytes with OKAY (Interface Specification 5.3) and only after its second
    DW is answered, B the endpoint's data with OKAY, and both DW TLPs are
    the model's requests, each sent once and in address order.

    The case is then repeated at IO_BASE + 0x340 with three reads of 16
    beats of 16 bytes on IDs 2 and 3 and RREADY low in 30 % of cycles.
    Each of them must end before A's second DW is answered and with the R
    channel idle, from its last completion to its last beat, for no longer
    than the return path of an idle read of its shape plus 24 cycles.
    RDATA, RRESP, RLAST and RID hold while RVALID is high and RREADY low
    (AXI4).
    """
    await dw_pair(dut, seed=2141, window="io", beats=1, size=3, second_offset=0x340)


@cocotb.test()
async def io_read_pass_narrow_beats(dut):
    """A read on ID 2 returns while an I/O read of two 4-byte beats on ID 1 waits for its second DW.

    The stimulus and checks of io_read_pass_dword_pair, with read A of two
    beats of 4 bytes (ARLEN 1, ARSIZE 2). A's first beat carries the DW
    answered at once, so the bound on B counts one beat of A that may go
    first (Interface Specification 5.3). A's second beat comes only after
    its second DW is answered.
    """
    await dw_pair(dut, seed=2142, window="io", beats=2, size=2, second_offset=0x340)


@cocotb.test()
async def io_read_pass_halfword_beats(dut):
    """A read on ID 2 returns while an I/O read of eight 2-byte beats on ID 1 waits for a DW.

    The stimulus and checks of io_read_pass_dword_pair, with read A of
    eight beats of 2 bytes (ARLEN 7, ARSIZE 1), which the model sends as
    four I/O reads of one DW. The partner answers DW 1 (beats 2 and 3)
    1,500 cycles late, so the bound on B counts the two beats of DW 0 that
    may go first (Interface Specification 5.3).
    """
    await dw_pair(dut, seed=2147, window="io", beats=8, size=1, second_offset=0x340)


@cocotb.test()
async def cfg_read_pass(dut):
    """A 256-byte read on ID 2 returns while a configuration read of two 4-byte beats on ID 1 waits.

    The stimulus and checks of io_read_pass_narrow_beats, with read A at
    ECAM_BASE + 0x100. That is bus 0, which is not the reset SECONDARY_BUS
    of 1, so A is sent as two Type 1 configuration reads of registers 0x100
    and 0x104 of device 0 function 0 (Interface Specification 5.1), and the
    partner answers the second 1,500 cycles late. The repeat with RREADY
    low reads ECAM_BASE + 0x10_0100, bus 1, which is sent as Type 0.
    """
    await dw_pair(dut, seed=2143, window="cfg", beats=2, size=2, second_offset=0x10_0100)


# =============================================================================
# Two lines of I/O reads with a held DW in each
# =============================================================================

@cocotb.test()
async def io_read_pass_lines(dut):
    """Reads on IDs 2 and 3 pass an I/O read of two 128-byte beats with a held DW in each line.

    Read A on ID 1 is an I/O read of 256 bytes at IO_BASE + 0x2000
    (ARLEN 1, ARSIZE 7), sent as 64 I/O reads of one DW (Interface
    Specification 5.1). The partner answers DW 16 (offset 0x40) 1,500
    cycles late, DW 48 (offset 0xC0) 3,000 cycles late and every other DW
    after 4 cycles. Five reads of 16 beats of 16 bytes on IDs 2 and 3
    follow A, 200 cycles apart, and five more start 100 cycles after DW 16
    is answered, all answered at once. RREADY is low in 30 % of cycles.

    By Interface Specification 12.6 the first five end before DW 16 is
    answered and the other five before DW 48 is answered. Each ends with
    the R channel idle, from its last completion to its last beat, for no
    longer than the return path of an idle read of its shape, measured
    first with RREADY high, plus 24 cycles. A's two beats carry the
    completer's bytes with OKAY in address order, its first beat only
    after DW 16 is answered and its last only after DW 48. Every DW TLP is
    the model's request, sent once and in address order. Every other read
    carries the endpoint's data with OKAY, and RDATA, RRESP, RLAST and RID
    hold while RVALID is high and RREADY low (AXI4).
    """
    tb = await start(dut, seed=2144, budget=30_000, vc1=False)
    channel = RChannel(tb)
    stability = RStability(tb)
    partner = DwPartner(tb)
    latency = (await idle_latencies(tb, channel, partner,
                                    {"narrow": narrow_read(30, 2, PROMPT)}))["narrow"]
    rready_low(tb, LOW_RATE)

    read_a = dw_read(tb, 0, "io", 0x2000, 2, 7, 1, held={16: LATE, 48: LATER})
    waves = [[narrow_read(1 + 5 * wave + k, 2 + k % 2, PROMPT) for k in range(5)]
             for wave in range(2)]
    reads = [read_a] + waves[0] + waves[1]
    for read in reads:
        partner.add(read)
    issue(tb, read_a)
    await tb.cycles(60)
    for read in waves[0]:
        issue(tb, read)
        await tb.cycles(200)
    await tb.wait_for(lambda: 16 in read_a.answered, 2 * LATE, "the answer to DW 16")
    await tb.cycles(100)
    for read in waves[1]:
        issue(tb, read)
        await tb.cycles(200)
    await wait_all(reads)
    await tb.cycles(4)

    match_beats(tb, reads, channel, allowed_responses)
    idles = [check_idle_pass(tb, channel, read, latency, "narrow read")
             for read in waves[0] + waves[1]]
    check_before(tb, waves[0], read_a, 16, "first wave read")
    check_before(tb, waves[1], read_a, 48, "second wave read")
    first_a = min((cycle for cycle, axi_id, _, _, _ in channel.beats
                   if axi_id == 1 and cycle > read_a.ar_cycle), default=None)
    tb.scoreboard.checks += 1
    if first_a is None or first_a <= read_a.answered.get(16, first_a):
        tb.scoreboard.error(f"read A's first beat at {first_a}, not after DW 16 was answered at "
                            f"{read_a.answered.get(16)}")
    check_after(tb, read_a, 48)
    check_stalls(tb, stability)
    check_requests(tb, reads)
    check_responses(tb, reads)
    tb.log.info("idle return %d; from A's AR at %d: DW 16 answered %s, DW 48 answered %s, A's "
                "beats %s and %s; waves done %s and %s; R idle per passing read %s; beats held "
                "by RREADY %s", latency, read_a.ar_cycle,
                read_a.answered.get(16, 0) - read_a.ar_cycle,
                read_a.answered.get(48, 0) - read_a.ar_cycle, (first_a or 0) - read_a.ar_cycle,
                read_a.done - read_a.ar_cycle,
                [read.done - read_a.ar_cycle for read in waves[0]],
                [read.done - read_a.ar_cycle for read in waves[1]], idles, stability.stalled)
    await finish(tb)


# =============================================================================
# Two I/O reads on one ID
# =============================================================================

@cocotb.test()
async def io_read_pass_same_id(dut):
    """Two I/O reads on ID 1 keep their order while reads on IDs 2 and 3 pass the held one.

    VC1 enabled. Read A on ID 1 is an I/O read of eight beats of 4 bytes at
    IO_BASE + 0x3000 (ARLEN 7, ARSIZE 2) whose DW 3 the partner answers
    1,500 cycles late. Read C on ID 1, an I/O read of two beats of 8 bytes
    at IO_BASE + 0x3180, follows 20 cycles later and is answered at once.
    From 60 cycles after A, six reads on IDs 2 and 3 follow 200 cycles
    apart, answered at once: reads of 16 beats of 16 bytes on VC0 (ID 2)
    and VC1 (ID 3), and two configuration reads of two 4-byte beats at
    ECAM_BASE + 0x8_1000 and 0x8_1010 on ID 2. RREADY is low in 30 % of
    cycles.

    C must keep the AR order of ID 1 (AXI4), so it returns after A. The
    reads of IDs 2 and 3 are complete while A waits and must end before
    its DW 3 is answered (Interface Specification 12.6), each with the R
    channel idle, from its last completion to its last beat, for no longer
    than the return path of an idle read of its own shape and VC, measured
    first with RREADY high, plus 24 cycles. Every read carries its
    completer's or the endpoint's data with OKAY, every DW TLP is the
    model's request, sent once and in address order, and RDATA, RRESP,
    RLAST and RID hold while RVALID is high and RREADY low (AXI4).
    """
    tb = await start(dut, seed=2145, budget=30_000, vc1=True)
    channel = RChannel(tb)
    stability = RStability(tb)
    partner = DwPartner(tb)
    vc1_tc = VC1_TCS[0]

    def cfg_pair(index, axi_id, offset):
        return dw_read(tb, index, "cfg", offset, 2, 2, axi_id)

    latencies = await idle_latencies(tb, channel, partner, {
        "vc0": narrow_read(30, 2, PROMPT),
        "vc1": narrow_read(31, 3, PROMPT, tc=vc1_tc),
        "cfg": cfg_pair(32, 2, 0x8_0000),
    })
    rready_low(tb, LOW_RATE)

    read_a = dw_read(tb, 0, "io", 0x3000, 8, 2, 1, held={3: LATE})
    read_c = dw_read(tb, 1, "io", 0x3180, 2, 3, 1)
    passing = [narrow_read(2, 2, PROMPT), narrow_read(3, 3, PROMPT, tc=vc1_tc),
               cfg_pair(4, 2, 0x8_1000), narrow_read(5, 3, PROMPT, tc=vc1_tc),
               narrow_read(6, 2, PROMPT), cfg_pair(7, 2, 0x8_1010)]
    kinds = ["vc0", "vc1", "cfg", "vc1", "vc0", "cfg"]
    reads = [read_a, read_c] + passing
    for read in reads:
        partner.add(read)
    issue(tb, read_a)
    await tb.cycles(20)
    issue(tb, read_c)
    await tb.cycles(40)
    for read in passing:
        issue(tb, read)
        await tb.cycles(200)
    await wait_all(reads)
    await tb.cycles(4)

    match_beats(tb, reads, channel, allowed_responses)
    idles = [check_idle_pass(tb, channel, read, latencies[kind], "passing read")
             for read, kind in zip(passing, kinds)]
    check_before(tb, passing, read_a, 3, "passing read")
    check_after(tb, read_a, 3)
    c_first = min((cycle for cycle, axi_id, _, _, _ in channel.beats
                   if axi_id == 1 and cycle > read_a.done), default=None)
    tb.scoreboard.checks += 1
    if read_c.done is None or read_a.done is None or read_c.done <= read_a.done:
        tb.scoreboard.error(f"read C on ID 1 ended at {read_c.done}, not after A at {read_a.done}")
    check_stalls(tb, stability)
    check_requests(tb, reads)
    check_responses(tb, reads)
    tb.log.info("idle returns %s; from A's AR at %d: DW 3 answered %s, A last beat %s, C first "
                "and last beats %s and %s, passing reads done %s, R idle per passing read %s; "
                "beats held by RREADY %s", latencies, read_a.ar_cycle,
                read_a.answered.get(3, 0) - read_a.ar_cycle, read_a.done - read_a.ar_cycle,
                (c_first or 0) - read_a.ar_cycle, read_c.done - read_a.ar_cycle,
                [read.done - read_a.ar_cycle for read in passing], idles, stability.stalled)
    await finish(tb)


# =============================================================================
# A DW that times out
# =============================================================================

@cocotb.test()
async def io_read_pass_timeout(dut):
    """CPL_TIMEOUT 2: one DW of an I/O read is never answered, its beat gets SLVERR, other IDs pass.

    Read A on ID 1 is an I/O read of eight beats of 4 bytes at IO_BASE +
    0x4000 (ARLEN 7, ARSIZE 2) whose DW 5 the partner never answers. Read D
    on ID 4 is an I/O read of two beats of 8 bytes at IO_BASE + 0x4140
    whose DW 1 is never answered. Every other DW is answered after 4
    cycles. Reads of 16 beats of 16 bytes on IDs 2 and 3 follow A every
    200 to 400 cycles, the first 60 cycles after it, until A and D have
    ended, each answered at once. RREADY is low in 30 % of cycles.

    By Interface Specification 5.3 each beat returns once the completions
    of its bytes have arrived, with OKAY and the completer's bytes for a
    successful completion and SLVERR for a completion timeout. So A's beat
    5 gets SLVERR and its seven other beats OKAY with data. D's beat 1
    gets OKAY with data. D's beat 0 carries DW 0, answered, and DW 1,
    timed out, and the specification does not give the response of such a
    beat, so it may be OKAY, with DW 0's bytes checked, or SLVERR. No
    SLVERR comes before 1,024 cycles after the AR handshake, and by
    Interface Specification 5.5 the timed-out DW gets its outcome within
    256 cycles of the tick at which it falls due, at most 3,072 cycles
    after its TLP reaches the partner. From that cycle the R channel may be
    idle only within the allowance of read_order_mix_ids_a until the
    read's last beat. Each read of IDs 2 and 3 meets the bound of
    io_read_pass_lines (Interface Specification 12.6), and those accepted
    within 512 cycles of A, half its earliest expiry, end before it. Every
    DW TLP is the model's request, sent once and in address order, and
    RDATA, RRESP, RLAST and RID hold while RVALID is high and RREADY low
    (AXI4).
    """
    ticks = 2
    tb = await start(dut, seed=2146, budget=30_000, ticks=ticks, vc1=False)
    rng = tb.rng
    channel = RChannel(tb)
    stability = RStability(tb)
    partner = DwPartner(tb)
    earliest, latest = tick_window(ticks)
    latency = (await idle_latencies(tb, channel, partner,
                                    {"narrow": narrow_read(60, 2, PROMPT)}))["narrow"]
    rready_low(tb, LOW_RATE)

    read_a = dw_read(tb, 0, "io", 0x4000, 8, 2, 1, held={5: None})
    read_d = dw_read(tb, 1, "io", 0x4140, 2, 3, 4, held={1: None})
    failing = [read_a, read_d]
    for read in failing:
        partner.add(read)
    issue(tb, read_a)
    issue(tb, read_d)
    await tb.cycles(60)
    passing = []
    while not all(read.op.is_set() for read in failing) and len(passing) < 32:
        read = narrow_read(2 + len(passing), 2 + len(passing) % 2, PROMPT)
        partner.add(read)
        passing.append(read)
        issue(tb, read)
        await tb.cycles(rng.randint(200, 400))
    reads = failing + passing
    await wait_all(reads)
    await tb.cycles(4)

    match_beats(tb, reads, channel, allowed_responses)
    check_responses(tb, reads)
    check_requests(tb, reads)
    for read in failing:
        tb.scoreboard.checks += 1
        slverr = [cycle for cycle, axi_id, _, resp, _ in channel.beats
                  if axi_id == read.axi_id and cycle > read.ar_cycle and resp == tl.AXI_SLVERR]
        if slverr and slverr[0] < read.ar_cycle + earliest:
            tb.scoreboard.error(f"read {read.index} got SLVERR at {slverr[0]}, before the earliest "
                                f"expiry at {read.ar_cycle + earliest}")

    def due(read):
        if read not in failing:
            return None
        never = [dw for dw in read.held if read.held[dw] is None]
        if any(dw not in read.seen for dw in never):
            tb.scoreboard.error(f"read {read.index}: DW {never} never reached the partner")
            return None
        return max(read.seen[dw] for dw in never) + latest + OUTCOME_AFTER_TICK
    late = check_waits(tb, reads, channel, due, "timed-out")
    idles = [check_idle_pass(tb, channel, read, latency, "narrow read") for read in passing]
    early = [read for read in passing if read.ar_cycle < read_a.ar_cycle + earliest // 2]
    check_before_cycle(tb, early, read_a.done, "narrow read", "A's last beat")
    check_stalls(tb, stability)
    tb.log.info("idle return %d; from A's AR at %d: A last beat %d, D last beat %d (due by %d); "
                "A responses %s, D responses %s; %d passing reads, R idle %s; worst timed-out "
                "idle past the allowance %d (read %s); beats held by RREADY %s", latency,
                read_a.ar_cycle, read_a.done - read_a.ar_cycle, read_d.done - read_a.ar_cycle,
                due(read_a) - read_a.ar_cycle, read_a.responses, read_d.responses, len(passing),
                idles, *late, stability.stalled)
    await finish(tb, timed_out=True)
