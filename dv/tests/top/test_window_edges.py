# =============================================================================
# test_window_edges.py : outbound window edges and AXI slave intake
# =============================================================================

import copy
import dataclasses

import cocotb

from frp_model import outbound
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import READ_TO_PHY_MAX_CYCLES
from test_tl_env import pattern, tlp_kind
from test_vc_env import TC_VC1, VcTb

EP_ID = 0x0100
TOP = 1 << 64
PAGE = 0x1000
MIB = 1 << 20
BEAT = 128
FULL_STROBES = (1 << BEAT) - 1

REG_LO = {"mem_base": 0x040, "mem_limit": 0x048, "mem_offset": 0x050,
          "io_base": 0x058, "io_limit": 0x060, "ecam_base": 0x068}
REG_ECAM_BUS = 0x070

READ_KINDS = ("MRd", "IORd", "CfgRd0", "CfgRd1")
NON_POSTED_WRITES = ("IOWr", "CfgWr0", "CfgWr1")
LATENCY_KINDS = {"MRd": (0, tlpmod.TYPE_MEM), "IORd": (0, tlpmod.TYPE_IO),
                 "CfgRd0": (0, tlpmod.TYPE_CFG0), "CfgRd1": (0, tlpmod.TYPE_CFG1)}


# =============================================================================
# Completer data
# =============================================================================

def mem_byte(address):
    return ((address * 0x9E3779B1) >> 11 ^ address >> 37 ^ address) & 0xFF


def io_byte(offset):
    return (offset * 73 + 0x5A) & 0xFF


def cfg_byte(target, register):
    return (target * 31 + register * 7 + 0x33) & 0xFF


def read_byte(cfg, window, address):
    """The byte that the completer returns for an AXI address of a window."""
    if window == "mem":
        return mem_byte((address + (cfg.mem_offset & ~0xFFF)) % TOP)
    if window == "io":
        return io_byte((address - cfg.io_base) & 0xFFFF_FFFF)
    offset = address - cfg.ecam_base
    return cfg_byte(offset >> 12 & 0xFFFF, offset & 0xFFF)


# =============================================================================
# Bursts and their expected outcome
# =============================================================================

@dataclasses.dataclass
class Burst:
    """One AXI slave burst and what the model gives for it."""

    write: bool
    address: int
    beats: int
    size: int = 7
    tc: int = 0
    holes: tuple = ()
    note: str = ""
    window: object = None
    settled: bool = True
    requests: list = dataclasses.field(default_factory=list)
    response: int = tl.AXI_OKAY
    data: bytes = b""
    operation: object = None

    @property
    def last(self):
        return outbound.burst_last_byte(self.address, self.beats, self.size)

    @property
    def length(self):
        return self.last - self.address + 1

    def payload(self):
        return pattern(self.address & 0xFF ^ self.beats, self.length)

    def strobes(self):
        """W strobes of each beat, on the bus lanes, with the holes cleared."""
        width = 1 << self.size
        out = []
        beat_address = self.address
        for _ in range(self.beats):
            start = beat_address % BEAT
            end = (beat_address & ~(width - 1)) % BEAT + width
            mask = ((1 << end) - 1) & ~((1 << start) - 1)
            for hole in self.holes:
                if beat_address <= hole < beat_address - start + end:
                    mask &= ~(1 << (hole % BEAT))
            out.append(mask)
            beat_address = (beat_address & ~(width - 1)) + width
        return out

    def beat_bytes(self):
        data = self.payload()
        lanes = []
        beat_address = self.address
        width = 1 << self.size
        for _ in range(self.beats):
            line = bytearray(BEAT)
            end = (beat_address & ~(width - 1)) + width
            for address in range(beat_address, end):
                line[address % BEAT] = data[address - self.address]
            lanes.append(bytes(line))
            beat_address = end
        return outbound.axi_write_beat_bytes(self.address, lanes, self.strobes(), self.size)

    def describe(self):
        kind = "write" if self.write else "read"
        return (f"{kind} {self.address:#x}..{self.last:#x} size {self.size} beats {self.beats}"
                f"{' ' + self.note if self.note else ''}")


def expect(cfg, burst):
    """Fill in the model's window, requests, response and read data of a burst."""
    burst.window = outbound.decode_burst(cfg, burst.address, burst.last)
    burst.settled = outbound.decode_burst_settled(cfg, burst.address, burst.last)
    tc = burst.tc if burst.window == "mem" else 0
    if burst.window is None:
        burst.requests, burst.response, burst.data = [], tl.AXI_DECERR, b""
    elif burst.write:
        burst.requests = outbound.write_requests(cfg, burst.window, burst.beat_bytes(), burst.size, tc)
        burst.response, burst.data = tl.AXI_OKAY, b""
    else:
        burst.requests = outbound.read_requests(cfg, burst.window, burst.address, burst.beats,
                                                burst.size, tc)
        burst.response = tl.AXI_OKAY
        burst.data = bytes(read_byte(cfg, burst.window, a)
                           for a in range(burst.address, burst.last + 1))
    return burst


