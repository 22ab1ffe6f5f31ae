# =============================================================================
# test_ctm_owed.py : containment bound with W beats still owed
# =============================================================================

import random

import cocotb

from frp_env.tb import EP_BAR32
from frp_model import outcomes
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import Config
from test_ctm_stream import (Request, SlaveIds, SlaveStream, check_bound, check_offer,
                             check_responses, checked_traffic, dma_writes, drain_after_restart,
                             fatal_error, hold_inbound_b, response_deadline, stream_tb_up,
                             surprise_down, through_containment)

CFG = Config()

WRITE_AREA = 0x1_0000              # endpoint offsets of the stream's memory writes
WRITE_PAGES = 48
READ_AREA = 0x8_0000               # endpoint offsets the stream only reads
READ_PAGES = 128
OUTSIDE = 0x0000_0180_0000_0000    # between the ECAM and I/O windows
TYPE0_BUS = CFG.secondary_bus
TYPE1_BUS = 3
COMPLETER = 0x0100                 # bus 1, device 0, function 0

# (beats, size) of the memory writes, 64 bytes to 4 KiB wide and 1 KiB narrow
WRITE_SHAPES = ((1, 6), (1, 7), (2, 7), (4, 7), (8, 7), (16, 7), (32, 7), (32, 7),
                (64, 4), (256, 2))
NARROW_SHAPES = ((256, 2),)
READ_LENGTHS = (4, 64, 200, 512, 1024, 4096)

# share of each address kind on both channels
KINDS = (("mem", 0.55), ("io", 0.15), ("cfg0", 0.1), ("cfg1", 0.1), ("none", 0.1))


def write_byte(address):
    return (address * 31 + (address >> 9)) & 0xFF


def dw_value(kind, address):
    return bytes((address * 7 + ord(kind[0]) + 3 * k) & 0xFF for k in range(4))


def ecam_address(bus, number):
    """Device 0 only on the secondary bus, any device further down."""
    device = 0 if bus == TYPE0_BUS else number % 32
    function = (number >> 5) % 8
    return CFG.ecam_base + (bus << 20) + (device << 15) + (function << 12) + 4 * (number % 64)


# =============================================================================
# Mixed requests
# =============================================================================

class MixedSource:
    """Memory, I/O, ECAM and out-of-window requests of mixed lengths."""

    def __init__(self, seed, shapes=WRITE_SHAPES):
        self.rng = random.Random(seed)
        self.shapes = shapes

    def kind(self, number):
        # every kind once at the start, so that a short stream has them all
        if number < len(KINDS):
            return KINDS[number][0]
        pick = self.rng.random()
        for kind, share in KINDS:
            if pick < share:
                return kind
            pick -= share
        return KINDS[-1][0]

    def dw_request(self, kind, number, write):
        if kind == "io":
            address = CFG.io_base + 4 * self.rng.randrange(0x4000)
        elif kind == "none":
            address = OUTSIDE + 4 * self.rng.randrange(0x4000)
        else:
            address = ecam_address(TYPE0_BUS if kind == "cfg0" else TYPE1_BUS, number)
        length = 4
        if write and kind != "none" and self.rng.random() < 0.3 and address % 8 == 0:
            length = 8
        data = bytes(write_byte(address + k) for k in range(length)) if write else b""
        return Request(kind, address, length, 2, data)

    def write(self, number):
        kind = self.kind(number) if len(self.shapes) > 1 else "mem"
        if kind != "mem":
            return self.dw_request(kind, number, True)
        beats, size = self.rng.choice(self.shapes)
        length = beats << size
        page = EP_BAR32 + WRITE_AREA + 0x1000 * self.rng.randrange(WRITE_PAGES)
        address = page + self.rng.randrange(0, 0x1000 - length + 1, 1 << size)
        data = bytes(write_byte(address + k) for k in range(length))
        return Request("mem", address, length, size, data)

    def read(self, number):
        kind = self.kind(number)
        if kind != "mem":
            return self.dw_request(kind, number, False)
        length = self.rng.choice(READ_LENGTHS)
        page = EP_BAR32 + READ_AREA + 0x1000 * self.rng.randrange(READ_PAGES)
        address = page + self.rng.randrange(0, 0x1000 - length + 1, 4)
        return Request("mem", address, length)


