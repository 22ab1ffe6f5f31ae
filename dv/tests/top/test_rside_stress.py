# =============================================================================
# test_rside_stress.py : randomized stress of the AXI slave R channel
# =============================================================================

import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import CONTAINMENT_ERRORS_MAX_CYCLES
from frp_model.outcomes import completion_response, tick_window
from test_rdata_error_stable import RStability
from test_read_order_mix import RChannel, check_waits, start
from test_tl_env import pause
from test_vc_env import VC0_TCS, VC1_TCS

# =============================================================================
# Bounds and stimulus
# =============================================================================

SEED_VARIABLE = "FRP_RSIDE_SEED"
OUTCOME_AFTER_TICK = 256
PATH_CYCLES = 64
CONTAIN = 2

EP_COMPLETER = 0x0100
BEAT_BYTES = 128
PAGE = 0x1000
REGION = 1 << 20
BLOCK_SHIFT = 6
OUTSIDE = 0x0000_4000_0000_0000
CHUNKS = (64, 128, 256, 512)
SIZES = (7, 7, 7, 5, 2)
MAX_BEATS = {7: 32, 5: 64, 2: 16}

DELAYS = {"short": (0, 60), "medium": (100, 600), "long": (1200, 2000)}
TLP_JITTER = 8


def run_seed(default):
    """The fixed seed of a test, or the one given in FRP_RSIDE_SEED for a probe run."""
    text = os.environ.get(SEED_VARIABLE)
    return int(text, 0) if text else default


