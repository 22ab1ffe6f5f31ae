# =============================================================================
# test_split_read_pass.py : complete reads pass a split read that waits
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_model import transaction as tl
from frp_model.outcomes import tick_window
from test_rdata_error_stable import RStability
from test_read_order_mix import (BEAT_BYTES, MIX_BASE, MRRS_BYTES, OUTCOME_AFTER_TICK, PATH_CYCLES,
                                 SHORT_DELAY, SLOT, Partner, RChannel, Read, check_waits,
                                 full_beat_read, issue, match_beats, pick_tc, start, wait_all)
from test_tl_env import pause

# =============================================================================
# Bounds
# =============================================================================

RETURN_MARGIN = 24
PROMPT = 4
NARROW_SIZE = 4
NARROW_BEATS = 16

# =============================================================================
# Helpers
# =============================================================================


def first_beat(channel, read):
    """Cycle of the first R beat of a read, taken after its AR handshake on its ID."""
    for cycle, axi_id, _, _, _ in channel.beats:
        if axi_id == read.axi_id and cycle > read.ar_cycle:
            return cycle
    return None


def narrow_read(index, axi_id, delay, tc=0, offset=0):
    """256 bytes in 16 beats of 16 bytes at offset in its slot."""
    return Read(index, MIX_BASE + SLOT * index + offset, NARROW_BEATS, NARROW_SIZE, axi_id, tc,
                delay)


class Release:
    """Cycle at which the partner has sent every completion of n of a read's TLPs, for each n."""

    def __init__(self, tb, read):
        self.tb = tb
        self.read = read
        self.cycles = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.tb.dut.clk_i)
            count = self.read.tlps_sent
            if count and count not in self.cycles:
                self.cycles[count] = self.tb.cycle


async def idle_return(tb, channel, read):
    """Issue a read with nothing else in flight and check its return path.

    Returns the cycles from its last completion leaving the partner to its
    first R beat, which may not exceed the receive and ring path allowance
    of read_order_mix_ids_a.
    """
    issue(tb, read)
    await read.op.wait()
    await tb.cycles(4)
    match_beats(tb, [read], channel, lambda item: {tl.AXI_OKAY})
    latency = first_beat(channel, read) - read.arrived
    tb.scoreboard.checks += 1
    if latency > PATH_CYCLES:
        tb.scoreboard.error(f"idle read on ID {read.axi_id}: first R beat {latency} cycles after "
                            f"its completion left the partner, above {PATH_CYCLES}")
    channel.beats.clear()
    return latency


def check_pass(tb, read, latency, ahead, what):
    """A complete read ends within the idle return path, its beats and ahead beats of others."""
    tb.scoreboard.checks += 1
    bound = read.arrived + latency + read.beats + ahead + RETURN_MARGIN
    if read.done is None or read.done > bound:
        tb.scoreboard.error(f"{what} on ID {read.axi_id}: complete at {read.arrived}, last R beat "
                            f"at {read.done}, bound {bound}")
    return bound


# =============================================================================
# One split read and one complete read
# =============================================================================

@cocotb.test()
async def split_read_pass_basic(dut):
    """Read B on ID 2 returns while split read A on ID 1 waits for its second TLP.

    Read A is 1 KiB at a 512-byte boundary, so at the reset MRRS of 512
    bytes it is sent as two TLPs (Interface Specification 5.2). The partner
    answers the first at once and the second 1,500 cycles later. Read B of
    256 bytes in 16 beats on ID 2 follows 60 cycles after A and is answered
    at once. Interface Specification 12.6 lets B return while A waits, AXI4
    lets R beats of different IDs interleave, and by Interface
    Specification 5.3 A's first four beats may go as soon as the first TLP
    is answered. An idle read of B's shape on ID 2, issued first, gives the
    return path: the cycles from its last completion leaving the partner to
    its first R beat (27 on the present design, and at most the 64 cycles
    of receive and ring path of read_order_mix_ids_a). B's last R beat must
    come within that return path of its own last completion leaving the
    partner, plus its 16 beats, plus the 4 beats of A that may go first,
    plus a margin of 24 cycles for the switch between bursts. Both reads
    carry the endpoint's data with OKAY, A's beats come in address order,
    and A's last beat only after its second completion.
    """
    tb = await start(dut, seed=2131, budget=30_000, vc1=False)
    channel = RChannel(tb)
    idle = narrow_read(2, 2, PROMPT)
    read_a = Read(0, MIX_BASE + MRRS_BYTES, 8, 7, 1, 0,
                  lambda offset: 2 if offset < MRRS_BYTES else 1500)
    read_b = narrow_read(1, 2, PROMPT)
    partner = Partner(tb, [idle, read_a, read_b], SLOT)
    for read in (idle, read_a, read_b):
        partner.add(read)
    latency = await idle_return(tb, channel, idle)

    issue(tb, read_a)
    await tb.cycles(60)
    issue(tb, read_b)
    reads = [read_a, read_b]
    await wait_all(reads)
    await tb.cycles(4)

    match_beats(tb, reads, channel, lambda read: {tl.AXI_OKAY})
    bound = check_pass(tb, read_b, latency, 4, "read B")
    second = read_a.last_sent_at
    tb.log.info("idle return %d cycles; from A's AR at %s: B complete %s, B last beat %s (bound "
                "%s), A's second TLP answered %s, A last beat %s", latency, read_a.ar_cycle,
                read_b.arrived - read_a.ar_cycle, read_b.done - read_a.ar_cycle,
                bound - read_a.ar_cycle, second - read_a.ar_cycle, read_a.done - read_a.ar_cycle)
    tb.scoreboard.checks += 2
    if read_b.done >= second:
        tb.scoreboard.error(f"read B returned at cycle {read_b.done}, not before A's second TLP "
                            f"was answered at {second}")
    if read_a.done <= second:
        tb.scoreboard.error(f"read A ended at {read_a.done}, before its second TLP was answered "
                            f"at {second}")
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# A four-TLP read among reads of other IDs
# =============================================================================