def legal(burst):
    """AXI allows the burst: inside 4 KiB, at most 256 beats, below 2^64."""
    return (0 <= burst.address and burst.last < TOP and burst.beats <= 256
            and burst.address // PAGE == burst.last // PAGE)


def stream_of(request):
    if request.kind in READ_KINDS:
        return "read"
    return "np write" if request.kind in NON_POSTED_WRITES else "posted"


# =============================================================================
# Harness
# =============================================================================

class WindowTb(VcTb):
    """The VC harness with a completer for every outbound request and an APB log."""

    def __init__(self, dut, seed, **args):
        args.setdefault("slave_backpressure", False)
        super().__init__(dut, seed=seed, **args)
        self.requests = []
        self.apb_writes = []
        self.stalls = {"ar": 0, "aw": 0}
        self.log_pins = False
        self.request_filter = self._complete
        for channel in (self.axi.write_if.aw_channel, self.axi.write_if.w_channel,
                        self.axi.read_if.ar_channel):
            channel.queue_occupancy_limit = -1
        self._strobe_masks = []
        w_send = self.axi.write_if.w_channel.send

        async def masked(beat):
            if self._strobe_masks:
                beat.wstrb = int(beat.wstrb) & self._strobe_masks.pop(0)
            await w_send(beat)
        self.axi.write_if.w_channel.send = masked

    # the completer
    def _complete(self, raw, head):
        request = outbound.request_of(head)
        if request.kind == "other":
            return False
        self.requests.append((self.cycle, request))
        if request.kind in NON_POSTED_WRITES + READ_KINDS[1:]:
            self.tags.issued(head.tag)
        root = head.requester_id
        if request.kind == "MRd":
            def memory(address, count):
                return bytes(mem_byte((address + k) % TOP) for k in range(count))
            for cpl in tl.completions_for_read(head, memory, EP_ID):
                self.partner.send_tlp(cpl)
        elif request.kind == "IORd":
            data = bytes(io_byte(request.address + k) for k in range(4))
            self.partner.send_tlp(tl.completion(EP_ID, tlpmod.CPL_SC, 4, root, head.tag, 0, data))
        elif request.kind in ("CfgRd0", "CfgRd1"):
            data = bytes(cfg_byte(request.target, request.address + k) for k in range(4))
            self.partner.send_tlp(tl.completion(EP_ID, tlpmod.CPL_SC, 4, root, head.tag, 0, data))
        elif request.kind in NON_POSTED_WRITES:
            self.partner.send_tlp(tl.completion(EP_ID, tlpmod.CPL_SC, 4, root, head.tag, 0))
        return True

    # pins, logged in the same loop and cycle count as the slave handshakes
    def _watch_slave(self, dut, cycle):
        super()._watch_slave(dut, cycle)
        if (int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value)
                and int(dut.apb_pwrite.value)):
            self.apb_writes.append((cycle, int(dut.apb_paddr.value), int(dut.apb_pwdata.value)))
            if self.log_pins:
                self.log.info("cycle %d: APB write access %#05x", cycle, self.apb_writes[-1][1])
        if self.log_pins and int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            self.log.info("cycle %d: AR handshake", cycle)
        if self.log_pins and int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            self.log.info("cycle %d: AW handshake", cycle)
        if int(dut.s_axi_arvalid.value) and not int(dut.s_axi_arready.value):
            self.stalls["ar"] += 1
        if int(dut.s_axi_awvalid.value) and not int(dut.s_axi_awready.value):
            self.stalls["aw"] += 1

    # windows
    async def program(self, **fields):
        """Write window registers, 64-bit ones as LO then HI, and follow them in the model."""
        for name, value in fields.items():
            if name in REG_LO:
                await self.write_reg(REG_LO[name], value & 0xFFFF_FFFF)
                await self.write_reg(REG_LO[name] + 4, value >> 32)
            setattr(self.cfg, name, value)
        if "ecam_buses" in fields or "secondary_bus" in fields:
            await self.write_reg(REG_ECAM_BUS, self.cfg.ecam_buses | self.cfg.secondary_bus << 8)

    async def layout(self, mem=None, io=None, ecam=None, offset=None):
        """Place the windows; each is (first, last) and ECAM is (base, buses)."""
        fields = {}
        if mem is not None:
            fields.update(mem_base=mem[0], mem_limit=mem[1])
        if io is not None:
            fields.update(io_base=io[0], io_limit=io[1])
        if ecam is not None:
            fields.update(ecam_base=ecam[0], ecam_buses=ecam[1])
        if offset is not None:
            fields.update(mem_offset=offset)
        await self.program(**fields)

    # traffic
    def issue(self, burst):
        """Start a burst on the AXI slave and return it."""
        if burst.write:
            self._strobe_masks.extend(burst.strobes())
            burst.operation = self.axi.init_write(burst.address, burst.payload(), size=burst.size,
                                                  user=burst.tc)
        else:
            burst.operation = self.axi.init_read(burst.address, burst.length, size=burst.size,
                                                 user=burst.tc)
        return burst

    def outcome(self, burst):
        """(response, read data) of a finished burst."""
        result = burst.operation.data
        return result.resp, b"" if burst.write else bytes(result.data)

    async def settle(self, start=None, expected=0, limit=5_000):
        """Wait for the expected requests at the link, for any extra ones, then for quiet.

        A posted write is answered once its TLPs are queued, so the B
        response alone does not mean they have been sent. A shortfall is
        left to the comparison to report.
        """
        if start is not None:
            for _ in range(limit):
                if len(self.requests) - start >= expected:
                    break
                await self.cycles(1)
        await self.cycles(64)
        await self.wait_for(lambda: not self.partner.tl_queue and not self.partner.vc1.queue,
                            50_000, "partner queues")
        await self.quiesce()