class Space:
    """Endpoint address ranges handed out to reads, each read its own 64-byte blocks."""

    def __init__(self, rng):
        self.rng = rng
        self.next = {EP_BAR32: EP_BAR32, EP_BAR64: EP_BAR64}

    def take(self, span, width, cross):
        base = self.rng.choice(list(self.next))
        start = (self.next[base] + width - 1) & ~(width - 1)
        if cross:
            # a burst over the next 4 KiB boundary that leaves room before it
            boundary = (start + span - width) // PAGE * PAGE + PAGE
            if not boundary % 0x1_0000:
                boundary += PAGE
            start = boundary - span + width * self.rng.randrange(1, span // width)
        elif start // PAGE != (start + span - 1) // PAGE:
            start = (start // PAGE + 1) * PAGE
        end = start + span
        if end > base + REGION:
            raise RuntimeError("endpoint space used up: fewer or shorter reads needed")
        self.next[base] = (end + 63) & ~63
        return start


@dataclass
class Profile:
    """What the partner does with the TLPs of one test."""

    actions: dict
    delays: dict
    outside: float
    hold_first: bool = False
    small: float = 0.0


@dataclass
class Read:
    """One AXI slave read, its TLPs at the partner and its R beats."""

    index: int
    address: int
    beats: int
    size: int
    axi_id: int
    tc: int
    outside: bool = False
    hold: bool = False
    profile: Profile = None
    mrrs: int = 512
    ar_cycle: int = None
    tlps: int = 0
    seen: dict = field(default_factory=dict)
    actions: dict = field(default_factory=dict)
    answered: dict = field(default_factory=dict)
    completions: int = 0
    arrived: int = None
    done: int = None
    responses: list = field(default_factory=list)

    @property
    def width(self):
        return 1 << self.size

    @property
    def end(self):
        return (self.address & ~(self.width - 1)) + self.beats * self.width

    def cuts(self):
        """First byte of each TLP, cut at MRRS-aligned addresses (Interface Specification 5.2)."""
        firsts = [self.address]
        boundary = (self.address // self.mrrs + 1) * self.mrrs
        while boundary < self.end:
            firsts.append(boundary)
            boundary += self.mrrs
        return firsts

    def tlp_of(self, address):
        return (address // self.mrrs) - (self.address // self.mrrs)

    def beat_span(self, beat):
        aligned = self.address & ~(self.width - 1)
        first = self.address if beat == 0 else aligned + beat * self.width
        return first, aligned + (beat + 1) * self.width


# =============================================================================
# Partner answers
# =============================================================================

class Partner:
    """Answers each read TLP by the action drawn for it.

    An action is drawn per TLP from the seed, the read and the TLP's place
    in it, so it does not depend on the order in which the TLPs arrive.
    "ok" sends the endpoint's data in completions cut at a chunk boundary,
    "ur" and "ca" one completion without data with that status, and
    "never" nothing.
    """

    def __init__(self, tb, seed):
        self.tb = tb
        self.seed = seed
        self.by_block = {}
        self.due = []
        self.owner = {}
        self.waiting = {}
        self.pending = {}
        self.enabled = True
        tb.request_filter = self._take
        tb.partner.on_tlp_sent = self._sent
        cocotb.start_soon(self._run())

    def add(self, read):
        read.tlps = len(read.cuts())
        for tlp in range(read.tlps):
            rng = random.Random(f"{self.seed}/{read.index}/{tlp}")
            profile = read.profile
            names = list(profile.actions)
            action = "never" if read.hold else rng.choices(names, [profile.actions[name]
                                                                   for name in names])[0]
            kind = rng.choices(list(profile.delays), list(profile.delays.values()))[0]
            read.actions[tlp] = (action, rng.randint(*DELAYS[kind]), rng.choice(CHUNKS))
        for block in range(read.address >> BLOCK_SHIFT, ((read.end - 1) >> BLOCK_SHIFT) + 1):
            self.by_block[block] = read

    def answer_all(self, read):
        """Answer every TLP of a read not yet sent, for reads that wait through containment."""
        read.hold = False
        for tlp, (action, delay, chunk) in read.actions.items():
            if action == "never":
                read.actions[tlp] = ("ok", delay, chunk)

    def _take(self, raw, head):
        if not head.is_mem or head.has_data:
            return False
        wanted = tlpmod.requested_bytes(head)
        read = self.by_block.get(wanted[0] >> BLOCK_SHIFT)
        if read is None or not read.address <= wanted[0] < read.end:
            self.tb.scoreboard.error(f"read TLP at {wanted[0]:#x} matches no AXI read")
            return True
        tlp = read.tlp_of(wanted[0])
        cuts = read.cuts()
        if tlp >= len(cuts) or cuts[tlp] != wanted[0] or wanted[-1] >= min(
                read.end, cuts[tlp + 1] if tlp + 1 < len(cuts) else read.end):
            self.tb.scoreboard.error(f"read {read.index}: TLP {wanted[0]:#x} to {wanted[-1]:#x} "
                                     f"does not match the MRRS cuts {[hex(c) for c in cuts]}")
            return True
        if tlp in read.seen:
            self.tb.scoreboard.error(f"read {read.index}: TLP {tlp} at {wanted[0]:#x} sent twice")
        read.seen[tlp] = self.tb.cycle
        action, delay, _ = read.actions[tlp]
        self.pending[head.tag] = (read, tlp, head)
        if action != "never" and self.enabled:
            jitter = self.tb.rng.randint(0, TLP_JITTER)
            self.due.append((self.tb.cycle + delay + jitter, read, tlp, head))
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
                self.answer(*entry[1:])

    def answer(self, read, tlp, head):
        tb = self.tb
        action, _, chunk = read.actions[tlp]
        self.pending.pop(head.tag, None)
        if action == "ok":
            completions = tl.completions_for_read(head, tb.endpoint_bytes, EP_COMPLETER,
                                                  chunk=chunk)
        else:
            status = tlpmod.CPL_UR if action == "ur" else tlpmod.CPL_CA
            wanted = tlpmod.requested_bytes(head)
            completions = [tl.completion(EP_COMPLETER, status, len(wanted) % 4096,
                                         head.requester_id, head.tag, wanted[0] & 0x7F,
                                         tc=head.tc)]
            tb.tags.retired(head.tag)
        self.owner[head.tag] = (read, tlp)
        self.waiting[head.tag] = len(completions)
        for raw in completions:
            tb.partner.send_tlp(raw)

    def _sent(self, raw):
        head = tlpmod.decode(raw)
        if not head.is_cpl or head.tag not in self.owner:
            return
        read, tlp = self.owner[head.tag]
        read.completions += 1
        self.waiting[head.tag] -= 1
        if self.waiting[head.tag]:
            return
        del self.owner[head.tag]
        del self.waiting[head.tag]
        read.answered[tlp] = self.tb.cycle
        if len(read.answered) == read.tlps:
            read.arrived = self.tb.cycle

    def malformed(self):
        """Answer one waiting TLP of at least two DWs with a Byte Count 4 short.

        The completion breaks the completion rules (Interface Specification
        5.5), which is a Malformed TLP, fatal by default, so it starts
        containment. Returns the read, or None when no TLP waits.
        """
        for tag, (read, tlp, head) in sorted(self.pending.items()):
            wanted = tlpmod.requested_bytes(head)
            if len(wanted) < 8:
                continue
            first = wanted[0] & ~3
            data = self.tb.endpoint_bytes(first, ((wanted[-1] + 4) & ~3) - first)
            self.pending.pop(tag)
            self.tb.partner.send_tlp(tl.completion(EP_COMPLETER, tlpmod.CPL_SC, len(wanted) - 4,
                                                   head.requester_id, tag, wanted[0] & 0x7F,
                                                   data, tc=head.tc))
            return read
        return None

    def stop(self):
        self.enabled = False
        self.due.clear()


# =============================================================================
# AXI reads past the manager
# =============================================================================

class Reads:
    """Single read bursts on the AXI slave, one per AR, 4 KiB crossings included.

    The manager splits its own reads at 4 KiB, so the bursts go straight
    to its AR channel and their R beats are taken from its response path.
    The beats themselves are checked from the pins.
    """

    def __init__(self, tb, partner):
        self.tb = tb
        self.partner = partner
        self.read_if = tb.axi.read_if
        self.issued = []

        def take(tag, resp):
            if int(resp.rlast):
                self.read_if.active_id[tag] -= 1
        self.read_if.tag_context_manager.put_resp = take

    async def issue(self, read):
        ar = self.read_if.ar_channel._transaction_obj()
        ar.arid = read.axi_id
        ar.araddr = read.address
        ar.arlen = read.beats - 1
        ar.arsize = read.size
        ar.arburst = 1
        ar.arlock = 0
        ar.arcache = 0b0011
        ar.arprot = 0b010
        ar.aruser = read.tc
        if not read.outside:
            read.mrrs = self.tb.cfg.mrrs
            self.partner.add(read)
        self.read_if.active_id[read.axi_id] += 1
        self.issued.append(read)
        await self.read_if.ar_channel.send(ar)

    def hold_ar(self, held):
        self.read_if.ar_channel.pause = held

    def all_answered(self):
        return len(self.tb.s_ar) == len(self.issued) and len(self.tb.s_r_last) == len(self.issued)


def make_read(rng, index, space, axi_id, vc1, profile, hold=False):
    tc = rng.choice(VC1_TCS) if vc1 and rng.random() < 0.5 else rng.choice(VC0_TCS)
    if rng.random() < profile.outside:
        return Read(index, OUTSIDE + 0x1_0000 * index, rng.randint(1, 16), 7, axi_id, tc,
                    outside=True, profile=profile)
    if rng.random() < profile.small:
        size, beats = 5, rng.randint(1, 4)
    else:
        size = rng.choice(SIZES)
        beats = rng.randint(1, MAX_BEATS[size])
    width = 1 << size
    span = beats * width
    start = space.take(span, width, rng.random() < 0.1 and beats > 1)
    misalign = rng.randrange(0, width, 4) if rng.random() < 0.3 and size > 2 else 0
    return Read(index, start + misalign, beats, size, axi_id, tc, hold=hold, profile=profile)


# =============================================================================
# Checks
# =============================================================================

def normal_responses(read, tlp, ticks, earliest):
    """Responses a beat of a TLP may get with the link up (Interface Specification 5.3).

    A beat of a TLP answered after the earliest timeout of its read may
    also get SLVERR. The specification gives the response of each outcome
    but not whether one failed TLP of a split read fails the beats of the
    others, so a beat may also get the error response of another TLP of
    its read.
    """
    if read.outside:
        return {tl.AXI_DECERR}
    errors = set()
    for other in range(read.tlps):
        action = read.actions[other][0]
        if action == "ur":
            errors.add(completion_response(tlpmod.CPL_UR, "mem_read", False)[0])
        elif action == "ca":
            errors.add(completion_response(tlpmod.CPL_CA, "mem_read", False)[0])
        if action == "never" or late(read, other, ticks, earliest):
            errors.add(tl.AXI_SLVERR)
    if read.actions[tlp][0] == "ok":
        return errors | {tl.AXI_OKAY}
    return errors


def late(read, tlp, ticks, earliest):
    """The TLP's answer may meet its read's completion timeout."""
    answered = read.answered.get(tlp)
    if not ticks or read.actions[tlp][0] == "never":
        return False
    return answered is None or answered + PATH_CYCLES > read.ar_cycle + earliest


def match_beats(tb, reads, channel, allowed):
    """Split the R beats by ID in AR order and check count, RLAST, response and data.

    allowed(read, tlp, cycle) gives the responses a beat may get.
    """
    board = tb.scoreboard
    queues = {}
    ar_cycles = {}
    for cycle, address, axi_id in tb.s_ar:
        ar_cycles.setdefault((address, axi_id), cycle)
    for read in reads:
        read.ar_cycle = ar_cycles.get((read.address, read.axi_id))
        if read.ar_cycle is None:
            board.error(f"read {read.index} at {read.address:#x} on ID {read.axi_id}: no AR")
            continue
        queues.setdefault(read.axi_id, []).append(read)
    for queue in queues.values():
        queue.sort(key=lambda item: item.ar_cycle)

    for cycle, axi_id, data, resp, last in channel.beats:
        queue = queues.get(axi_id)
        if not queue:
            board.error(f"R beat on ID {axi_id} at cycle {cycle} with no read owed")
            continue
        read = queue[0]
        beat = len(read.responses)
        read.responses.append(resp)
        first, end = read.beat_span(beat)
        tlp = 0 if read.outside else read.tlp_of(first)
        board.checks += 1
        if resp not in allowed(read, tlp, cycle):
            board.error(f"read {read.index} at {read.address:#x} on ID {axi_id}: beat {beat} "
                        f"at {cycle} response {resp}, allowed {sorted(allowed(read, tlp, cycle))}")
        elif resp == tl.AXI_OKAY:
            want = tb.endpoint_bytes(first, end - first)
            lane = first % BEAT_BYTES
            got = data.to_bytes(BEAT_BYTES, "little")[lane:lane + len(want)]
            if got != want:
                board.error(f"read {read.index} at {read.address:#x} on ID {axi_id}: beat {beat} "
                            f"data differs from the endpoint's")
        final = beat == read.beats - 1
        if bool(last) != final:
            board.error(f"read {read.index} on ID {axi_id}: RLAST {last} on beat {beat} of "
                        f"{read.beats}")
        if final or last:
            read.done = cycle
            queue.pop(0)
    for read in reads:
        if read.ar_cycle is not None and read.done is None:
            board.error(f"read {read.index} at {read.address:#x} on ID {read.axi_id} has "
                        f"{len(read.responses)} of {read.beats} R beats")


def ready_cycle(read):
    """Cycle from which only the R side stands between a read and its response."""
    if read.outside:
        return read.ar_cycle
    return read.arrived


def timeout_due(read, latest):
    """Latest outcome of a read with a never-answered TLP (Interface Specification 5.5)."""
    never = [read.seen[tlp] for tlp in range(read.tlps)
             if read.actions[tlp][0] == "never" and tlp in read.seen]
    if not never:
        return None
    return max([max(never) + latest + OUTCOME_AFTER_TICK] + list(read.answered.values()))


def check_early_timeouts(tb, reads, earliest):
    """No SLVERR from a timeout before the earliest expiry after the AR handshake."""
    for read in reads:
        if read.outside or read.done is None:
            continue
        actions = {read.actions[tlp][0] for tlp in range(read.tlps)}
        if "never" not in actions or actions & {"ur", "ca"}:
            continue
        tb.scoreboard.checks += 1
        if tl.AXI_SLVERR in read.responses and read.done < read.ar_cycle + earliest:
            tb.scoreboard.error(f"read {read.index} on ID {read.axi_id}: SLVERR by cycle "
                                f"{read.done}, before the earliest expiry at "
                                f"{read.ar_cycle + earliest}")


# =============================================================================
# Set-up and traffic
# =============================================================================

async def set_mrrs(tb, code):
    await tb.write_reg(tl.REG_CTRL, (tl.CTRL_RESET & ~0x700) | (code << tl.CTRL_MRRS_SHIFT))
    tb.cfg.mrrs = 128 << code


def rready(tb, rate, seed):
    channel = tb.axi.read_if.r_channel
    if rate:
        channel.set_pause_generator(pause(rate, seed))
    else:
        channel.set_pause_generator(None)
        channel.pause = False


async def issue_all(tb, reads, batch, gap=12, stop=None):
    for read in batch:
        if stop is not None and stop():
            return
        await reads.issue(read)
        await tb.cycles(tb.rng.randint(0, gap))


def draw_batch(tb, space, profile, first, count, ids):
    rng = tb.rng
    batch = []
    held = set(rng.sample(range(ids), ids // 2)) if profile.hold_first else set()
    for index in range(first, first + count):
        axi_id = rng.randrange(ids)
        hold = axi_id in held
        held.discard(axi_id)
        batch.append(make_read(rng, index, space, axi_id, True, profile, hold=hold))
    return batch


def log_mix(tb, reads, what):
    memory = [read for read in reads if not read.outside]
    actions = {}
    for read in memory:
        for action, _, _ in read.actions.values():
            actions[action] = actions.get(action, 0) + 1
    tb.log.info("%s: %d reads (%d outside, %d on VC1, %d over 4 KiB, %d split), TLPs %s", what,
                len(reads), len(reads) - len(memory), sum(read.tc in VC1_TCS for read in reads),
                sum(read.address // PAGE != (read.end - 1) // PAGE for read in memory),
                sum(read.tlps > 1 for read in memory), actions)


def dump(tb, reads):
    """One line per read in the log, when FRP_RSIDE_DUMP is set, to trace a failure."""
    if not os.environ.get("FRP_RSIDE_DUMP"):
        return
    for read in reads:
        tb.log.info("read %d ID %d TC %d at %#x, %d beats of %d bytes, AR %s, TLPs %s seen %s "
                    "answered %s, arrived %s, done %s, responses %s", read.index, read.axi_id,
                    read.tc, read.address, read.beats, read.width, read.ar_cycle,
                    read.actions, read.seen, read.answered, read.arrived, read.done,
                    sorted(set(read.responses)))


async def finish(tb):
    tb.check_exactly_one_outcome()
    # A timed-out tag is never retired at the partner, so its reuse is legal here.
    tb.tags.errors = [text for text in tb.tags.errors if "while outstanding" not in text]
    tb.request_filter = None
    rready(tb, 0, 0)
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Tests with the link up
# =============================================================================

async def link_up_stress(dut, seed, profile, phases, per_phase, ids, ticks=None):
    tb = await start(dut, seed, budget=60_000, ticks=ticks)
    rng = tb.rng
    channel = RChannel(tb)
    stability = RStability(tb)
    partner = Partner(tb, seed)
    reads = Reads(tb, partner)
    space = Space(rng)
    earliest, latest = tick_window(ticks) if ticks else (0, 0)

    for phase in range(phases):
        code = rng.randrange(6)
        rate = rng.choice((0.0, rng.uniform(0.0, 0.7)))
        await set_mrrs(tb, code)
        rready(tb, rate, seed + 100 + phase)
        batch = draw_batch(tb, space, profile, phase * per_phase, per_phase, ids)
        tb.log.info("phase %d: MRRS %d bytes, s_axi_rready low in %.0f %% of cycles", phase,
                    tb.cfg.mrrs, 100 * rate)
        await issue_all(tb, reads, batch)
        await tb.wait_for(reads.all_answered, 40_000, f"every read of phase {phase} answered")
    await tb.cycles(4)

    issued = reads.issued
    log_mix(tb, issued, "issued")

    def allowed(read, tlp, cycle):
        return normal_responses(read, tlp, ticks, earliest)
    match_beats(tb, issued, channel, allowed)
    stability.report()
    dump(tb, issued)

    def complete(read):
        start_cycle = ready_cycle(read)
        if start_cycle is None or read.outside:
            return start_cycle
        if any(late(read, tlp, ticks, earliest) for tlp in range(read.tlps)):
            return max(start_cycle, read.ar_cycle + latest + OUTCOME_AFTER_TICK)
        return start_cycle
    passing = check_waits(tb, issued, channel, complete, "complete")
    tb.log.info("worst R idle past the allowance: complete %d (read %s)", *passing)
    if ticks:
        timed = check_waits(tb, issued, channel, lambda read: timeout_due(read, latest),
                            "timed-out")
        tb.log.info("worst R idle past the allowance: timed-out %d (read %s)", *timed)
        check_early_timeouts(tb, issued, earliest)
    tb.log.info("stalled beats by response: %s", stability.stalled)
    await finish(tb)


IDS_PROFILE = Profile(actions={"ok": 1}, delays={"short": 55, "medium": 25, "long": 20},
                      outside=0.05)
ERRORS_PROFILE = Profile(actions={"ok": 64, "ur": 10, "ca": 10, "never": 16},
                         delays={"short": 60, "medium": 25, "long": 15}, outside=0.12)


@cocotb.test()
async def rside_stress_ids(dut):
    """Reads on 16 IDs and both VCs with random delays, two MRRS settings and R back-pressure.

    Each read is a single burst of 4 bytes to 4 KiB (some over a 4 KiB
    boundary, some at an unaligned address, some of narrow beats), or a
    read outside every window. The partner answers each TLP after 0 to
    2,000 cycles, in completions cut at 64 to 512 bytes. s_axi_rready is
    low at random in up to 70 % of cycles.

    Every read gets exactly its beat count with RLAST on its last beat,
    in the AR order of its ID (AXI4), with the endpoint's data and OKAY, or
    DECERR outside every window (Interface Specification 5.3). RDATA,
    RRESP, RLAST and RID hold while RVALID is high and RREADY low.

    Interface Specification 12.6 lets a read whose data is complete return
    while an older read of another ID waits, and gives no figure. A read
    is ready when its last completion leaves the partner (its AR handshake
    outside every window), or at the last R beat of the read before it on
    its ID if that is later. From then to its last R beat, the cycles in
    which RVALID is low may not exceed 64 cycles of receive path, plus 8
    cycles and 3 per completion for each burst that ends in between, plus
    one cycle per TLP of each read still incomplete. Cycles with RVALID
    high, in which beats of other reads are returned or offered against a
    low RREADY, are not counted, so a read may wait past that allowance
    only for the beats of other reads.
    """
    await link_up_stress(dut, run_seed(4101), IDS_PROFILE, phases=2, per_phase=100, ids=16)


@cocotb.test()
async def rside_stress_errors(dut):
    """CPL_TIMEOUT 2: reads answered with data, UR or CA, or never, and reads outside every window.

    The stimulus is that of rside_stress_ids on 4 to 16 IDs. A TLP answered
    with UR gives DECERR on its beats, CA gives SLVERR and a TLP never
    answered gives SLVERR from the completion timeout (Interface
    Specification 5.3), no earlier than 1,024 cycles after the AR handshake
    and within 256 cycles of the tick at which it falls due (section 5.5),
    which is at most 3,072 cycles after the TLP reached the partner. From
    that cycle the R channel may be idle only within the allowance of
    rside_stress_ids, as it may from the last completion of a read with all
    its TLPs answered. A TLP answered after its read's earliest expiry may
    get SLVERR. The other checks are those of rside_stress_ids.
    """
    seed = run_seed(4102)
    ids = random.Random(seed).randint(4, 16)
    await link_up_stress(dut, seed, ERRORS_PROFILE, phases=2, per_phase=90, ids=ids, ticks=2)


# =============================================================================
# LinkUp loss and containment in the middle
# =============================================================================

LOSS_PROFILE = Profile(actions={"ok": 75, "never": 25},
                       delays={"short": 55, "medium": 25, "long": 20}, outside=0.05,
                       hold_first=True, small=0.8)
ROUND_READS = 300
AFTER_READS = 50
STREAM_CYCLES = (1500, 4000)


@dataclass
class Event:
    kind: str
    mark: int = None
    resumed: int = None
    owed: int = 0


async def stop_reads(tb, partner, reads, event):
    """Start the event, hold the AR channel and give the cycle E the bound counts from.

    E is the first cycle of LinkUp low, or the first cycle of contain_o high
    after the Malformed completion.
    """
    reads.hold_ar(True)
    partner.stop()
    rready(tb, 0, 0)
    if event.kind == "fatal" and partner.malformed() is None:
        event.kind = "link"
    if event.kind == "link":
        dropped = tb.cycle
        tb.lphy.drop_link(2000)
        await tb.wait_for(lambda: (tb.lphy.last_fall or 0) >= dropped, 10, "LinkUp low")
        event.mark = tb.lphy.last_fall
    else:
        await tb.wait_for(lambda: tb.level(CONTAIN), 2000, "containment")
        event.mark = max(cycle for cycle, levels in tb.levels if levels[CONTAIN])
    event.owed = sum(1 for cycle, _, _ in tb.s_ar if cycle < event.mark) - len(tb.s_r_last)


async def restart(tb, partner, reads, event, rate, seed):
    """Wait out containment, bring the link and VC1 back, then let the held ARs go."""
    await tb.wait_for(lambda: not tb.level(CONTAIN), 20_000, "containment end")
    await tb.bring_up(limit=60_000)
    await tb.wait_vc1_negotiated()
    taken = {(address, axi_id) for _, address, axi_id in tb.s_ar}
    for read in reads.issued:
        if not read.outside and (read.address, read.axi_id) not in taken:
            partner.answer_all(read)
    partner.enabled = True
    event.resumed = tb.cycle
    rready(tb, rate, seed)
    reads.hold_ar(False)


def event_allowed(events):
    """Responses of a beat around the events (Interface Specification 5.3 and 9).

    A read accepted before E gets SLVERR, or its normal response when the
    completions of its TLP had left the partner before E, and only the
    normal one before E. A read taken between E and the restart gets
    SLVERR.
    """
    def allowed(read, tlp, cycle):
        normal = normal_responses(read, tlp, None, 0)
        for event in events:
            if read.ar_cycle >= event.resumed:
                continue
            if read.ar_cycle >= event.mark:
                return {tl.AXI_SLVERR}
            if cycle < event.mark:
                return normal
            if read.outside:
                return {tl.AXI_DECERR, tl.AXI_SLVERR}
            answered = read.answered.get(tlp)
            if answered is not None and answered < event.mark:
                return normal | {tl.AXI_SLVERR}
            return {tl.AXI_SLVERR}
        return normal
    return allowed


def across_event(read, events):
    return any(read.ar_cycle < event.mark <= read.done or event.mark <= read.ar_cycle < event.resumed
               for event in events)


@cocotb.test()
async def rside_stress_linkloss(dut):
    """Reads on 16 IDs in flight at a LinkUp loss and at a containment from a Malformed completion.

    Four reads in five are 1 to 4 beats of 32 bytes, so that many are in
    flight, and a quarter of the TLPs and the first read of half the IDs
    are never answered, so the reads behind them stay owed while the other
    IDs go on. After 1,500 to 4,000 cycles of
    stream either LinkUp falls or the partner answers a waiting TLP with a
    Byte Count 4 short, a Malformed TLP that starts containment (Interface
    Specification 5.5 and 9). The AR channel is held from then and
    s_axi_rready is high. Every read accepted before that cycle E gets its
    response within 512 cycles of E (Interface Specification 5.4, 448 R
    beats owed, and section 9), SLVERR unless the completions of its TLP
    had left the partner before E, in which case it may also get its data.
    A read taken during containment gets SLVERR. The link then comes back,
    the held ARs go through, and the other event follows in the same way.
    50 more reads end the test. The data, order, RLAST, stability and
    pass bound checks of rside_stress_ids apply to every read whose
    response does not straddle an event.
    """
    seed = run_seed(4103)
    tb = await start(dut, seed, budget=70_000)
    rng = tb.rng
    channel = RChannel(tb)
    stability = RStability(tb)
    tb.partner.flush_on_link_down = True
    partner = Partner(tb, seed)
    reads = Reads(tb, partner)
    space = Space(rng)
    await set_mrrs(tb, rng.randrange(6))
    rate = rng.uniform(0.0, 0.7)
    rready(tb, rate, seed + 100)
    kinds = ["fatal", "link"]
    rng.shuffle(kinds)
    events = [Event(kind) for kind in kinds]
    tb.log.info("MRRS %d bytes, s_axi_rready low in %.0f %% of cycles, events %s", tb.cfg.mrrs,
                100 * rate, kinds)

    for number, event in enumerate(events):
        batch = draw_batch(tb, space, LOSS_PROFILE, number * ROUND_READS, ROUND_READS, 16)
        state = {"stop": False}
        cocotb.start_soon(issue_all(tb, reads, batch, gap=8, stop=lambda: state["stop"]))
        await tb.cycles(rng.randint(*STREAM_CYCLES))
        state["stop"] = True
        await stop_reads(tb, partner, reads, event)
        await tb.wait_for(lambda: len(tb.s_r_last) >= sum(1 for cycle, _, _ in tb.s_ar
                                                          if cycle < event.mark),
                          5000, "responses of the reads accepted before the event")
        await restart(tb, partner, reads, event, rate, seed + 101 + number)

    first = len(events) * ROUND_READS
    await issue_all(tb, reads, draw_batch(tb, space, IDS_PROFILE, first, AFTER_READS, 16))
    await tb.wait_for(reads.all_answered, 30_000, "every read answered")
    await tb.cycles(4)

    issued = reads.issued
    log_mix(tb, issued, "issued")
    match_beats(tb, issued, channel, event_allowed(events))
    stability.report()
    dump(tb, issued)

    previous = 0
    for event in events:
        accepted = [read for read in issued if read.ar_cycle is not None
                    and previous <= read.ar_cycle < event.mark]
        last = max((read.done for read in accepted if read.done is not None), default=event.mark)
        owed_beats = sum(read.beats for read in accepted
                         if read.done is not None and read.done >= event.mark)
        tb.log.info("%s at %d: %d reads of %d beats owed, last response %d cycles later, "
                    "bound %d, restart at %d", event.kind, event.mark, event.owed, owed_beats,
                    last - event.mark, CONTAINMENT_ERRORS_MAX_CYCLES, event.resumed)
        tb.scoreboard.checks += 1
        if last - event.mark > CONTAINMENT_ERRORS_MAX_CYCLES:
            tb.scoreboard.error(f"{event.kind} at {event.mark}: the last of {event.owed} owed "
                                f"reads answered at {last}, {last - event.mark} cycles later, "
                                f"bound {CONTAINMENT_ERRORS_MAX_CYCLES}")
        previous = event.resumed

    def complete(read):
        if read.ar_cycle is None or read.done is None or across_event(read, events):
            return None
        return ready_cycle(read)
    worst = check_waits(tb, issued, channel, complete, "complete")
    tb.log.info("worst R idle past the allowance: complete %d (read %s)", *worst)
    await finish(tb)