def answer_dw_requests(tb, capture):
    """The partner answers I/O and Type 0 requests SC and Type 1 requests UR."""
    def take(raw, head):
        if capture.take(raw, head):
            return True
        if head.kind not in (tlpmod.TYPE_IO, tlpmod.TYPE_CFG0, tlpmod.TYPE_CFG1):
            return False
        if head.kind == tlpmod.TYPE_CFG1:
            status, data = tlpmod.CPL_UR, b""
        else:
            status = tlpmod.CPL_SC
            data = b"" if head.has_data else dw_value("io" if head.kind == tlpmod.TYPE_IO else "cfg0",
                                                       head.address)
        tb.partner.send_tlp(tl.completion(COMPLETER, status, 4, head.requester_id,
                                          head.tag, 0, data))
        return True
    tb.request_filter = take


def expected(fill):
    """Normal response and read data of a request with the link up."""
    def expect(request, write):
        kind = request.kind
        if kind == "none":
            return tl.AXI_DECERR, None
        if kind == "cfg1":
            resp, ones = outcomes.read_response(tlpmod.CPL_UR, not write, True)
            return resp, (None if write else (b"\xFF" * 4 if ones else None))
        if write:
            return tl.AXI_OKAY, None
        if kind == "mem":
            offset = request.address - EP_BAR32
            return tl.AXI_OKAY, fill[offset:offset + request.length]
        offset = request.address - (CFG.io_base if kind == "io" else CFG.ecam_base)
        register = offset & 0xFFC if kind == "cfg0" else offset
        return tl.AXI_OKAY, dw_value(kind, register)
    return expect


# =============================================================================
# W beats held back
# =============================================================================

class Dribble:
    """WVALID held low for random stretches until stopped."""

    def __init__(self, tb, seed):
        self.channel = tb.axi.write_if.w_channel
        self.rng = random.Random(seed)
        self.running = True
        self.stop_cycle = None
        self.tb = tb
        self.channel.set_pause_generator(self._pauses())

    def _pauses(self):
        while self.running:
            for _ in range(self.rng.randint(1, 4)):
                yield False
            for _ in range(self.rng.randint(4, 48)):
                yield self.running
        while True:
            yield False

    def hold(self):
        self.channel.set_pause_generator(None)
        self.channel.pause = True

    def stop(self):
        if self.running:
            self.running = False
            self.stop_cycle = self.tb.cycle
            self.channel.set_pause_generator(None)
            self.channel.pause = False


async def stop_at_link_drop(tb, dribble):
    """Offer W without gaps from two cycles before the LPHY takes LinkUp low."""
    lphy = tb.lphy
    while dribble.running:
        if not lphy.link_up or (lphy.down_at is not None and tb.cycle >= lphy.down_at - 2):
            dribble.stop()
        await tb.cycles(1)


# =============================================================================
# Test body
# =============================================================================