def check_group(tb, bursts, seen, errors):
    """Responses, read data and the requests at the link against the model.

    The requests of each stream (reads, posted writes, non-posted writes)
    and VC must come in the order of their bursts.
    """
    for burst in bursts:
        response, data = tb.outcome(burst)
        if response != burst.response:
            errors.append(f"{burst.describe()}: response {response}, expected {burst.response} "
                          f"(window {burst.window})")
        elif burst.response == tl.AXI_OKAY and not burst.write and data != burst.data:
            errors.append(f"{burst.describe()}: read data differs from the completer's")
    for key in sorted({(stream_of(r), tb.cfg.vc_of(r.tc) or 0) for b in bursts for r in b.requests}
                      | {(stream_of(r), tb.cfg.vc_of(r.tc) or 0) for r in seen}):
        want = [(b, r) for b in bursts for r in b.requests
                if (stream_of(r), tb.cfg.vc_of(r.tc) or 0) == key]
        got = [r for r in seen if (stream_of(r), tb.cfg.vc_of(r.tc) or 0) == key]
        for index, ((burst, request), observed) in enumerate(zip(want, got)):
            if request != observed:
                errors.append(f"{key[0]} VC{key[1]} request {index} of {burst.describe()}: "
                              f"expected {short(request)}, got {short(observed)}")
                break
        else:
            if len(want) != len(got):
                extra = got[len(want):len(want) + 1] or [r for _, r in want[len(got):len(got) + 1]]
                errors.append(f"{key[0]} VC{key[1]}: {len(got)} requests at the link, "
                              f"{len(want)} expected, first extra or missing {short(extra[0])}")


def short(request):
    text = (f"{request.kind} {request.address:#x} {request.dws} DW BE {request.first_be:x}/"
            f"{request.last_be:x}{' 4DW' if request.four_dw else ''} TC{request.tc}")
    if request.target:
        text += f" ID {request.target:#06x}"
    if request.data:
        text += f" {len(request.data)} bytes from {request.data[0][0]:#x}"
    return text


async def run_group(tb, bursts, errors):
    start = len(tb.requests)
    for burst in bursts:
        tb.issue(burst)
    for burst in bursts:
        await burst.operation.wait()
    await tb.settle(start, sum(len(b.requests) for b in bursts))
    check_group(tb, bursts, [r for _, r in tb.requests[start:]], errors)
    tb.scoreboard.checks += 1


def finish(tb, errors, cap=40):
    tb.check_exactly_one_outcome()
    tb.scoreboard.errors.extend(errors[:cap])
    if len(errors) > cap:
        tb.scoreboard.error(f"{len(errors) - cap} further misses")
    tb.final_check()


# =============================================================================
# 1. Window edges
# =============================================================================

SHAPES = ((0, 1), (7, 1), (2, 2), (7, 2), (1, 7), (3, 16), (0, 256), (4, 2), (5, 3),
          (6, 9), (7, 32), (2, 1), (1, 2), (6, 1), (4, 8), (3, 5), (5, 1), (4, 256), (5, 128))


def edge_bursts(points, rng, small):
    """Bursts whose first or last byte is each point, across sizes and lengths.

    small keeps I/O and ECAM bursts to 128 bytes, because each of their DWs
    is a request of its own.
    """
    out = []
    turn = 0
    for point in points:
        for end in ("first", "last"):
            for _ in range(3):
                for _ in range(len(SHAPES)):
                    size, beats = SHAPES[turn % len(SHAPES)]
                    turn += 1
                    width = 1 << size
                    if small and beats * width > BEAT:
                        continue
                    if end == "first":
                        address = point
                    elif (point + 1) % width:
                        continue
                    else:
                        address = point + 1 - beats * width + rng.randrange(width)
                    burst = Burst(rng.random() < 0.5, address, beats, size,
                                  note=f"{end} byte at {point:#x}")
                    if legal(burst):
                        out.append(burst)
                        break
    return out


