# =============================================================================
# test_read_order_mix.py : R order across IDs, held reads and their bounds
# =============================================================================

import bisect
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import CONTAINMENT_ERRORS_MAX_CYCLES
from frp_model.outcomes import tick_window
from test_tl_env import record
from test_vc_env import VC0_TCS, VC1_TCS, VcTb

# =============================================================================
# Bounds
# =============================================================================

OUTCOME_AFTER_TICK = 256
READ_BEATS_OWED_MAX = 448
PATH_CYCLES = 64
BURST_CYCLES = 8
CHUNK_CYCLES = 3

# =============================================================================
# Stimulus
# =============================================================================

EP_COMPLETER = 0x0100
BEAT_BYTES = 128
MRRS_BYTES = 512
SLOT = 0x1000
MIX_BASE = EP_BAR32
CONTAIN_SLOT = 0x100
AFTER_BASE = EP_BAR32 + 0x8_0000
CHUNKS = (64, 128, 256, 512)

SHORT_DELAY = (2, 60)
MEDIUM_DELAY = (100, 400)
LONG_DELAY = (1500, 3000)
PROMPT_DELAY = (2, 20)
TLP_JITTER = 8


@dataclass
class Read:
    """One AXI slave read and what the partner does with its TLPs."""

    index: int
    address: int
    beats: int
    size: int
    axi_id: int
    tc: int
    delay: object
    chunk: int = 64
    op: object = None
    ar_cycle: int = None
    tlps_seen: int = 0
    tlps_sent: int = 0
    completions: int = 0
    last_sent_at: int = None
    requested_at: int = None
    arrived: int = None
    done: int = None
    responses: list = field(default_factory=list)

    @property
    def length(self):
        return self.beats << self.size

    @property
    def tlps(self):
        """TLPs of the read, cut at MRRS-aligned addresses (Interface Specification 5.2)."""
        return (self.address + self.length - 1) // MRRS_BYTES - self.address // MRRS_BYTES + 1

    def beat_bytes(self, tb, beat):
        """Lane offset and expected bytes of one R beat."""
        width = 1 << self.size
        address = self.address + beat * width
        return address % BEAT_BYTES, tb.endpoint_bytes(address, width)


# =============================================================================
# Partner answers
# =============================================================================