@cocotb.test()
async def split_read_pass_many(dut):
    """A 2 KiB read on ID 1 with three held TLPs, passed by reads of IDs 2 to 4, RREADY low 30 %.

    Read A of 2 KiB at a 2 KiB boundary is sent as four TLPs at the reset
    MRRS. The partner answers the first at once and holds the others for
    700 to 1,800 cycles each, in a random order. Twelve reads on IDs 2, 3
    and 4, of full and of 16-byte beats and on both VCs, are issued after A
    and answered within 60 cycles, and read C on ID 1 is issued among them
    and answered at once. RREADY is low on a random 30 % of the cycles.
    Every read carries the endpoint's data with OKAY in address order, and
    RDATA, RRESP, RLAST and RID stay stable while RVALID is high and RREADY
    low (AXI4). The reads of IDs 2 to 4 meet the pass bound of
    read_order_mix_ids_a (Interface Specification 12.6) and end before A's
    second TLP is answered. C keeps the AR order of ID 1 and ends after A.
    """
    tb = await start(dut, seed=2132, budget=60_000, vc1=True)
    rng = tb.rng
    tb.axi.read_if.r_channel.set_pause_generator(pause(0.3, tb.seed + 30))
    stability = RStability(tb)
    channel = RChannel(tb)

    held = rng.sample(range(700, 1800), 3)
    read_a = Read(0, MIX_BASE + 2 * 1024, 16, 7, 1, 0,
                  lambda offset: 2 if offset < MRRS_BYTES else held[offset // MRRS_BYTES - 1])
    others = []
    for index in range(1, 13):
        axi_id = 2 + (index - 1) % 3
        delay = rng.randint(*SHORT_DELAY)
        if rng.random() < 0.5:
            read = full_beat_read(rng, index, MIX_BASE, axi_id, pick_tc(rng, True), delay)
        else:
            read = narrow_read(index, axi_id, delay, pick_tc(rng, True),
                               offset=256 * rng.randrange(SLOT // 256))
        others.append(read)
    read_c = full_beat_read(rng, 13, MIX_BASE, 1, 0, PROMPT)
    reads = [read_a] + others + [read_c]
    partner = Partner(tb, reads, SLOT)
    for read in reads:
        partner.add(read)
    release = Release(tb, read_a)

    issue(tb, read_a)
    await tb.cycles(rng.randint(20, 60))
    for position, read in enumerate(others):
        issue(tb, read)
        if position == 5:
            issue(tb, read_c)
        await tb.cycles(rng.randint(0, 12))
    await wait_all(reads)
    await tb.cycles(4)

    match_beats(tb, reads, channel, lambda read: {tl.AXI_OKAY})
    stability.report()
    worst = check_waits(tb, reads, channel,
                        lambda read: read.arrived if read.axi_id != 1 else None, "complete")
    second = release.cycles.get(2)
    latest = max(read.done for read in others)
    tb.log.info("A's TLPs held %s; from A's AR at %d: other IDs done by %d, A's second TLP "
                "answered %s, A last beat %d, C last beat %d; worst idle past the allowance %d "
                "(read %s); RVALID held without RREADY %s", held, read_a.ar_cycle,
                latest - read_a.ar_cycle, second and second - read_a.ar_cycle,
                read_a.done - read_a.ar_cycle, read_c.done - read_a.ar_cycle, *worst,
                stability.stalled)
    tb.scoreboard.checks += 3
    if second is None or latest >= second:
        tb.scoreboard.error(f"reads of IDs 2 to 4 ended at cycle {latest}, not before A's second "
                            f"TLP was answered at {second}")
    if read_a.done <= read_a.last_sent_at:
        tb.scoreboard.error(f"read A ended at {read_a.done}, before its last TLP was answered at "
                            f"{read_a.last_sent_at}")
    if read_c.done <= read_a.done:
        tb.scoreboard.error(f"read C on ID 1 ended at {read_c.done}, not after A at {read_a.done}")
    if not sum(stability.stalled.values()):
        tb.scoreboard.error("RREADY was never low under an R beat")
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# The held TLP times out
# =============================================================================

@cocotb.test()
async def split_read_pass_timeout(dut):
    """CPL_TIMEOUT 2: A's second TLP is never answered, B and later reads pass, A ends in SLVERR.

    Read A of 1 KiB on ID 1 is sent as two TLPs. The partner answers the
    first at once and never the second. Read B of 16 beats on ID 2 follows
    60 cycles after A and is answered at once, and must meet the bound of
    split_read_pass_basic and end before A. Reads on IDs 2 and 3 follow
    every 200 to 400 cycles until A ends, each answered at once and held to
    the pass bound of read_order_mix_ids_a (Interface Specification 12.6).
    By Interface Specification 5.3 A's four beats carried by the first TLP
    get the endpoint's data with OKAY and its four other beats SLVERR.
    Interface Specification 5.5 gives the timed-out TLP its outcome within
    256 cycles of the tick at which it falls due, which with CPL_TIMEOUT 2
    comes at most 3,072 cycles after the TLP reaches the partner. From that
    cycle the R channel may be idle only within the allowance of
    read_order_mix_ids_a until A's last beat, and no SLVERR comes before
    1,024 cycles after the AR handshake.
    """
    ticks = 2
    tb = await start(dut, seed=2133, budget=40_000, ticks=ticks, vc1=False)
    rng = tb.rng
    channel = RChannel(tb)
    earliest, latest = tick_window(ticks)
    idle = narrow_read(2, 2, PROMPT)
    read_a = Read(0, MIX_BASE + MRRS_BYTES, 8, 7, 1, 0,
                  lambda offset: 2 if offset < MRRS_BYTES else None)
    read_b = narrow_read(1, 2, PROMPT)
    partner = Partner(tb, [idle, read_a, read_b], SLOT)
    for read in (idle, read_a, read_b):
        partner.add(read)
    latency = await idle_return(tb, channel, idle)

    issue(tb, read_a)
    await tb.cycles(60)
    issue(tb, read_b)
    later = []
    await tb.cycles(200)
    while not read_a.op.is_set() and len(later) < 32:
        index = 3 + len(later)
        read = full_beat_read(rng, index, MIX_BASE, 2 + len(later) % 2, 0, PROMPT)
        partner.add(read)
        later.append(read)
        issue(tb, read)
        await tb.cycles(rng.randint(200, 400))
    reads = [read_a, read_b] + later
    await wait_all(reads)
    await tb.cycles(4)

    def allowed(read):
        return {tl.AXI_OKAY, tl.AXI_SLVERR} if read is read_a else {tl.AXI_OKAY}
    match_beats(tb, reads, channel, allowed)
    beats_first = MRRS_BYTES // BEAT_BYTES
    want = [tl.AXI_OKAY] * beats_first + [tl.AXI_SLVERR] * (read_a.beats - beats_first)
    tb.scoreboard.checks += 1
    if read_a.responses != want:
        tb.scoreboard.error(f"read A responses {read_a.responses}, expected {want}")

    bound = check_pass(tb, read_b, latency, beats_first, "read B")
    tb.scoreboard.checks += 2
    if read_b.done >= read_a.done:
        tb.scoreboard.error(f"read B ended at {read_b.done}, not before A at {read_a.done}")
    if read_a.done < read_a.ar_cycle + earliest:
        tb.scoreboard.error(f"read A got SLVERR at {read_a.done}, before the earliest expiry at "
                            f"{read_a.ar_cycle + earliest}")

    def due(read):
        if read is not read_a:
            return None
        if read.tlps_seen != read.tlps:
            tb.scoreboard.error(f"read A: {read.tlps_seen} of {read.tlps} TLPs sent")
            return None
        return read.requested_at + latest + OUTCOME_AFTER_TICK
    late = check_waits(tb, reads, channel, due, "timed-out")
    passing = check_waits(tb, reads, channel,
                          lambda read: read.arrived if read in later else None, "complete")
    a_first = first_beat(channel, read_a)
    tb.log.info("idle return %d cycles; from A's AR at %d: A's first beat %s, B complete %d, "
                "B last beat %d (bound %d), A last beat %d (due by %d); %d later reads; worst "
                "idle past the allowance: timed-out %d, complete %d (read %s)", latency,
                read_a.ar_cycle, a_first and a_first - read_a.ar_cycle,
                read_b.arrived - read_a.ar_cycle, read_b.done - read_a.ar_cycle,
                bound - read_a.ar_cycle, read_a.done - read_a.ar_cycle,
                read_a.requested_at + latest + OUTCOME_AFTER_TICK - read_a.ar_cycle, len(later),
                late[0], *passing)
    tb.check_exactly_one_outcome()

    # A timed-out tag is never retired at the partner, so its reuse is legal here.
    tb.tags.errors = [text for text in tb.tags.errors if "while outstanding" not in text]
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()