def add_holes(bursts, rng):
    """Clear strobes of some memory writes of two or more DWs."""
    for burst in bursts:
        if burst.write and burst.window == "mem" and burst.length >= 8 and rng.random() < 0.3:
            count = rng.randint(1, 3)
            burst.holes = tuple(rng.randrange(burst.address, burst.last + 1) for _ in range(count))
            burst.note += " strobe holes"


def points_of(span):
    first, last = span
    return [p for p in (first - 1, first, first + 1, last - 1, last, last + 1) if 0 <= p < TOP]


async def edges_of_layout(tb, layout, windows, errors, groups=6):
    await tb.layout(**layout)
    rng = tb.rng
    cfg = tb.cfg
    bursts = []
    for window in windows:
        span = outbound.window_range(cfg, window)
        bursts += edge_bursts(points_of(span), rng, small=window != "mem")
    for burst in bursts:
        expect(cfg, burst)
    add_holes(bursts, rng)
    for burst in bursts:
        expect(cfg, burst)
    settled = [b for b in bursts if b.settled]
    unsettled = [b for b in bursts if not b.settled]
    for index in range(0, len(settled), groups):
        await run_group(tb, settled[index:index + groups], errors)

    # Bursts that the two readings of overlapping windows send to different
    # places are run alone and only logged.
    for burst in unsettled:
        start = len(tb.requests)
        tb.issue(burst)
        await burst.operation.wait()
        await tb.settle()
        response, _ = tb.outcome(burst)
        kinds = sorted({r.kind for _, r in tb.requests[start:]})
        tb.log.info("overlap reading not fixed by the specification: %s got response %d, "
                    "requests %s", burst.describe(), response, kinds)
    tb.cover["window_edge_bursts"] += len(bursts) - len(unsettled)
    tb.cover["window_edge_decerr"] += sum(1 for b in bursts if b.window is None)
    tb.log.info("layout %s: %d bursts, %d DECERR, %d not fixed", sorted(layout), len(bursts),
                sum(1 for b in bursts if b.window is None), len(unsettled))
    return len(bursts)


HIGH = 0x0000_0123_4000_0000
NEAR_TOP = TOP - 0x40_0000
FAR = 0x0000_7000_0000_0000


def solo_layouts():
    """Each window alone at odd bounds above 4 GiB and at the top of the address space.

    The other windows are moved far away, so every edge meets a hole.
    """
    away_io = (FAR, FAR + 0xFFFF)
    away_ecam = (FAR + 0x100_0000, 1)
    away_mem = (FAR + 0x200_0000, FAR + 0x200_0FFF)
    return [
        ("memory high", ("mem",), dict(mem=(HIGH + 0x0F3D, HIGH + 0x2_7A56), io=away_io, ecam=away_ecam,
                             offset=0x0000_0800_0000_0000 - HIGH)),
        ("memory top", ("mem",), dict(mem=(NEAR_TOP + 0x1_0203, TOP - 1), io=away_io, ecam=away_ecam,
                            offset=(0x1_0000_0000 - 0x20_0000 - NEAR_TOP) % TOP)),
        ("io high", ("io",), dict(mem=away_mem, io=(HIGH + 0x10_0040, HIGH + 0x10_7F3E), ecam=away_ecam)),
        ("io top", ("io",), dict(mem=away_mem, io=(TOP - 0x8000, TOP - 1), ecam=away_ecam)),
        ("ecam high", ("cfg",), dict(mem=away_mem, io=away_io, ecam=(HIGH + 0x300_0000, 3))),
        ("ecam top", ("cfg",), dict(mem=away_mem, io=away_io, ecam=(TOP - MIB, 1))),
    ]


def joined_layouts():
    """All three windows at once: touching, and overlapping."""
    base = 0x0000_0456_0000_0000
    touching = dict(mem=(base + 0x0123, base + 0x8_0A3F), io=(base + 0x8_0A40, base + 0x8_4A7F),
                    ecam=(base + 0x8_4A80, 2), offset=0)
    overlapping = dict(mem=(base + 0x2_0C00, base + 0x4_17FF), io=(base + 0x4_0000, base + 0x4_FFF7),
                       ecam=(base + 0x4_8000, 1), offset=0x10_0000_0000)
    return [("touching", outbound.WINDOWS, touching), ("overlapping", outbound.WINDOWS, overlapping)]