class Partner:
    """Keeps the partner's memory reads and answers each read after its delay.

    A read with delay None is never answered. A delay can also be a
    function of the offset of a TLP in its read. The TLPs of one read are
    answered within a few cycles of each other, in random order, so
    completions of different tags leave out of request order.
    """

    def __init__(self, tb, reads, slot):
        self.tb = tb
        self.reads = reads
        self.slot = slot
        self.base = reads[0].address - reads[0].address % slot if reads else MIX_BASE
        self.by_slot = {}
        self.due = []
        self.owner = {}
        self.waiting = {}
        self.enabled = True
        tb.request_filter = self._take
        tb.partner.on_tlp_sent = self._sent
        cocotb.start_soon(self._run())

    def add(self, read):
        self.by_slot[(read.address - self.base) // self.slot] = read

    def _take(self, raw, head):
        if not head.is_mem or head.has_data:
            return False
        first = tlpmod.requested_bytes(head)[0]
        read = self.by_slot.get((first - self.base) // self.slot)
        if read is None:
            self.tb.scoreboard.error(f"read TLP at {first:#x} matches no AXI read")
            return True
        read.tlps_seen += 1
        read.requested_at = self.tb.cycle
        delay = read.delay(first - read.address) if callable(read.delay) else read.delay
        if delay is not None and self.enabled:
            jitter = 0 if callable(read.delay) else self.tb.rng.randint(0, TLP_JITTER)
            self.due.append((self.tb.cycle + delay + jitter, read, head))
        return True

    async def _run(self):
        tb = self.tb
        while True:
            await RisingEdge(tb.dut.clk_i)
            if not self.enabled:
                self.due.clear()
                continue
            ready = [entry for entry in self.due if entry[0] <= tb.cycle]
            for entry in ready:
                self.due.remove(entry)
                _, read, head = entry
                completions = tl.completions_for_read(head, tb.endpoint_bytes, EP_COMPLETER,
                                                      chunk=read.chunk)
                self.owner[head.tag] = read
                self.waiting[head.tag] = len(completions)
                for raw in completions:
                    tb.partner.send_tlp(raw)

    def _sent(self, raw):
        head = tlpmod.decode(raw)
        if not head.is_cpl or head.tag not in self.owner:
            return
        read = self.owner[head.tag]
        read.completions += 1
        self.waiting[head.tag] -= 1
        if self.waiting[head.tag]:
            return
        del self.owner[head.tag]
        del self.waiting[head.tag]
        read.tlps_sent += 1
        read.last_sent_at = self.tb.cycle
        if read.tlps_sent == read.tlps:
            read.arrived = self.tb.cycle

    def stop(self):
        """No further answers. Completions still queued at the partner go with the link."""
        self.enabled = False
        self.due.clear()


# =============================================================================
# R channel monitor
# =============================================================================

class RChannel:
    """Every R beat and every cycle without one, with s_axi_rready held high."""

    def __init__(self, tb):
        self.tb = tb
        self.beats = []
        self.idle = []
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        dut = tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if tb.in_reset:
                continue
            if not int(dut.s_axi_rvalid.value):
                self.idle.append(tb.cycle)
                continue
            if not int(dut.s_axi_rready.value):
                continue
            self.beats.append((tb.cycle, int(dut.s_axi_rid.value), int(dut.s_axi_rdata.value),
                               int(dut.s_axi_rresp.value), int(dut.s_axi_rlast.value)))

    def idle_between(self, first, last):
        """Cycles without an R beat in (first, last]."""
        return bisect.bisect_right(self.idle, last) - bisect.bisect_right(self.idle, first)


def match_beats(tb, reads, channel, allowed):
    """Split the R beats into bursts by ID in AR order and check each beat.

    allowed(read) gives the responses a read may get. Every beat of an OKAY
    read carries the endpoint's bytes. Beats of different IDs may
    interleave, because AXI4 allows it for reads and the Interface
    Specification does not forbid it.
    """
    board = tb.scoreboard
    by_address = {read.address: read for read in reads}
    queues = {}
    for cycle, address, axi_id in tb.s_ar:
        read = by_address.get(address)
        if read is None or read.ar_cycle is not None:
            continue
        if read.axi_id != axi_id:
            board.error(f"AR at {address:#x} on ID {axi_id}, issued on ID {read.axi_id}")
        read.ar_cycle = cycle
        queues.setdefault(axi_id, []).append(read)

    for cycle, axi_id, data, resp, last in channel.beats:
        queue = queues.get(axi_id)
        if not queue:
            board.error(f"R beat on ID {axi_id} at cycle {cycle} with no read owed")
            continue
        read = queue[0]
        beat = len(read.responses)
        read.responses.append(resp)
        board.checks += 1
        if resp not in allowed(read):
            board.error(f"read {read.index} at {read.address:#x} on ID {axi_id}: beat {beat} "
                        f"response {resp}, allowed {sorted(allowed(read))}")
        elif resp == tl.AXI_OKAY:
            lane, want = read.beat_bytes(tb, beat)
            got = data.to_bytes(BEAT_BYTES, "little")[lane:lane + len(want)]
            if got != want:
                board.error(f"read {read.index} at {read.address:#x} on ID {axi_id}: "
                            f"beat {beat} data differs")
        final = beat == read.beats - 1
        if bool(last) != final:
            board.error(f"read {read.index} on ID {axi_id}: RLAST {last} on beat {beat} "
                        f"of {read.beats}")
        if final:
            read.done = cycle
            queue.pop(0)
    for read in reads:
        if read.done is None:
            board.error(f"read {read.index} at {read.address:#x} on ID {read.axi_id} "
                        f"has {len(read.responses)} of {read.beats} R beats")
    return queues


def same_id_before(reads):
    """The read of the same ID accepted just before each read, or None."""
    last = {}
    before = {}
    for read in sorted(reads, key=lambda item: item.ar_cycle):
        before[read.index] = last.get(read.axi_id)
        last[read.axi_id] = read
    return before


def check_waits(tb, reads, channel, ready_at, what):
    """Each read returns within the pass bound of its ready cycle.

    ready_at(read) is the cycle from which nothing but the R side stands
    between the read and its response, or None to skip the read. The
    cycles without an R beat from then to the read's last beat may not
    exceed the allowance for the work the R side may do in between.
    """
    board = tb.scoreboard
    before = same_id_before(reads)
    worst = None
    for read in reads:
        start = ready_at(read)
        if start is None or read.done is None:
            continue
        previous = before[read.index]
        if previous is not None and previous.done is not None:
            start = max(start, previous.done)
        idle = channel.idle_between(start, read.done) if read.done > start else 0
        allowance = PATH_CYCLES + sum(
            BURST_CYCLES + CHUNK_CYCLES * other.completions for other in reads
            if other.done is not None and start < other.done <= read.done)
        allowance += sum(
            other.tlps for other in reads
            if other is not read and other.ar_cycle is not None and other.ar_cycle < read.done
            and (other.arrived is None or other.arrived > start)
            and (other.done is None or other.done > start))
        board.checks += 1
        if worst is None or idle - allowance > worst[0]:
            worst = (idle - allowance, read.index)
        if idle > allowance:
            older = [other.index for other in reads
                     if other.axi_id != read.axi_id and other.ar_cycle is not None
                     and other.ar_cycle < read.ar_cycle
                     and (other.arrived is None or other.arrived > start)]
            board.error(f"{what} read {read.index} on ID {read.axi_id}: ready at {start}, last "
                        f"R beat at {read.done}, R idle in {idle} cycles against {allowance} "
                        f"allowed; older incomplete reads of other IDs {older[:6]}")
    if worst is None:
        board.error(f"no {what} read to measure")
        return (0, None)
    return worst


# =============================================================================
# Set-up
# =============================================================================

async def start(dut, seed, budget, ticks=None, vc1=True):
    tb = VcTb(dut, seed=seed, budget=budget, slave_backpressure=False, axi_backpressure=False)
    await tb.reset()
    if ticks is not None:
        await tb.write_reg(tl.REG_CPL_TIMEOUT, ticks)
    await tb.bring_up()
    if vc1:
        await tb.vc1_on()
    tb.fill_endpoint(seed % 97)
    return tb


def pick_tc(rng, vc1):
    if vc1 and rng.random() < 0.5:
        return rng.choice(VC1_TCS)
    return rng.choice(VC0_TCS)


def full_beat_read(rng, index, base, axi_id, tc, delay):
    """A read of 1 to 8 full beats at a 128-byte aligned place in its slot."""
    beats = rng.randint(1, 8)
    offset = BEAT_BYTES * rng.randrange(SLOT // BEAT_BYTES - beats + 1)
    return Read(index, base + SLOT * index + offset, beats, 7, axi_id, tc, delay,
                chunk=rng.choice(CHUNKS))


def issue(tb, read):
    read.op = tb.axi.init_read(read.address, read.length, arid=read.axi_id, size=read.size,
                               user=read.tc)


async def wait_all(reads):
    for read in reads:
        await read.op.wait()


# =============================================================================
# Complete reads pass held reads of other IDs
# =============================================================================

async def mixed_order(dut, seed, reads_count, ids):
    tb = await start(dut, seed, budget=120_000)
    rng = tb.rng
    channel = RChannel(tb)
    reads = []
    for index in range(reads_count):
        kind = rng.choices(("short", "medium", "long"), (6, 2, 2))[0]
        delay = rng.randint(*{"short": SHORT_DELAY, "medium": MEDIUM_DELAY, "long": LONG_DELAY}[kind])
        reads.append(full_beat_read(rng, index, MIX_BASE, rng.randrange(ids), pick_tc(rng, True),
                                    delay))
    partner = Partner(tb, reads, SLOT)
    for read in reads:
        partner.add(read)

    for read in reads:
        issue(tb, read)
        await tb.cycles(rng.randint(0, 12))
    await wait_all(reads)
    await tb.cycles(4)

    match_beats(tb, reads, channel, lambda read: {tl.AXI_OKAY})
    worst = check_waits(tb, reads, channel, lambda read: read.arrived, "complete")
    tb.log.info("%d reads on %d IDs, %d on VC1, worst idle past the allowance %d (read %s)",
                reads_count, ids, sum(read.tc in VC1_TCS for read in reads), *worst)
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def read_order_mix_ids_a(dut):
    """Reads on 16 IDs and both VCs, answered after random delays: data, ID order and the pass bound.

    R beats of one ID come in AR order (AXI4, IHI 0022) with the endpoint's
    data and OKAY (Interface Specification 5.3). Interface Specification
    12.6 lets a read whose data is complete return while an older read of
    another ID waits, and gives no figure, so the bound is built from what
    may stand between the read and its response. From the cycle its last
    completion leaves the partner, or the last R beat of the read before it
    on its ID if that is later, the R channel may be idle for at most 64
    cycles of receive and ring path, plus 8 cycles and 3 per completion for
    each burst that ends in between (the walker fetches two chunk records
    and serves a held burst a few cycles late), plus one cycle per TLP of
    each read still incomplete then (the move of a held head to the back of
    its list). A read held until an older read of another ID is answered
    waits 1,500 to 3,000 cycles and exceeds it.
    """
    await mixed_order(dut, seed=2101, reads_count=160, ids=16)


@cocotb.test()
async def read_order_mix_ids_b(dut):
    """Reads on 2 IDs and both VCs with random delays: data, ID order and the pass bound of 12.6.

    The checks and the bound are those of read_order_mix_ids_a.
    """
    await mixed_order(dut, seed=2102, reads_count=120, ids=2)


@cocotb.test()
async def read_order_mix_ids_c(dut):
    """Reads on 5 IDs and both VCs with random delays: data, ID order and the pass bound of 12.6.

    The checks and the bound are those of read_order_mix_ids_a.
    """
    await mixed_order(dut, seed=2103, reads_count=160, ids=5)


@cocotb.test()
async def read_order_split_head_waits(dut):
    """A complete read of ID 2 returns while an older read of ID 1 waits for its second TLP.

    Read A on ID 1 is 1 KiB at a 512-byte boundary, so it is sent as two
    TLPs (Interface Specification 5.2). The partner answers the first at
    once and the second 1,500 cycles later. Read B on ID 2 follows 20 cycles
    after A and is answered at once. By Interface Specification 12.6 B
    returns while A waits, so its last R beat comes before A's second TLP is
    answered, and within the pass bound of read_order_mix_ids_a. Both carry
    the endpoint's data with OKAY.
    """
    tb = await start(dut, seed=2105, budget=40_000, vc1=False)
    channel = RChannel(tb)
    read_a = Read(0, MIX_BASE + 0x200, 8, 7, 1, 0,
                  lambda offset: 2 if offset < MRRS_BYTES else 1500)
    read_b = Read(1, MIX_BASE + SLOT, 2, 7, 2, 0, 4)
    reads = [read_a, read_b]
    partner = Partner(tb, reads, SLOT)
    for read in reads:
        partner.add(read)
    issue(tb, read_a)
    await tb.cycles(20)
    issue(tb, read_b)
    await wait_all(reads)
    await tb.cycles(4)

    match_beats(tb, reads, channel, lambda read: {tl.AXI_OKAY})
    check_waits(tb, reads, channel, lambda read: read.arrived if read is read_b else None,
                "complete")
    second = read_a.last_sent_at
    tb.log.info("A's second TLP answered at %s, last R beats A %s, B %s", second, read_a.done,
                read_b.done)
    tb.scoreboard.checks += 1
    if read_b.done is None or second is None or read_b.done >= second:
        tb.scoreboard.error(f"read B on ID 2 returned at cycle {read_b.done}, not before A's "
                            f"second TLP was answered at {second}")
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Timeouts among answered reads
# =============================================================================

async def timeouts_mixed(dut, seed, reads_count, ids, ticks=2):
    tb = await start(dut, seed, budget=150_000, ticks=ticks)
    rng = tb.rng
    channel = RChannel(tb)
    earliest, latest = tick_window(ticks)
    reads = []
    for index in range(reads_count):
        never = rng.random() < 0.25
        delay = None if never else rng.randint(*PROMPT_DELAY)
        reads.append(full_beat_read(rng, index, MIX_BASE, rng.randrange(ids), pick_tc(rng, True),
                                    delay))
    partner = Partner(tb, reads, SLOT)
    for read in reads:
        partner.add(read)

    for read in reads:
        issue(tb, read)
        await tb.cycles(rng.randint(0, 24))
    await wait_all(reads)
    await tb.cycles(4)

    def allowed(read):
        return {tl.AXI_SLVERR} if read.delay is None else {tl.AXI_OKAY}
    match_beats(tb, reads, channel, allowed)

    # no timeout before the earliest expiry counted from the AR handshake
    for read in reads:
        if read.delay is None and read.done is not None and read.done < read.ar_cycle + earliest:
            tb.scoreboard.error(f"read {read.index} got SLVERR at {read.done}, before the earliest "
                                f"expiry at {read.ar_cycle + earliest}")
        tb.scoreboard.checks += 1

    def due(read):
        # the timer cannot start after the read's last TLP reached the partner
        if read.delay is not None:
            return None
        if read.tlps_seen != read.tlps:
            tb.scoreboard.error(f"read {read.index}: {read.tlps_seen} of {read.tlps} TLPs sent")
            return None
        return read.requested_at + latest + OUTCOME_AFTER_TICK

    late = check_waits(tb, reads, channel, due, "timed-out")
    passing = check_waits(tb, reads, channel, lambda read: read.arrived, "complete")
    tb.log.info("%d reads on %d IDs, %d never answered, worst past the allowance: timed-out %d "
                "(read %s), complete %d (read %s)", reads_count, ids,
                sum(read.delay is None for read in reads), *late, *passing)
    tb.check_exactly_one_outcome()

    # A timed-out tag is never retired at the partner, so its reuse is legal here.
    tb.tags.errors = [text for text in tb.tags.errors if "while outstanding" not in text]
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def read_order_timeouts_a(dut):
    """CPL_TIMEOUT 2: never-answered reads on 6 IDs among prompt ones, SLVERR within the bound of 5.5.

    Interface Specification 5.5 gives a timed-out request its outcome within
    256 cycles of the tick at which it falls due, and with CPL_TIMEOUT 2 that
    tick comes at most 3,072 cycles after the request leaves (the tick
    counter runs free). From that cycle, counted from the read's last TLP at
    the partner, or from the last R beat of the read before it on its ID if
    that is later, the R channel may be idle only within the allowance of
    read_order_mix_ids_a. No SLVERR comes before 1,024 cycles after the AR
    handshake. The reads answered at once get their data and OKAY, keep the
    AR order of their ID (AXI4) and meet the pass bound of 12.6.
    """
    await timeouts_mixed(dut, seed=2111, reads_count=90, ids=6)


@cocotb.test()
async def read_order_timeouts_b(dut):
    """CPL_TIMEOUT 2: never-answered reads on 12 IDs among prompt ones, SLVERR within the bound of 5.5.

    The checks are those of read_order_timeouts_a.
    """
    await timeouts_mixed(dut, seed=2112, reads_count=120, ids=12)


# =============================================================================
# Containment with 256 reads in flight
# =============================================================================

NARROW_BEATS = (1, 1, 2, 1, 4, 1, 1, 3)
VC0_ENTRIES_MAX = 256 - 32
VC0_BEATS_MAX = READ_BEATS_OWED_MAX - 64
VC0_RING_BYTES = 32 * 1024
VC1_RING_BYTES = 8 * 1024


def containment_reads(rng, ids):
    """256 reads of 32-byte beats owing 448 R beats, VCs drawn within the default VC1 shares.

    The first read of every ID is never answered, so every later read of
    that ID stays in flight behind it whatever its own completions do.
    """
    while True:
        beats = []
        for _ in range(256 // len(NARROW_BEATS)):
            group = list(NARROW_BEATS)
            rng.shuffle(group)
            beats.extend(group)
        on_vc1 = [rng.random() < 0.4 for _ in beats]
        vc0 = [count for count, flag in zip(beats, on_vc1) if not flag]
        vc1 = [count for count, flag in zip(beats, on_vc1) if flag]
        if (len(vc0) < VC0_ENTRIES_MAX and sum(vc0) <= VC0_BEATS_MAX
                and 32 * sum(vc0) <= VC0_RING_BYTES and 32 * sum(vc1) <= VC1_RING_BYTES):
            break
    reads = []
    first_seen = set()
    for index, (count, flag) in enumerate(zip(beats, on_vc1)):
        axi_id = rng.randrange(ids)
        tc = rng.choice(VC1_TCS) if flag else rng.choice(VC0_TCS)
        if axi_id not in first_seen:
            first_seen.add(axi_id)
            delay = None
        else:
            delay = rng.choice((None, rng.randint(2, 300)))
        reads.append(Read(index, EP_BAR32 + CONTAIN_SLOT * index, count, 5, axi_id, tc, delay))
    return reads


async def containment_mixed_ids(dut, seed, ids):
    tb = await start(dut, seed, budget=300_000)
    rng = tb.rng
    channel = RChannel(tb)
    tb.partner.flush_on_link_down = True
    reads = containment_reads(rng, ids)
    partner = Partner(tb, reads, CONTAIN_SLOT)
    for read in reads:
        partner.add(read)

    for read in reads:
        issue(tb, read)
    await tb.wait_for(lambda: len(tb.s_ar) >= 256, 20_000, "256 reads taken")
    await tb.cycles(rng.randint(0, 400))
    answered = len(tb.s_r_last)
    dropped = tb.cycle
    tb.lphy.drop_link(2000)
    await tb.wait_for(lambda: (tb.lphy.last_fall or 0) >= dropped, 10, "LinkUp low")
    fall = tb.lphy.last_fall
    partner.stop()
    await wait_all(reads)
    await tb.cycles(2)

    # SLVERR for every read not complete at the loss, the data or SLVERR otherwise
    def allowed(read):
        if read.arrived is not None and read.arrived < fall:
            return {tl.AXI_OKAY, tl.AXI_SLVERR}
        return {tl.AXI_SLVERR}
    match_beats(tb, reads, channel, allowed)
    last = max(read.done for read in reads if read.done is not None)
    complete = sum(read.arrived is not None and read.arrived < fall for read in reads)
    line = record(tb, f"containment_error_cycles_mixed_ids_{seed}", last - fall, "cycles",
                  f"<= {CONTAINMENT_ERRORS_MAX_CYCLES}; {sum(read.tc in VC1_TCS for read in reads)} "
                  f"of 256 reads on VC1, {complete} complete and held at the loss")
    tb.scoreboard.checks += 1
    if answered:
        tb.scoreboard.error(f"{answered} reads answered before the LinkUp loss, none may be")
    if last - fall > CONTAINMENT_ERRORS_MAX_CYCLES:
        tb.scoreboard.error(f"containment: {line}")
    tb.check_exactly_one_outcome()

    # the link comes back and carries checked reads and writes
    tb.partner.flush_on_link_down = False
    after = []
    after_partner = Partner(tb, after, SLOT)
    after_partner.base = AFTER_BASE
    await tb.bring_up(limit=60_000)
    await tb.wait_vc1_negotiated()
    for index in range(48):
        read = full_beat_read(rng, index, AFTER_BASE, rng.randrange(ids), pick_tc(rng, True),
                              rng.randint(*SHORT_DELAY))
        after.append(read)
        after_partner.add(read)
    for index, read in enumerate(after):
        issue(tb, read)
        if index % 4 == 0:
            tc = pick_tc(rng, True)
            data = bytes(rng.getrandbits(8) for _ in range(256))
            tb.axi_write(AFTER_BASE + 0x4_0000 + 0x100 * index, data, tc=tc, awid=index % ids)
        await tb.cycles(rng.randint(0, 8))
    await wait_all(after)
    await tb.axi.write_if.wait()
    await tb.cycles(4)
    channel.beats = [beat for beat in channel.beats if beat[0] > last]
    match_beats(tb, after, channel, lambda read: {tl.AXI_OKAY})
    tb.request_filter = None
    await tb.quiesce()
    tb.check_exactly_one_outcome()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def read_order_containment_a(dut):
    """256 reads on 16 IDs and both VCs in flight, some complete behind their ID, LinkUp lost.

    Every read accepted before the loss gets its response within 512 cycles
    of it (Interface Specification 9 and 5.4, 448 R beats owed), exactly
    once, in the AR order of its ID (AXI4). A read that was not complete at
    the loss gets SLVERR. A read whose completions had all left the partner
    before it may get SLVERR or its data, because containment answers the
    outstanding reads and the specification leaves open whether a read
    with its data but no response yet is one of them. The link then comes
    back and carries reads on both VCs, checked against the endpoint's
    data, and writes checked at the partner.
    """
    await containment_mixed_ids(dut, seed=2121, ids=16)


@cocotb.test()
async def read_order_containment_b(dut):
    """256 reads on 7 IDs and both VCs in flight, LinkUp lost at another cycle: the checks of _a."""
    await containment_mixed_ids(dut, seed=2122, ids=7)