async def owed_through_containment(dut, seed, trigger, held_b, shapes=WRITE_SHAPES, gaps_after_t0=False,
                                   w_held=False, inbound=True):
    tb, fill, capture = await stream_tb_up(dut, seed)
    answer_dw_requests(tb, capture)
    for offset in range(WRITE_AREA, WRITE_AREA + 0x1000 * WRITE_PAGES):
        tb.written[EP_BAR32 + offset] = write_byte(EP_BAR32 + offset)
    ids = SlaveIds(tb)
    source = MixedSource(seed, shapes)
    stream = SlaveStream(tb, ids, source.write, source.read)
    state = {"dma": inbound}
    dma = cocotb.start_soon(dma_writes(tb, seed, state))
    dribble = Dribble(tb, seed + 5)
    if w_held:
        dribble.hold()
    stream.start()
    await tb.cycles(1500)
    if held_b:
        await hold_inbound_b(tb)

    # W beats flow without gaps from the last event that can set T0 on
    on_release = None
    if gaps_after_t0:
        pass
    elif held_b:
        on_release = dribble.stop
    elif trigger is surprise_down:
        dribble.stop()
    else:
        # LinkUp falls late enough for every inbound B to come first, so
        # that LinkUp sets T0 and the W beats are still owed then
        tb.lphy.down_delay = (300, 300)
        cocotb.start_soon(stop_at_link_drop(tb, dribble))
    run = await through_containment(tb, ids, stream, trigger, held_b, on_release)
    dribble.stop()
    bound = run.bound
    name = f"containment_end_owed_{trigger.__name__}" + ("_held_b" if held_b else "")
    tb.log.info("W gaps stopped at testbench cycle %s", dribble.stop_cycle)
    tb.log.info("T0 %d from LinkUp low %d, inbound B %s and inbound R %s", bound.t0, bound.link_low,
                bound.last_b, bound.last_r)
    check_offer(ids, run)
    assert bound.owed > 0, f"no W beat owed at T0 (cycle {bound.t0}), so the second term is not exercised"
    if gaps_after_t0:
        # the bound needs W without gaps, so here only the end itself and
        # the responses are checked
        assert bound.w_gaps, "WVALID was never low with W beats owed after T0"
        tb.log.info("containment %d to %d, T0 %d, %d W beats owed, end %d cycles after T0 with "
                    "WVALID low in %d cycles of it", bound.rise, bound.fall, bound.t0, bound.owed,
                    bound.fall - bound.t0, len(bound.w_gaps))
    else:
        check_bound(tb, bound, name + ("_narrow" if shapes is NARROW_SHAPES else ""))
    await drain_after_restart(tb, ids, stream, state, dma, bound.fall)

    deadline_for = (lambda accepted: None) if gaps_after_t0 else response_deadline(bound)
    errors, counts = check_responses(ids, stream, expected(fill), deadline_for)
    tb.log.info("%d writes, %d reads in the stream, responses %s, %d write TLPs checked",
                len(stream.writes), len(stream.reads), dict(sorted(counts.items(), key=str)),
                tb.write_checks)
    assert not errors, f"{len(errors)} responses wrong: " + "; ".join(errors[:5])
    kinds = {key[1] for key in counts if key[0] == "read"}
    assert kinds == {kind for kind, _ in KINDS}, f"address kinds of the reads: {sorted(kinds)}"
    if shapes is WRITE_SHAPES:
        kinds = {key[1] for key in counts if key[0] == "write"}
        assert kinds == {kind for kind, _ in KINDS}, f"address kinds of the writes: {sorted(kinds)}"

    tb.request_filter = capture.take
    await checked_traffic(tb, capture, seed)
    tb.final_check()


@cocotb.test()
async def ctm_owed_surprise_down(dut):
    """Mixed requests, W beats held back, through a surprise link down."""
    await owed_through_containment(dut, 3611, surprise_down, held_b=False)


@cocotb.test()
async def ctm_owed_fatal_error(dut):
    """Mixed requests, W beats held back until LinkUp falls, through a fatal error."""
    await owed_through_containment(dut, 3612, fatal_error, held_b=False)


@cocotb.test()
async def ctm_owed_fatal_error_held_b(dut):
    """The same with T0 set by an inbound B held into containment."""
    await owed_through_containment(dut, 3613, fatal_error, held_b=True)


@cocotb.test()
async def ctm_owed_narrow_bursts(dut):
    """Memory writes of 256 narrow beats, every W beat held until the trigger, so the most owe at T0.

    No partner writes are sent, so that no inbound B moves T0 past LinkUp
    low while the held W beats start to flow.
    """
    await owed_through_containment(dut, 3614, surprise_down, held_b=False, shapes=NARROW_SHAPES,
                                   w_held=True, inbound=False)


@cocotb.test()
async def ctm_owed_gaps_through(dut):
    """W beats held back through the whole containment: it still ends, one response each."""
    await owed_through_containment(dut, 3615, surprise_down, held_b=False, gaps_after_t0=True)