async def edge_test(dut, seed, layouts):
    tb = WindowTb(dut, seed=seed, budget=2_000_000)
    await tb.reset()
    await tb.bring_up()
    errors = []
    total = 0
    for name, windows, layout in layouts:
        before = len(errors)
        total += await edges_of_layout(tb, layout, windows, errors)
        if len(errors) > before:
            errors.insert(before, f"layout {name}:")
    tb.log.info("%d edge bursts, %d misses", total, len(errors))
    finish(tb, errors)


@cocotb.test()
async def window_edges_each_window(dut):
    """Each window alone: bursts on, below and above its base and limit, above 4 GiB and near 2^64."""
    await edge_test(dut, 1301, solo_layouts())


@cocotb.test()
async def window_edges_joined_windows(dut):
    """Touching and overlapping windows: straddles between windows, priority in the overlap."""
    await edge_test(dut, 1302, joined_layouts())


# =============================================================================
# 2. Window registers written next to a handshake of another window
# =============================================================================

# A window register written while a request uses that window is input that
# the Register Map (section 1) forbids, so only requests of the other windows
# are run here. Such a request must be decoded exactly as without the write.

CHANGE_BASE = 0x0000_0030_0000_0000
CHANGE_LAYOUT = dict(mem=(CHANGE_BASE, CHANGE_BASE + 0x1_FFFF),
                     io=(CHANGE_BASE + 0x2_0000, CHANGE_BASE + 0x2_FFFF),
                     ecam=(CHANGE_BASE + 0x10_0000, 2), offset=0x0000_0010_0000_0000)

# window, address, bytes, size
CHANGE_REQUESTS = {
    "mem low":   ("mem", CHANGE_BASE + 0x100,     64,  6),
    "mem high":  ("mem", CHANGE_BASE + 0x1_FF00,  256, 7),
    "io first":  ("io",  CHANGE_BASE + 0x2_0000,  4,   2),
    "io last":   ("io",  CHANGE_BASE + 0x2_FFF8,  8,   2),
    "cfg bus 0": ("cfg", CHANGE_BASE + 0x10_0010, 4,   2),
    "cfg bus 1": ("cfg", CHANGE_BASE + 0x20_0FFC, 4,   2),
}
MEM_REQUESTS = ("mem low", "mem high")
IO_REQUESTS = ("io first", "io last")
CFG_REQUESTS = ("cfg bus 0", "cfg bus 1")

# register, new 32-bit value, probe read that tells the old value from the new, requests
MEM_BOUND_CHANGES = (
    (0x048, 0x0001_0FFF, CHANGE_BASE + 0x1_8000,  IO_REQUESTS + CFG_REQUESTS),
    (0x048, 0x000F_FFFF, CHANGE_BASE + 0x2_0040,  CFG_REQUESTS),
    (0x04C, 0x0000_002F, CHANGE_BASE + 0x100,     IO_REQUESTS + CFG_REQUESTS),
    (0x040, 0x0001_0000, CHANGE_BASE + 0x100,     IO_REQUESTS + CFG_REQUESTS),
    (0x044, 0x0000_002F, 0x0000_002F_8000_0000,   IO_REQUESTS + CFG_REQUESTS),
)
MEM_OFFSET_CHANGES = (
    (0x050, 0x0123_4000, CHANGE_BASE + 0x200,     IO_REQUESTS + CFG_REQUESTS),
    (0x054, 0xFFFF_FFD0, CHANGE_BASE + 0x200,     IO_REQUESTS + CFG_REQUESTS),
)
IO_CHANGES = (
    (0x058, 0x0002_0800, CHANGE_BASE + 0x2_0900,  MEM_REQUESTS + CFG_REQUESTS),
    (0x058, 0x0001_0000, CHANGE_BASE + 0x2_0100,  ("mem low",) + CFG_REQUESTS),
    (0x060, 0x000F_FFFF, CHANGE_BASE + 0x8_0000,  MEM_REQUESTS + CFG_REQUESTS),
    (0x060, 0x0002_0FFF, CHANGE_BASE + 0x2_1000,  MEM_REQUESTS + CFG_REQUESTS),
    (0x05C, 0x0000_0031, CHANGE_BASE + 0x2_0100,  MEM_REQUESTS + CFG_REQUESTS),
    (0x064, 0x0000_0040, 0x0000_003F_0000_0000,   MEM_REQUESTS),
)
ECAM_CHANGES = (
    (0x068, 0x0003_0000, CHANGE_BASE + 0x10_0010, MEM_REQUESTS + IO_REQUESTS),
    (0x068, 0xFFF0_0000, CHANGE_BASE + 0x10_0010, MEM_REQUESTS + IO_REQUESTS),
    (0x06C, 0x0000_0031, CHANGE_BASE + 0x10_0010, MEM_REQUESTS + IO_REQUESTS),
    (0x070, 0x0000_0101, CHANGE_BASE + 0x20_0010, MEM_REQUESTS + IO_REQUESTS),
    (0x070, 0x0000_0202, CHANGE_BASE + 0x20_0010, MEM_REQUESTS + IO_REQUESTS),
    (0x070, 0x0000_01FF, CHANGE_BASE + 0x40_0010, MEM_REQUESTS + IO_REQUESTS),
)

