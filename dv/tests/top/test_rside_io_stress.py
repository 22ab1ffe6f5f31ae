# =============================================================================
# test_rside_io_stress.py : R side stress with I/O and configuration reads
# =============================================================================

import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import outbound
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import CONTAINMENT_ERRORS_MAX_CYCLES
from frp_model.outcomes import ERR_CPL_UR_CA, completion_response, tick_window
from test_rdata_error_stable import RStability
from test_read_order_mix import RChannel, check_waits, start
from test_tl_env import pause
from test_vc_env import VC0_TCS, VC1_TCS, VcTb

# =============================================================================
# Bounds and stimulus
# =============================================================================

SEED_VARIABLE = "FRP_RSIDE_IO_SEED"
OUTCOME_AFTER_TICK = 256
PATH_CYCLES = 64
CONTAIN = 2

EP_COMPLETER = 0x0100
BEAT_BYTES = 128
PAGE = 0x1000
BLOCK_SHIFT = 6
READ_SPAN = 0x8_0000
WRITE_OFFSET = 0x8_0000
OUTSIDE = 0x0000_4000_0000_0000

IO_SIZES = (2, 3, 4, 5, 6, 7)
IO_DWS_MAX = 64
CFG_DWS_MAX = 32
MEM_SIZES = (7, 7, 7, 5, 2)
MEM_BEATS_MAX = {7: 32, 5: 64, 2: 16}
CHUNKS = (64, 128, 256, 512)
ALL_TCS = tuple(range(8))

DELAYS = {"short": (0, 60), "medium": (100, 600), "long": (1200, 2000)}
TLP_JITTER = 8

STATUS = {"ur": tlpmod.CPL_UR, "ca": tlpmod.CPL_CA, "crs": tlpmod.CPL_CRS}
REQUEST_KIND = {"mem": "mem_read", "io": "io_read", "cfg": "cfg_read"}
CTRL_CFG_UR_ONES = 1 << 3


def run_seed(default):
    """The fixed seed of a test, or the one given in FRP_RSIDE_IO_SEED for a probe run."""
    text = os.environ.get(SEED_VARIABLE)
    return int(text, 0) if text else default


def scramble(value):
    value = (value * 0x9E37_79B1) & 0xFFFF_FFFF
    return (value >> 16 ^ value >> 3 ^ value) & 0xFF


def io_byte(offset):
    """Byte at an I/O offset as the partner's completer returns it."""
    return scramble(offset ^ 0x5A5A_0000)


def cfg_byte(target, register):
    """Byte of a function's configuration register as the partner's completer returns it."""
    return scramble(target << 12 | register)


# =============================================================================
# Reads
# =============================================================================

@dataclass
class Profile:
    """Shares of read kinds and what the partner does with each kind's TLPs."""

    kinds: dict
    actions: dict
    delays: dict