FIELD_AT = {0x040: "mem_base", 0x048: "mem_limit", 0x050: "mem_offset", 0x058: "io_base",
            0x060: "io_limit", 0x068: "ecam_base"}

# The start delays place the register write's access phase from about 4
# cycles before to 4 cycles after the handshake.
CHANGE_DELAYS = range(-5, 4)
CHANGE_OFFSETS = range(-3, 4)


def changed(cfg, register, value):
    """The model configuration after one 32-bit window register write."""
    new = copy.copy(cfg)
    if register == REG_ECAM_BUS:
        new.ecam_buses, new.secondary_bus = value & 0xFF, value >> 8 & 0xFF
        return new
    name = FIELD_AT[register & ~4]
    shift = 32 if register & 4 else 0
    old = getattr(cfg, name)
    setattr(new, name, old & ~(0xFFFF_FFFF << shift) | value << shift)
    return new


def written_window(register):
    if register < 0x058:
        return "mem"
    return "io" if register < 0x068 else "cfg"


def holds_any(cfg, window, first, last):
    span = outbound.window_range(cfg, window)
    return span is not None and span[0] <= last and first <= span[1]


def change_burst(key, write):
    window, address, length, size = CHANGE_REQUESTS[key]
    width = 1 << size
    beats = (address % width + length + width - 1) // width
    return window, Burst(write, address, beats, size, note=key)


def check_legal(old_cfg, new_cfg, register, value, key, burst, window):
    """Stop on a table entry that the Register Map forbids or that tests nothing."""
    where = f"register {register:#05x} := {value:#x} with {key}"
    written = written_window(register)
    if written == window:
        raise AssertionError(f"{where}: the request uses the window being written")
    for cfg in (old_cfg, new_cfg):
        if holds_any(cfg, written, burst.address, burst.last):
            raise AssertionError(f"{where}: the written window holds the request")
    before = expect(old_cfg, dataclasses.replace(burst))
    after = expect(new_cfg, dataclasses.replace(burst))
    if before.window != window:
        raise AssertionError(f"{where}: the request decodes to {before.window}")
    if (before.response, before.requests, before.data) != (after.response, after.requests, after.data):
        raise AssertionError(f"{where}: the model gives the request two outcomes")


async def change_case(tb, register, value, probe, key, write, delay):
    """One request with the register write offset from it; gives (offset, errors).

    A read at the probe address then shows that the write took effect.
    """
    await tb.layout(**CHANGE_LAYOUT)
    old_cfg = copy.copy(tb.cfg)
    new_cfg = changed(old_cfg, register, value)
    window, burst = change_burst(key, write)
    check_legal(old_cfg, new_cfg, register, value, key, burst, window)
    expect(old_cfg, burst)
    probe_burst = Burst(False, probe, 1, 2, note="probe")
    if expect(old_cfg, dataclasses.replace(probe_burst)).requests == \
            expect(new_cfg, probe_burst).requests:
        raise AssertionError(f"probe {probe:#x} does not tell {register:#x} := {value:#x} from "
                             f"the old value")
    await tb.cycles(16)

    start = len(tb.requests)
    first_ar, first_aw, first_apb = len(tb.s_ar), len(tb.s_aw), len(tb.apb_writes)

    async def write_register():
        await tb.cycles(max(delay, 0))
        await tb.write_reg(register, value)

    writer = cocotb.start_soon(write_register())
    await tb.cycles(max(-delay, 0))
    tb.issue(burst)
    await burst.operation.wait()
    await writer
    await tb.settle(start, len(burst.requests))

    handshakes = tb.s_aw[first_aw:] if write else tb.s_ar[first_ar:]
    accesses = [c for c, paddr, _ in tb.apb_writes[first_apb:] if paddr == register]
    if len(handshakes) != 1 or len(accesses) != 1:
        return None, [f"{burst.describe()}: {len(handshakes)} handshakes and {len(accesses)} "
                      f"register writes seen"]
    offset = accesses[0] - handshakes[0][0]
    what = f"register {register:#05x} := {value:#x} at offset {offset:+d}"
    errors = []
    check_group(tb, [burst], [r for _, r in tb.requests[start:]], errors)
    if errors:
        return offset, [f"{what}: {errors[0]}"]

    start = len(tb.requests)
    tb.issue(probe_burst)
    await probe_burst.operation.wait()
    await tb.settle(start, len(probe_burst.requests))
    check_group(tb, [probe_burst], [r for _, r in tb.requests[start:]], errors)
    if errors:
        return offset, [f"{what}, {burst.describe()}: the write is not seen by a later read: "
                        f"{errors[0]}"]
    return offset, []


async def change_test(dut, seed, changes):
    """Register writes swept from before to after the handshake of each request.

    The offset of each run is measured at the pins, and every offset from
    3 cycles before to 3 cycles after the handshake must be met for each
    register write, request and direction.
    """
    tb = WindowTb(dut, seed=seed, budget=2_000_000, axi_backpressure=False)
    tb.log_pins = True
    await tb.reset()
    await tb.bring_up()
    errors = []
    offsets = {}
    runs = 0
    for register, value, probe, keys in changes:
        for key in keys:
            for write in (True, False):
                reached = set()
                for delay in CHANGE_DELAYS:
                    offset, misses = await change_case(tb, register, value, probe, key, write,
                                                       delay)
                    runs += 1
                    errors.extend(misses)
                    if offset is not None:
                        reached.add(offset)
                        offsets[offset] = offsets.get(offset, 0) + 1
                missing = [k for k in CHANGE_OFFSETS if k not in reached]
                if missing:
                    errors.append(f"register {register:#05x} := {value:#x} with "
                                  f"{'write' if write else 'read'} {key}: offsets {missing} "
                                  f"were never reached")
        tb.scoreboard.checks += 1
    tb.cover["window_change_runs"] += runs
    tb.log.info("%d runs, register write offsets from the handshake (count): %s", runs,
                dict(sorted(offsets.items())))
    finish(tb, errors)


@cocotb.test()
async def window_change_memory_bounds(dut):
    """MEM_BASE and MEM_LIMIT written 3 cycles before to 3 after an I/O or ECAM handshake.

    The I/O or configuration read or write must be decoded exactly as
    without the write. A write next to a request that the memory window
    holds before or after it is input that the Register Map (section 1)
    forbids and is not run.
    """
    await change_test(dut, 1303, MEM_BOUND_CHANGES)


@cocotb.test()
async def window_change_memory_offset(dut):
    """MEM_OFFSET written 3 cycles before to 3 after an I/O or ECAM handshake.

    The I/O or configuration read or write must be decoded exactly as
    without the write. MEM_OFFSET written next to a memory request is input
    that the Register Map (section 1) forbids and is not run.
    """
    await change_test(dut, 1308, MEM_OFFSET_CHANGES)


@cocotb.test()
async def window_change_io(dut):
    """IO_BASE and IO_LIMIT written 3 cycles before to 3 after a memory or ECAM handshake.

    The memory or configuration read or write must be decoded exactly as
    without the write. A write next to a request that the I/O window holds
    before or after it is input that the Register Map (section 1) forbids
    and is not run.
    """
    await change_test(dut, 1309, IO_CHANGES)


@cocotb.test()
async def window_change_ecam(dut):
    """ECAM_BASE and ECAM_BUS written 3 cycles before to 3 after a memory or I/O handshake.

    The memory or I/O read or write must be decoded exactly as without the
    write. A write next to a request that the ECAM window holds before or
    after it is input that the Register Map (section 1) forbids and is not
    run.
    """
    await change_test(dut, 1310, ECAM_CHANGES)


# =============================================================================
# 3. Back-to-back requests and read latency
# =============================================================================

STREAM_BASE = 0x0000_0789_0000_0000
STREAM_LAYOUT = dict(mem=(STREAM_BASE, STREAM_BASE + 0x7_FFFF),
                     io=(STREAM_BASE + 0x8_0000, STREAM_BASE + 0x8_FFFF),
                     ecam=(STREAM_BASE + 0x10_0000, 4), offset=(0x8000_0000 - STREAM_BASE) % TOP)


def random_burst(rng, write, tcs):
    """A burst in a random window, or out of every window."""
    pick = rng.random()
    if pick < 0.6:
        size = rng.choice((7, 7, 6, 5, 2, 0))
        width = 1 << size
        beats = rng.choice((1, 2, 4, 8, 16, 32)) if size == 7 else rng.randint(1, 32)
        address = STREAM_BASE + rng.randrange(0x7_0000) + rng.randrange(width)
        tc = rng.choice(tcs)
    elif pick < 0.9:
        size = rng.choice((2, 3, 1))
        beats = rng.randint(1, 4)
        region = rng.choice((0x8_0000, 0x10_0000 + (rng.randrange(4) << 20)))
        address = STREAM_BASE + region + 4 * rng.randrange(0x3000)
        tc = 0
    else:
        size, beats, tc = rng.choice((7, 2)), rng.randint(1, 4), rng.choice(tcs)
        address = STREAM_BASE + rng.choice((0x9_0000, 0x50_0000)) + 4 * rng.randrange(0x1000)
    burst = Burst(write, address, beats, size, tc)
    if not legal(burst):
        burst.address = burst.address & ~(PAGE - 1)
    return burst