@dataclass
class Read:
    """One AXI slave read burst, its TLPs at the partner and its R beats."""

    index: int
    kind: str
    address: int
    beats: int
    size: int
    axi_id: int
    tc: int
    profile: Profile = None
    ones: bool = True
    requests: list = field(default_factory=list)
    spans: list = field(default_factory=list)
    ar_cycle: int = None
    seen: dict = field(default_factory=dict)
    actions: dict = field(default_factory=dict)
    answered: dict = field(default_factory=dict)
    sent: dict = field(default_factory=dict)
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

    @property
    def outside(self):
        return self.kind == "outside"

    @property
    def tlps(self):
        return len(self.requests)

    def plan(self, cfg):
        """The model's requests and the AXI bytes each one carries (Interface Specification 5.1, 5.2)."""
        if self.outside:
            return
        window = self.kind
        tc = self.tc if window == "mem" else 0
        self.requests = outbound.read_requests(cfg, window, self.address, self.beats, self.size, tc)
        if window == "mem":
            cuts = [self.address] + list(range((self.address // cfg.mrrs + 1) * cfg.mrrs,
                                               self.end, cfg.mrrs))
            self.spans = list(zip(cuts, cuts[1:] + [self.end]))
        else:
            self.spans = [(max(self.address, dw << 2), min(self.end, (dw + 1) << 2))
                          for dw in range(self.address >> 2, ((self.end - 1) >> 2) + 1)]
        if len(self.spans) != len(self.requests):
            raise RuntimeError(f"read {self.index}: {len(self.spans)} spans for "
                               f"{len(self.requests)} requests")

    def beat_span(self, beat):
        aligned = self.address & ~(self.width - 1)
        first = self.address if beat == 0 else aligned + beat * self.width
        return first, aligned + (beat + 1) * self.width

    def tlps_of(self, first, end):
        """TLPs that carry bytes of [first, end)."""
        return [tlp for tlp, (low, high) in enumerate(self.spans) if low < end and first < high]

    def ones_of(self, tlp):
        """The TLP's outcome returns all ones with OKAY (Interface Specification 5.3)."""
        action = self.actions[tlp][0]
        if action not in STATUS:
            return False
        response, ones, _ = completion_response(STATUS[action], REQUEST_KIND[self.kind], self.ones)
        return response == tl.AXI_OKAY and ones

    def may_be_okay(self, tlp):
        return self.actions[tlp][0] == "ok" or self.ones_of(tlp)


def pick_tc(rng, kind, vc1):
    """ARUSER of a read: any TC for I/O and ECAM, a mapped one for memory."""
    if kind in ("io", "cfg"):
        return rng.choice(ALL_TCS)
    if not vc1:
        return 0
    if rng.random() < 0.5:
        return rng.choice(VC1_TCS)
    return rng.choice(VC0_TCS)


class Space:
    """Hands out bursts whose DWs (I/O, ECAM) or 64-byte blocks (memory) no other read uses."""

    def __init__(self, tb, rng):
        self.cfg = tb.cfg
        self.rng = rng
        self.used = set()

    def take(self, kind, size, beats):
        width = 1 << size
        span = beats * width
        for _ in range(400):
            page = self._page(kind)
            start = page + self.rng.randrange(0, PAGE - span + 1) // width * width
            if self.rng.random() < 0.3 and width > 1:
                start += self.rng.randrange(1, width)
            end = (start & ~(width - 1)) + span
            units = self._units(kind, start, end)
            if not units & self.used:
                self.used |= units
                return start
        raise RuntimeError(f"no free place for a {kind} read of {span} bytes")

    def _page(self, kind):
        rng = self.rng
        cfg = self.cfg
        if kind == "io":
            return cfg.io_base + PAGE * rng.randrange((cfg.io_limit - cfg.io_base + 1) // PAGE)
        if kind == "cfg":
            bus = cfg.secondary_bus if rng.random() < 0.4 else rng.randrange(cfg.ecam_buses)
            return cfg.ecam_base + (bus << 20 | rng.randrange(32) << 15 | rng.randrange(8) << 12)
        base = rng.choice((EP_BAR32, EP_BAR64))
        return base + PAGE * rng.randrange(READ_SPAN // PAGE)

    @staticmethod
    def _units(kind, start, end):
        if kind == "mem":
            return {("mem", block) for block in range(start >> BLOCK_SHIFT,
                                                      ((end - 1) >> BLOCK_SHIFT) + 1)}
        return {(kind, dw) for dw in range(start >> 2, ((end - 1) >> 2) + 1)}


def make_read(rng, index, space, axi_id, vc1, profile):
    kind = rng.choices(list(profile.kinds), list(profile.kinds.values()))[0]
    tc = pick_tc(rng, kind, vc1)
    if kind == "outside":
        return Read(index, kind, OUTSIDE + 0x1_0000 * index, rng.randint(1, 16), 7, axi_id, tc,
                    profile=profile)
    if kind == "mem":
        size = rng.choice(MEM_SIZES)
        beats = rng.randint(1, MEM_BEATS_MAX[size])
    else:
        size = rng.choice(IO_SIZES)
        limit = IO_DWS_MAX if kind == "io" else CFG_DWS_MAX
        dws = rng.randint(1, limit)
        beats = max(1, min(4 * limit >> size, -(-4 * dws >> size)))
    address = space.take(kind, size, beats)
    return Read(index, kind, address, beats, size, axi_id, tc, profile=profile)


# =============================================================================
# Partner answers
# =============================================================================

class Partner:
    """Answers every memory, I/O and configuration read TLP by the action drawn for it.

    An action is drawn per TLP from the seed, the read and the TLP's place
    in it, so it does not depend on the order in which the TLPs arrive.
    "ok" sends the completer's data (the endpoint's memory, or the I/O and
    configuration patterns), memory data in completions cut at a chunk
    boundary. "ur", "ca" and "crs" send one completion without data with
    that status, and "never" sends nothing. Writes go on to the endpoint.
    """

    def __init__(self, tb, seed):
        self.tb = tb
        self.seed = seed
        self.cfg = tb.cfg
        self.owners = {}
        self.due = []
        self.owner = {}
        self.waiting = {}
        self.enabled = True
        tb.request_filter = self._take
        tb.partner.on_tlp_sent = self._sent
        cocotb.start_soon(self._run())

    def add(self, read):
        profile = read.profile
        for tlp in range(read.tlps):
            rng = random.Random(f"{self.seed}/{read.index}/{tlp}")
            table = profile.actions[read.kind]
            action = rng.choices(list(table), list(table.values()))[0]
            delays = profile.delays[read.kind]
            kind = rng.choices(list(delays), list(delays.values()))[0]
            read.actions[tlp] = (action, rng.randint(*DELAYS[kind]), rng.choice(CHUNKS))
        for unit in Space._units(read.kind, read.address, read.end):
            self.owners[unit] = read

    def answer_all(self, read):
        """Answer every TLP of a read not yet sent, for reads that wait through containment."""
        for tlp, (action, delay, chunk) in read.actions.items():
            if action == "never":
                read.actions[tlp] = ("ok", delay, chunk)

    def _locate(self, head):
        """The read and TLP index of a request, or None."""
        cfg = self.cfg
        if head.is_mem:
            first = tlpmod.requested_bytes(head)[0]
            read = self.owners.get(("mem", first >> BLOCK_SHIFT))
            if read is None:
                return None, None, first
            firsts = [low for low, _ in read.spans]
            return read, firsts.index(first) if first in firsts else None, first
        if head.kind == tlpmod.TYPE_IO:
            address = cfg.io_base + head.address
            space = "io"
        else:
            address = cfg.ecam_base + (head.completer_id << 12) + head.address
            space = "cfg"
        read = self.owners.get((space, address >> 2))
        if read is None:
            return None, None, address
        return read, (address >> 2) - (read.address >> 2), address

    def _take(self, raw, head):
        if head.has_data or head.kind not in (tlpmod.TYPE_MEM, tlpmod.TYPE_IO, tlpmod.TYPE_CFG0,
                                              tlpmod.TYPE_CFG1):
            return False
        tb = self.tb
        board = tb.scoreboard
        read, tlp, address = self._locate(head)
        if read is None or tlp is None or not 0 <= tlp < read.tlps:
            board.error(f"read TLP for AXI address {address:#x} matches no TLP of an AXI read")
            return True
        request = outbound.request_of(head)
        if request != read.requests[tlp]:
            board.error(f"read {read.index} TLP {tlp}: {request}, the model gives "
                        f"{read.requests[tlp]}")
        if not head.is_mem:
            tb.tags.issued(head.tag)
        if tlp in read.seen:
            board.error(f"read {read.index}: TLP {tlp} at {address:#x} sent twice")
        read.seen[tlp] = tb.cycle
        action, delay, _ = read.actions[tlp]
        if action != "never" and self.enabled:
            jitter = tb.rng.randint(0, TLP_JITTER)
            self.due.append((tb.cycle + delay + jitter, read, tlp, head))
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
        if action == "ok" and read.kind == "mem":
            completions = tl.completions_for_read(head, tb.endpoint_bytes, EP_COMPLETER,
                                                  chunk=chunk)
        elif action == "ok":
            low = read.spans[tlp][0] & ~3
            data = expected_bytes(tb, read, tlp, low, low + 4, raw=True)
            completions = [tl.completion(EP_COMPLETER, tlpmod.CPL_SC, 4, head.requester_id,
                                         head.tag, 0, data)]
        elif read.kind == "mem":
            wanted = tlpmod.requested_bytes(head)
            completions = [tl.completion(EP_COMPLETER, STATUS[action], len(wanted) % 4096,
                                         head.requester_id, head.tag, wanted[0] & 0x7F,
                                         tc=head.tc)]
        else:
            completions = [tl.completion(EP_COMPLETER, STATUS[action], 4, head.requester_id,
                                         head.tag, 0)]
        if action != "ok":
            tb.tags.retired(head.tag)
        self.owner[head.tag] = (read, tlp)
        self.waiting[head.tag] = len(completions)
        read.sent[tlp] = len(completions)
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

    def stop(self):
        self.enabled = False
        self.due.clear()


def expected_bytes(tb, read, tlp, first, end, raw=False):
    """The completer's bytes of [first, end) in one TLP of a read, all ones where its outcome gives them."""
    if not raw and read.ones_of(tlp):
        return bytes([0xFF] * (end - first))
    cfg = tb.cfg
    if read.kind == "mem":
        return tb.endpoint_bytes(first, end - first)
    if read.kind == "io":
        return bytes(io_byte(address - cfg.io_base) for address in range(first, end))
    out = []
    for address in range(first, end):
        offset = address - cfg.ecam_base
        out.append(cfg_byte(offset >> 12 & 0xFFFF, offset & 0xFFF))
    return bytes(out)


# =============================================================================
# AXI reads past the manager
# =============================================================================

class Reads:
    """Single read bursts on the AXI slave, one per AR, driven straight on its AR channel.

    The manager would split or widen some of these bursts, so they go to
    its AR channel and their R beats are taken from its response path. The
    beats themselves are checked from the pins.
    """

    def __init__(self, tb, partner):
        self.tb = tb
        self.partner = partner
        self.read_if = tb.axi.read_if
        self.issued = []
        self.ones = True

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
        read.ones = self.ones
        read.plan(self.tb.cfg)
        if not read.outside:
            self.partner.add(read)
        self.read_if.active_id[read.axi_id] += 1
        self.issued.append(read)
        await self.read_if.ar_channel.send(ar)

    def hold_ar(self, held):
        self.read_if.ar_channel.pause = held

    def all_answered(self):
        return len(self.tb.s_ar) == len(self.issued) and len(self.tb.s_r_last) == len(self.issued)


async def issue_all(tb, reads, batch, gap=12, stop=None):
    for read in batch:
        if stop is not None and stop():
            return
        await reads.issue(read)
        await tb.cycles(tb.rng.randint(0, gap))


def draw_batch(tb, space, profile, first, count, ids, vc1):
    rng = tb.rng
    return [make_read(rng, index, space, rng.randrange(ids), vc1, profile)
            for index in range(first, first + count)]


# =============================================================================
# Settings
# =============================================================================

async def set_ctrl(tb, reads, mrrs_code, ones=True):
    value = (tl.CTRL_RESET & ~(0x700 | CTRL_CFG_UR_ONES)) | (mrrs_code << tl.CTRL_MRRS_SHIFT)
    await tb.write_reg(tl.REG_CTRL, value | (CTRL_CFG_UR_ONES if ones else 0))
    tb.cfg.mrrs = 128 << mrrs_code
    reads.ones = ones


def rready(tb, rate, seed):
    channel = tb.axi.read_if.r_channel
    if rate:
        channel.set_pause_generator(pause(rate, seed))
    else:
        channel.set_pause_generator(None)
        channel.pause = False


# =============================================================================
# Checks
# =============================================================================

def late(read, tlp, ticks, earliest):
    """The TLP's answer may meet its read's completion timeout."""
    if not ticks or read.actions[tlp][0] == "never":
        return False
    answered = read.answered.get(tlp)
    return answered is None or answered + PATH_CYCLES > read.ar_cycle + earliest


def failures(read, tlp, ticks, earliest, cycle):
    """Error responses that one TLP's outcome gives, by cycle (Interface Specification 5.3, 5.5).

    A timeout gives SLVERR no earlier than the earliest expiry after the AR
    handshake.
    """
    action = read.actions[tlp][0]
    out = set()
    if action in STATUS:
        response, _, _ = completion_response(STATUS[action], REQUEST_KIND[read.kind], read.ones)
        if response != tl.AXI_OKAY:
            out.add(response)
    timed = (ticks and action == "never") or late(read, tlp, ticks, earliest)
    if timed and cycle >= read.ar_cycle + earliest:
        out.add(tl.AXI_SLVERR)
    return out


def normal_responses(read, tlps, ticks, earliest, cycle):
    """Responses a beat carried by the given TLPs may get with the link up.

    The beat gets OKAY only when every TLP that carries its bytes can give
    OKAY. The specification gives the response of each outcome but not
    whether one failed TLP of a read fails the beats of the others, so a
    beat may also get the error response of another TLP of its read.
    """
    if read.outside:
        return {tl.AXI_DECERR}
    errors = set()
    for tlp in range(read.tlps):
        errors |= failures(read, tlp, ticks, earliest, cycle)
    if all(read.may_be_okay(tlp) for tlp in tlps):
        return errors | {tl.AXI_OKAY}
    return errors


def match_beats(tb, reads, channel, allowed, clean=None):
    """Split the R beats by ID in AR order and check count, RLAST, response and data.

    allowed(read, tlps, cycle) gives the responses a beat carried by those
    TLPs may get. Returns the number of error beats for which clean(read,
    tlps) holds, that is, whose own TLPs cannot have failed.
    """
    board = tb.scoreboard
    queues = {}
    ar_cycles = {}
    borrowed = 0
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
        tlps = [] if read.outside else read.tlps_of(first, end)
        board.checks += 1
        choices = allowed(read, tlps, cycle)
        if resp not in choices:
            board.error(f"{read.kind} read {read.index} at {read.address:#x} on ID {axi_id}: beat "
                        f"{beat} at {cycle} response {resp}, allowed {sorted(choices)}, TLPs "
                        f"{[(tlp, read.actions[tlp][0]) for tlp in tlps][:6]}")
        elif resp == tl.AXI_OKAY:
            lane = first % BEAT_BYTES
            got = data.to_bytes(BEAT_BYTES, "little")
            for tlp in tlps:
                low, high = max(first, read.spans[tlp][0]), min(end, read.spans[tlp][1])
                want = expected_bytes(tb, read, tlp, low, high)
                start = lane + low - first
                if got[start:start + len(want)] != want:
                    board.error(f"{read.kind} read {read.index} at {read.address:#x} on ID "
                                f"{axi_id}: beat {beat} bytes {low:#x} to {high:#x} of TLP {tlp} "
                                f"differ from the completer's")
                    break
        elif clean is not None and not read.outside and clean(read, tlps):
            borrowed += 1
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
    return borrowed


def check_requests_sent(tb, reads):
    """Every TLP of every accepted read reached the partner, each once."""
    for read in reads:
        if read.outside or read.ar_cycle is None:
            continue
        tb.scoreboard.checks += 1
        if len(read.seen) != read.tlps:
            missing = sorted(set(range(read.tlps)) - set(read.seen))
            tb.scoreboard.error(f"{read.kind} read {read.index} at {read.address:#x}: "
                                f"{len(read.seen)} of {read.tlps} TLPs reached the partner, "
                                f"missing {missing[:8]}")


def check_stalled(tb, stability):
    """RREADY was low under an R beat, so the stability check saw held beats."""
    tb.scoreboard.checks += 1
    if not sum(stability.stalled.values()):
        tb.scoreboard.error("RREADY was never low under an R beat")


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


def passes(reads):
    """Reads that ended before an older read of another ID, and how many of those waited on I/O or ECAM."""
    count = 0
    over_dw = 0
    for read in reads:
        if read.done is None:
            continue
        older = [other for other in reads if other.axi_id != read.axi_id
                 and other.ar_cycle is not None and other.done is not None
                 and other.ar_cycle < read.ar_cycle and other.done > read.done]
        if older:
            count += 1
            over_dw += any(other.kind in ("io", "cfg") for other in older)
    return count, over_dw


async def error_counts(tb, errors):
    return {error: await tb.read_reg(tl.REG_ERR_COUNT + 4 * error) for error in errors}


def log_mix(tb, reads, what):
    actions = {}
    kinds = {}
    for read in reads:
        kinds[read.kind] = kinds.get(read.kind, 0) + 1
        for action, _, _ in read.actions.values():
            key = f"{read.kind}_{action}"
            actions[key] = actions.get(key, 0) + 1
    sizes = sorted({read.size for read in reads if read.kind == "io"})
    tb.log.info("%s: %d reads %s, %d on VC1 TCs, I/O sizes %s, longest I/O %d TLPs, "
                "longest configuration %d TLPs, TLPs %s", what, len(reads), kinds,
                sum(read.tc in VC1_TCS and read.kind == "mem" for read in reads), sizes,
                max((read.tlps for read in reads if read.kind == "io"), default=0),
                max((read.tlps for read in reads if read.kind == "cfg"), default=0),
                dict(sorted(actions.items())))


def dump(tb, reads):
    """One line per read in the log, when FRP_RSIDE_DUMP is set, to trace a failure."""
    if not os.environ.get("FRP_RSIDE_DUMP"):
        return
    for read in reads:
        tb.log.info("read %d %s ID %d TC %d at %#x, %d beats of %d bytes, AR %s, TLPs %s seen %s "
                    "answered %s, arrived %s, done %s, responses %s", read.index, read.kind,
                    read.axi_id, read.tc, read.address, read.beats, read.width, read.ar_cycle,
                    read.actions, read.seen, read.answered, read.arrived, read.done,
                    sorted(set(read.responses)))


async def finish(tb):
    tb.check_exactly_one_outcome()
    # A timed-out tag is never retired at the partner, so its reuse is legal here.
    tb.tags.errors = [text for text in tb.tags.errors if "while outstanding" not in text]
    misses = len(tb.scoreboard.errors) + len(tb.tags.errors)
    bound = sum("R idle in" in text for text in tb.scoreboard.errors)
    tb.log.info("%d checks, %d misses before the closing checks, %d of them on the pass bound",
                tb.scoreboard.checks, misses, bound)
    tb.request_filter = None
    rready(tb, 0, 0)
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Tests with the link up
# =============================================================================

def count_outcomes(reads, ticks, earliest):
    """Bounds on the CPL_TIMEOUT, UNEXP_CPL and CPL_UR_CA counts (Interface Specification 5.5).

    Each TLP has exactly one outcome. A never-answered TLP times out. A late
    TLP either gets its completions or times out, and then each of its
    completions that arrives after the timeout is one Unexpected Completion.
    """
    never = late_tlps = late_completions = status = status_late = 0
    for read in reads:
        for tlp in range(read.tlps):
            action = read.actions[tlp][0]
            is_late = late(read, tlp, ticks, earliest)
            never += action == "never"
            late_tlps += is_late
            if is_late:
                late_completions += read.sent.get(tlp, 0)
            if action in STATUS and completion_response(STATUS[action], REQUEST_KIND[read.kind],
                                                        read.ones)[2]:
                status += 1
                status_late += is_late
    return never, late_tlps, late_completions, status, status_late


def check_counts(tb, counts, reads, ticks, earliest):
    never, late_tlps, late_completions, status, status_late = count_outcomes(reads, ticks,
                                                                            earliest)
    timeouts = counts[tl.ERR_CPL_TIMEOUT]
    unexpected = counts[tl.ERR_UNEXP_CPL]
    ur_ca = counts[ERR_CPL_UR_CA]
    lost = timeouts - never
    board = tb.scoreboard
    board.checks += 1
    tb.log.info("TLPs never answered %d, late %d with %d completions, %d with UR, CA or CRS "
                "counted (%d of them late); CPL_TIMEOUT %d, UNEXP_CPL %d, CPL_UR_CA %d", never,
                late_tlps, late_completions, status, status_late, timeouts, unexpected, ur_ca)
    if not 0 <= lost <= late_tlps:
        board.error(f"CPL_TIMEOUT counted {timeouts}: {never} TLPs were never answered and "
                    f"{late_tlps} answered late")
    elif not lost <= unexpected <= late_completions:
        board.error(f"UNEXP_CPL counted {unexpected}, with {lost} late TLPs timed out and "
                    f"{late_completions} completions of late TLPs")
    if not status - status_late <= ur_ca <= status:
        board.error(f"CPL_UR_CA counted {ur_ca}, expected {status - status_late} to {status}")


async def link_up_stress(dut, seed, profile, phases, per_phase, ids, vc1=True, ticks=None):
    tb = await start(dut, seed, budget=90_000, ticks=ticks, vc1=vc1)
    rng = tb.rng
    channel = RChannel(tb)
    stability = RStability(tb)
    partner = Partner(tb, seed)
    reads = Reads(tb, partner)
    space = Space(tb, rng)
    earliest, latest = tick_window(ticks) if ticks else (0, 0)

    rates = [rng.uniform(0.1, 0.7)] + [rng.choice((0.0, rng.uniform(0.0, 0.7)))
                                       for _ in range(phases - 1)]
    rng.shuffle(rates)
    for phase, rate in enumerate(rates):
        ones = phase % 2 == 0 or not ticks
        await set_ctrl(tb, reads, rng.randrange(6), ones)
        rready(tb, rate, seed + 100 + phase)
        batch = draw_batch(tb, space, profile, phase * per_phase, per_phase, ids, vc1)
        tb.log.info("phase %d: MRRS %d bytes, cfg_ur_ones %d, s_axi_rready low in %.0f %% of "
                    "cycles", phase, tb.cfg.mrrs, ones, 100 * rate)
        await issue_all(tb, reads, batch)
        await tb.wait_for(reads.all_answered, 40_000, f"every read of phase {phase} answered")
    await tb.cycles(4)

    issued = reads.issued
    log_mix(tb, issued, "issued")

    def allowed(read, tlps, cycle):
        return normal_responses(read, tlps, ticks, earliest, cycle)
    def clean(read, tlps):
        return all(read.actions[tlp][0] == "ok" and not late(read, tlp, ticks, earliest)
                   for tlp in tlps)
    borrowed = match_beats(tb, issued, channel, allowed, clean)
    check_requests_sent(tb, issued)
    stability.report()
    check_stalled(tb, stability)
    dump(tb, issued)

    def complete(read):
        start_cycle = ready_cycle(read)
        if start_cycle is None or read.outside:
            return start_cycle
        if any(late(read, tlp, ticks, earliest) for tlp in range(read.tlps)):
            return max(start_cycle, read.ar_cycle + latest + OUTCOME_AFTER_TICK)
        return start_cycle
    worst = check_waits(tb, issued, channel, complete, "complete")
    tb.log.info("worst R idle past the allowance: complete %d (read %s)", *worst)
    if ticks:
        timed = check_waits(tb, issued, channel, lambda read: timeout_due(read, latest),
                            "timed-out")
        tb.log.info("worst R idle past the allowance: timed-out %d (read %s)", *timed)
    # completions of timed-out TLPs may still be on their way
    await tb.wait_for(lambda: not partner.due and not partner.waiting, 10_000, "every answer sent")
    await tb.cycles(2 * PATH_CYCLES)
    counts = await error_counts(tb, (tl.ERR_CPL_TIMEOUT, tl.ERR_UNEXP_CPL, ERR_CPL_UR_CA))
    check_counts(tb, counts, issued, ticks, earliest)
    tb.log.info("reads ended before an older read of another ID: %d, %d of them past an I/O or "
                "configuration read; error beats whose own TLPs cannot have failed %d; "
                "stalled beats by response %s", *passes(issued), borrowed, stability.stalled)
    await finish(tb)


MIX_PROFILE = Profile(
    kinds={"io": 40, "cfg": 25, "mem": 30, "outside": 5},
    actions={"mem": {"ok": 1}, "io": {"ok": 1}, "cfg": {"ok": 92, "ur": 5, "crs": 3}},
    delays={"mem": {"short": 60, "medium": 30, "long": 10},
            "io": {"short": 70, "medium": 15, "long": 15},
            "cfg": {"short": 70, "medium": 15, "long": 15}})

TIMEOUT_PROFILE = Profile(
    kinds={"io": 40, "cfg": 25, "mem": 30, "outside": 5},
    actions={"mem": {"ok": 82, "ur": 5, "ca": 5, "never": 8},
             "io": {"ok": 93, "ur": 2, "ca": 2, "crs": 1, "never": 2},
             "cfg": {"ok": 85, "ur": 4, "ca": 3, "crs": 4, "never": 4}},
    delays={"mem": {"short": 70, "medium": 30},
            "io": {"short": 60, "medium": 20, "long": 20},
            "cfg": {"short": 60, "medium": 20, "long": 20}})


@cocotb.test()
async def rside_io_mix_a(dut):
    """I/O, configuration and memory reads on 16 IDs with VC1 on, some I/O and ECAM TLPs late.

    Two phases of 60 reads, each at a random MRRS, with s_axi_rready low in
    10 to 70 % of cycles in one of them and in up to 70 % in the other. Two reads in five are I/O reads of 1 to 64 DWs
    at ARSIZE 2 to 7 anywhere in the I/O window, a quarter configuration
    reads of 1 to 32 DWs at ECAM addresses on the secondary and other buses,
    three in ten memory reads as in rside_stress_ids and one in twenty
    outside every window. Each I/O and configuration DW is one TLP (Interface
    Specification 5.1), answered after 0 to 60 cycles, or 100 to 600, or
    1,200 to 2,000 for one TLP in seven, so most I/O reads wait on a late
    TLP. A configuration TLP in twelve gets UR or CRS, which returns all
    ones with OKAY while cfg_ur_ones is set (section 5.3). ARUSER of I/O and
    configuration reads takes every TC, and their TLPs must carry TC0
    (section 12.4).

    Every TLP matches the model's request and reaches the partner once.
    Every read gets exactly its beat count with RLAST on its last beat, in
    the AR order of its ID (AXI4), each beat with OKAY and the completer's
    bytes (the endpoint's memory, the I/O and ECAM patterns, or all ones),
    or DECERR outside every window. RDATA, RRESP, RLAST and RID hold while
    RVALID is high and RREADY low. CPL_TIMEOUT and UNEXP_CPL stay at zero
    and CPL_UR_CA counts each UR (Register Map 6.3).

    Interface Specification 12.6 lets a read whose data is complete return
    while an older read of another ID waits. The pass bound is that of
    rside_stress_ids: from its last completion leaving the partner, or the
    last R beat of the read before it on its ID if that is later, the
    cycles in which RVALID is low may not exceed 64, plus 8 and 3 per
    completion for each burst that ends in between, plus one per TLP of
    each read still incomplete.
    """
    await link_up_stress(dut, run_seed(5301), MIX_PROFILE, phases=2, per_phase=60, ids=16)


@cocotb.test()
async def rside_io_mix_b(dut):
    """The stimulus of rside_io_mix_a on 6 IDs with VC1 disabled: its checks and pass bound."""
    await link_up_stress(dut, run_seed(5302), MIX_PROFILE, phases=2, per_phase=50, ids=6,
                         vc1=False)


@cocotb.test()
async def rside_io_mix_c(dut):
    """The stimulus of rside_io_mix_a on 3 IDs with VC1 on: its checks and pass bound."""
    await link_up_stress(dut, run_seed(5303), MIX_PROFILE, phases=2, per_phase=50, ids=3)


@cocotb.test()
async def rside_io_timeouts(dut):
    """CPL_TIMEOUT 2: I/O, configuration and memory TLPs answered, late, with an error status or never.

    The stimulus is that of rside_io_mix_a on 8 IDs, in two phases, the
    second with cfg_ur_ones clear. A TLP is never answered in 2 % of I/O,
    4 % of configuration and 8 % of memory TLPs, and others get UR, CA or
    CRS. By Interface Specification 5.3 UR gives DECERR, or OKAY with all
    ones on a configuration read while cfg_ur_ones is set, CA gives SLVERR,
    CRS gives DECERR on an I/O read and on a configuration read all ones
    or SLVERR by cfg_ur_ones, and a timeout gives SLVERR. A beat carried by
    a TLP that is never answered gets an error response, SLVERR no earlier
    than 1,024 cycles after the AR handshake (section 5.5), and a TLP
    answered after that cycle may time out. A timed-out read ends within
    the allowance of rside_stress_ids from 256 cycles after the latest tick
    at which its TLP falls due, at most 3,072 cycles after it reached the
    partner, and reads of other IDs meet the pass bound of rside_io_mix_a
    meanwhile. CPL_TIMEOUT counts each never-answered TLP and each late TLP
    that timed out, UNEXP_CPL the completions of the latter, and CPL_UR_CA
    each UR and CA and each CRS on an I/O or memory read (Register Map 6.1,
    6.3). The other checks are those of rside_io_mix_a.
    """
    await link_up_stress(dut, run_seed(5304), TIMEOUT_PROFILE, phases=2, per_phase=50, ids=8,
                         ticks=2)


# =============================================================================
# LinkUp loss while I/O and configuration reads wait
# =============================================================================

LOSS_PROFILE = Profile(
    kinds={"io": 45, "cfg": 25, "mem": 25, "outside": 5},
    actions={"mem": {"ok": 85, "never": 15}, "io": {"ok": 94, "never": 6},
             "cfg": {"ok": 90, "never": 10}},
    delays={"mem": {"short": 60, "medium": 30, "long": 10},
            "io": {"short": 55, "medium": 25, "long": 20},
            "cfg": {"short": 55, "medium": 25, "long": 20}})

AFTER_PROFILE = Profile(
    kinds={"io": 40, "cfg": 25, "mem": 30, "outside": 5},
    actions={"mem": {"ok": 1}, "io": {"ok": 1}, "cfg": {"ok": 1}},
    delays={"mem": {"short": 1}, "io": {"short": 80, "medium": 20},
            "cfg": {"short": 80, "medium": 20}})

ROUNDS = 2
ROUND_READS = 160
AFTER_READS = 50
STREAM_CYCLES = (1500, 4000)
LINK_DOWN_CYCLES = 2000
WRITE_SIZES = (4, 60, 128, 256, 512, 1000)
WRITE_GAP = (60, 240)


@dataclass
class Event:
    mark: int = None
    resumed: int = None
    owed: int = 0


class Writer:
    """Posted memory writes to the upper half of each BAR, judged by the link loss scoreboard."""

    def __init__(self, tb):
        self.tb = tb
        self.running = True
        self.results = []
        self.rng = random.Random(tb.seed + 7)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        rng = self.rng
        board = tb.scoreboard.outbound
        while self.running:
            size = rng.choice(WRITE_SIZES)
            address = rng.choice((EP_BAR32, EP_BAR64)) + WRITE_OFFSET + rng.randrange(
                0, READ_SPAN - size)
            data = bytes(rng.getrandbits(8) for _ in range(size))
            first = tb.cycle
            index = board.write_issued(address, data)
            operation = tb.axi_write_unchecked(address, data)
            await operation.wait()
            board.response(index, operation.data.resp)
            self.results.append((first, tb.cycle, address, operation.data.resp))
            await tb.cycles(rng.randint(*WRITE_GAP))

    async def stop(self):
        self.running = False
        await self.task

    def check(self, events):
        """OKAY or SLVERR, and SLVERR only for a write that met a LinkUp loss (Interface Specification 5.3)."""
        board = self.tb.scoreboard
        for first, last, address, resp in self.results:
            board.checks += 1
            met = any(first <= event.resumed and last >= event.mark for event in events)
            if resp not in (tl.AXI_OKAY, tl.AXI_SLVERR) or (resp == tl.AXI_SLVERR and not met):
                board.error(f"write at {address:#x} from cycle {first} to {last}: response "
                            f"{resp}, LinkUp lost at {[event.mark for event in events]}")


async def loss_start(dut, seed):
    tb = VcTb(dut, seed=seed, budget=120_000, slave_backpressure=False, axi_backpressure=False,
              link_loss=True)
    tb.follow_bursts()
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(seed % 97)
    return tb


async def drop_link(tb, partner, reads, event):
    """Hold the AR channel and the partner's answers, raise RREADY and drop LinkUp.

    The event's mark E is the first cycle of LinkUp low.
    """
    reads.hold_ar(True)
    partner.stop()
    rready(tb, 0, 0)
    dropped = tb.cycle
    tb.lphy.drop_link(LINK_DOWN_CYCLES)
    await tb.wait_for(lambda: (tb.lphy.last_fall or 0) >= dropped, 10, "LinkUp low")
    event.mark = tb.lphy.last_fall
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
    """Responses of a beat around the LinkUp losses (Interface Specification 5.3 and 9).

    A read accepted before E gets its normal responses before E. From E a
    beat gets SLVERR, or its normal response when the completions of every
    TLP that carries its bytes had left the partner before E. A read taken
    between E and the restart gets SLVERR.
    """
    def allowed(read, tlps, cycle):
        normal = normal_responses(read, tlps, None, 0, cycle)
        for event in events:
            if read.ar_cycle >= event.resumed:
                continue
            if read.ar_cycle >= event.mark:
                return {tl.AXI_SLVERR}
            if cycle < event.mark:
                return normal
            if read.outside:
                return {tl.AXI_DECERR, tl.AXI_SLVERR}
            if tlps and all(read.answered.get(tlp, event.mark) < event.mark for tlp in tlps):
                return normal | {tl.AXI_SLVERR}
            return {tl.AXI_SLVERR}
        return normal
    return allowed


def across_event(read, events):
    return any(read.ar_cycle < event.mark <= read.done or event.mark <= read.ar_cycle < event.resumed
               for event in events)


def allowance(reads, read, start, until):
    """R idle cycles allowed from start to until, as check_waits of the read order tests counts them."""
    total = PATH_CYCLES + sum(8 + 3 * other.completions for other in reads
                              if other.done is not None and start < other.done <= until)
    total += sum(other.tlps for other in reads
                 if other is not read and other.ar_cycle is not None and other.ar_cycle < until
                 and (other.arrived is None or other.arrived > start)
                 and (other.done is None or other.done > start))
    return total


def check_held_at_loss(tb, reads, channel, event, previous):
    """A read complete before E and cut by the loss was not held past the pass bound before E.

    Such a read answered from E on cannot be measured to its last beat, so
    its R idle cycles are counted from its ready cycle to E instead, against
    the allowance for that stretch. A read whose predecessor on its ID ends
    at E or later is left out.
    """
    board = tb.scoreboard
    by_id = {}
    for read in sorted((item for item in reads if item.ar_cycle is not None),
                       key=lambda item: item.ar_cycle):
        before = by_id.get(read.axi_id)
        by_id[read.axi_id] = read
        if not previous <= read.ar_cycle < event.mark or read.done is None or read.done < event.mark:
            continue
        ready = ready_cycle(read)
        if ready is None or ready >= event.mark:
            continue
        if before is not None and before.ar_cycle >= previous:
            if before.done is None or before.done >= event.mark:
                continue
            ready = max(ready, before.done)
        idle = channel.idle_between(ready, event.mark)
        allowed = allowance(reads, read, ready, event.mark)
        board.checks += 1
        if idle > allowed:
            board.error(f"{read.kind} read {read.index} on ID {read.axi_id}: complete at {ready}, "
                        f"no response by the LinkUp loss at {event.mark}, R idle in {idle} cycles "
                        f"against {allowed} allowed")


def check_event_tlps(tb, reads, events):
    """No TLP of a read answered by containment reaches the partner after the loss (Interface Specification 9)."""
    board = tb.scoreboard
    for read in reads:
        if read.outside or read.ar_cycle is None:
            continue
        for event in events:
            if read.ar_cycle >= event.resumed:
                continue
            board.checks += 1
            if read.ar_cycle >= event.mark and read.seen:
                board.error(f"{read.kind} read {read.index} taken at {read.ar_cycle} in "
                            f"containment sent {len(read.seen)} TLPs")
            late_tlps = [tlp for tlp, cycle in read.seen.items() if cycle >= event.mark]
            if read.ar_cycle < event.mark and late_tlps:
                board.error(f"{read.kind} read {read.index} accepted before the loss at "
                            f"{event.mark} sent TLPs {late_tlps[:6]} after it")
            break


def log_waiting(tb, reads, event, previous):
    """I/O and configuration reads waiting at E, passed by a younger read of another ID or not."""
    waiting = [read for read in reads if read.kind in ("io", "cfg") and read.ar_cycle is not None
               and previous <= read.ar_cycle < event.mark
               and (read.done is None or read.done >= event.mark)]
    passed = 0
    partly = 0
    for read in waiting:
        partly += 0 < len([cycle for cycle in read.answered.values() if cycle < event.mark]) \
            < read.tlps
        passed += any(other.axi_id != read.axi_id and other.ar_cycle is not None
                      and other.ar_cycle > read.ar_cycle and other.done is not None
                      and other.done < event.mark for other in reads)
    tb.cover["io_cfg_waiting_at_loss"] += len(waiting)
    tb.cover["io_cfg_waiting_passed_at_loss"] += passed
    tb.cover["io_cfg_waiting_not_passed_at_loss"] += len(waiting) - passed
    tb.log.info("loss at %d: %d I/O and configuration reads waiting, %d with some TLPs answered, "
                "%d passed by a younger read of another ID, %d not", event.mark, len(waiting),
                partly, passed, len(waiting) - passed)


@cocotb.test()
async def rside_io_linkloss(dut):
    """LinkUp lost twice while I/O and configuration reads on 16 IDs wait on late TLPs, then restored.

    Reads of the mix of rside_io_mix_a are issued on 16 IDs and both VCs,
    with s_axi_rready low in 10 to 70 % of cycles, and posted memory writes
    run beside them. 6 % of I/O, 10 % of configuration and 15 % of memory
    TLPs are not answered before the loss, and a fifth of the I/O and
    configuration TLPs are answered 1,200 to 2,000 cycles late, so at the
    loss some waiting I/O and configuration reads have been passed by
    younger reads of other IDs and some have not. After 1,500 to 4,000
    cycles of stream the AR channel is held, s_axi_rready is raised and
    LinkUp falls for 2,000 cycles at cycle E. Once containment has ended
    the link and VC1 come back, the held ARs go through and a second round
    follows in the same way. 50 reads answered within 600 cycles end the
    test.

    Every read accepted before E gets its last R beat within 512 cycles of
    E (Interface Specification 5.4, 448 R beats owed, and section 9),
    exactly once and in the AR order of its ID. Its beats from E on get
    SLVERR, or their normal response when the completions of every TLP
    that carries them had left the partner before E (section 5.3). A read
    taken between E and the restart gets SLVERR and sends no TLP, and no
    TLP of a read accepted before E reaches the partner after E. A read
    complete before E and answered from E on must not have been held past
    the pass bound of rside_io_mix_a up to E. The writes are judged by the
    link loss scoreboard: each burst's TLPs reach the partner within its
    own link-up period, in order and at most once, and SLVERR comes only
    to a write that met a loss. The data, order, RLAST, request, stability
    and pass bound checks of rside_io_mix_a apply to every read whose
    response does not straddle a loss.
    """
    seed = run_seed(5305)
    tb = await loss_start(dut, seed)
    rng = tb.rng
    channel = RChannel(tb)
    stability = RStability(tb)
    partner = Partner(tb, seed)
    reads = Reads(tb, partner)
    space = Space(tb, rng)
    await set_ctrl(tb, reads, rng.randrange(6))
    rate = rng.uniform(0.1, 0.7)
    rready(tb, rate, seed + 100)
    writer = Writer(tb)
    events = [Event() for _ in range(ROUNDS)]
    tb.log.info("MRRS %d bytes, s_axi_rready low in %.0f %% of cycles", tb.cfg.mrrs, 100 * rate)

    for number, event in enumerate(events):
        batch = draw_batch(tb, space, LOSS_PROFILE, number * ROUND_READS, ROUND_READS, 16, True)
        state = {"stop": False}
        cocotb.start_soon(issue_all(tb, reads, batch, gap=10, stop=lambda: state["stop"]))
        await tb.cycles(rng.randint(*STREAM_CYCLES))
        state["stop"] = True
        await drop_link(tb, partner, reads, event)
        await tb.wait_for(lambda: len(tb.s_r_last) >= sum(1 for cycle, _, _ in tb.s_ar
                                                          if cycle < event.mark),
                          5000, "responses of the reads accepted before the loss")
        await restart(tb, partner, reads, event, rate, seed + 101 + number)

    first = len(events) * ROUND_READS
    await issue_all(tb, reads, draw_batch(tb, space, AFTER_PROFILE, first, AFTER_READS, 16, True))
    await tb.wait_for(reads.all_answered, 30_000, "every read answered")
    await writer.stop()
    await tb.cycles(4)

    issued = reads.issued
    log_mix(tb, issued, "issued")
    match_beats(tb, issued, channel, event_allowed(events))
    stability.report()
    check_stalled(tb, stability)
    check_event_tlps(tb, issued, events)
    check_requests_sent(tb, [read for read in issued
                             if read.ar_cycle is not None and read.ar_cycle >= events[-1].resumed])
    writer.check(events)
    dump(tb, issued)

    previous = 0
    for event in events:
        accepted = [read for read in issued if read.ar_cycle is not None
                    and previous <= read.ar_cycle < event.mark]
        last = max((read.done for read in accepted if read.done is not None), default=event.mark)
        owed_beats = sum(read.beats for read in accepted
                         if read.done is not None and read.done >= event.mark)
        tb.log.info("loss at %d: %d reads of %d beats owed, last response %d cycles later, "
                    "bound %d, restart at %d", event.mark, event.owed, owed_beats,
                    last - event.mark, CONTAINMENT_ERRORS_MAX_CYCLES, event.resumed)
        log_waiting(tb, issued, event, previous)
        tb.scoreboard.checks += 1
        if last - event.mark > CONTAINMENT_ERRORS_MAX_CYCLES:
            tb.scoreboard.error(f"loss at {event.mark}: the last of {event.owed} owed reads "
                                f"answered at {last}, {last - event.mark} cycles later, bound "
                                f"{CONTAINMENT_ERRORS_MAX_CYCLES}")
        check_held_at_loss(tb, issued, channel, event, previous)
        previous = event.resumed

    def complete(read):
        if read.ar_cycle is None or read.done is None or across_event(read, events):
            return None
        return ready_cycle(read)
    worst = check_waits(tb, issued, channel, complete, "complete")
    tb.log.info("worst R idle past the allowance: complete %d (read %s); %d writes", *worst,
                len(writer.results))
    tb.scoreboard.check_outbound_writes()
    tb.scoreboard.check_inbound_writes()
    await finish(tb)