async def stream_test(dut, seed, vc1):
    tb = WindowTb(dut, seed=seed, budget=2_000_000, axi_backpressure=False)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    tcs = (0,)
    if vc1:
        await tb.vc1_on()
        tcs = (0, TC_VC1)
    await tb.layout(**STREAM_LAYOUT)
    errors = []
    read_channel = tb.axi.read_if.r_channel
    w_channel = tb.axi.write_if.w_channel
    for round_index in range(3):
        reads = [expect(tb.cfg, random_burst(rng, False, tcs)) for _ in range(60)]
        writes = [expect(tb.cfg, random_burst(rng, True, tcs)) for _ in range(40)]
        start = len(tb.requests)

        # AR and AW offered every cycle; R and W held at first so that READY falls
        read_channel.pause = True
        w_channel.pause = True
        for read, write in zip(reads, writes + [None] * len(reads)):
            tb.issue(read)
            if write is not None:
                tb.issue(write)
        await tb.cycles(300 + 100 * round_index)
        read_channel.pause = False
        w_channel.pause = False
        for burst in reads + writes:
            await burst.operation.wait()
        await tb.settle(start, sum(len(b.requests) for b in reads + writes))
        check_group(tb, reads + writes, [r for _, r in tb.requests[start:]], errors)
        tb.scoreboard.checks += 1
    tb.log.info("READY low under VALID: AR %d cycles, AW %d cycles", tb.stalls["ar"], tb.stalls["aw"])
    if not tb.stalls["ar"] or not tb.stalls["aw"]:
        errors.append(f"READY never fell under VALID: {tb.stalls}")
    finish(tb, errors)


@cocotb.test()
async def window_stream_back_to_back(dut):
    """AR and AW every cycle over all windows with VALID held and READY stalls, VC0 only."""
    await stream_test(dut, 1304, vc1=False)


@cocotb.test()
async def window_stream_back_to_back_vc1(dut):
    """The same with VC1 negotiated and memory requests on both VCs."""
    await stream_test(dut, 1305, vc1=True)


LATENCY_READS = (
    ("MRd", STREAM_BASE + 0x1000, 2),
    ("IORd", STREAM_BASE + 0x8_0040, 2),
    ("CfgRd0", STREAM_BASE + 0x10_0000 + (1 << 20) + 0x10, 2),
    ("CfgRd1", STREAM_BASE + 0x10_0000 + (3 << 20) + (4 << 15) + 0x20, 2),
)


async def latency_test(dut, seed, vc1):
    tb = WindowTb(dut, seed=seed, budget=400_000, axi_backpressure=False, tx_rate=1.0)
    await tb.reset()
    await tb.bring_up()
    tcs = (0,)
    if vc1:
        await tb.vc1_on()
        tcs = (0, TC_VC1)
    await tb.layout(**STREAM_LAYOUT)
    errors = []
    worst = {}
    for kind, base, size in LATENCY_READS:
        for tc in tcs if kind == "MRd" else (0,):
            samples = []
            for n in range(8):
                await tb.settle()
                await tb.cycles(200)
                burst = expect(tb.cfg, Burst(False, base + 0x40 * n, 1, size, tc))
                first_ar, first_tx = len(tb.s_ar), len(tb.tx_tlps)
                start = len(tb.requests)
                tb.issue(burst)
                await burst.operation.wait()
                await tb.settle(start, len(burst.requests))
                check_group(tb, [burst], [r for _, r in tb.requests[start:]], errors)
                ar_cycle = tb.s_ar[first_ar][0]
                sent = [c for c, dw0 in tb.tx_tlps[first_tx:] if tlp_kind(dw0) == LATENCY_KINDS[kind]]
                if not sent:
                    errors.append(f"{kind} TC{tc}: no request on the LPHY")
                    continue
                samples.append(sent[0] - ar_cycle)
            tb.log.info("%s TC%d: AR to first LPHY DW %s cycles", kind, tc, samples)
            worst[(kind, tc)] = max(samples, default=None)
            if samples and max(samples) > READ_TO_PHY_MAX_CYCLES:
                errors.append(f"{kind} TC{tc} with VC1 {'enabled' if vc1 else 'disabled'}: "
                              f"3-DW read took {max(samples)} cycles to the LPHY, target "
                              f"{READ_TO_PHY_MAX_CYCLES}")
    tb.log.info("worst read latency per window: %s", worst)
    tb.scoreboard.checks += 1
    finish(tb, errors)


@cocotb.test()
async def window_read_latency_each_window(dut):
    """3-DW memory, I/O, Type 0 and Type 1 reads reach the LPHY within 10 cycles, VC1 disabled."""
    await latency_test(dut, 1306, vc1=False)


@cocotb.test()
async def window_read_latency_each_window_vc1(dut):
    """The same with VC1 negotiated and memory reads on both VCs."""
    await latency_test(dut, 1307, vc1=True)
