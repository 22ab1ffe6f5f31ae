# =============================================================================
# test_vc_negotiation.py : VC1 flow control negotiation at the top
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.dllp import Dllp

from frp_env.lphy import DLLP, Packet
from frp_env.partner import FC_KINDS, VC1_INIT1, VC1_INIT2, fc_kind
from frp_env.tb import EP_BAR32, EP_BAR64, WatchdogExpired
from frp_model import regmap
from frp_model import transaction as tl
from frp_model import vc as vcmod
from frp_model.config import (FC_CPL, FC_NP, FC_P, READ_TO_PHY_MAX_CYCLES, THROUGHPUT_MIN,
                              WRITE_TO_AXI_MAX_CYCLES, link_tlp_rate)
from test_regs_ctm import RegsTb
from test_tl_env import pattern
from test_tl_perf import HEADER_DWS, PAYLOAD, steady
from test_tl_perf import finish as perf_finish
from test_tl_perf import start as perf_start

VC0_MAP = 0x0F
VC1_MAP = 0xF0
VC0_TC = 2
VC1_TC = 5

INBOUND_VC0 = 0x20_0000
INBOUND_VC1 = 0x40_0000
EP_VC0 = 0x1_0000
EP_VC1 = 0x4_0000

NEGOTIATION_LIMIT = 20_000
PENDING_WATCH = 20_000


# =============================================================================
# Flow control DLLP filters
# =============================================================================

class FcFilter:
    """Drops or corrupts chosen flow control DLLPs on one side of the partner.

    A DLLP matches on its VC, kind ("InitFC1", "InitFC2", "UpdateFC") and
    FC type. The filter acts while active and, when limit is given, on that
    many DLLPs only. Every other packet passes.
    """

    def __init__(self, vc=1, kinds=FC_KINDS, fc_types=(FC_P, FC_NP, FC_CPL), action="drop",
                 limit=None, active=True):
        self.vc = vc
        self.kinds = set(kinds)
        self.fc_types = set(fc_types)
        self.action = action
        self.limit = limit
        self.active = active
        self.count = 0
        self.seen = 0
        self.seen_cycles = []
        self.cycles = []

    def matches(self, packet):
        if packet.kind != DLLP or len(packet.data) < 4:
            return False
        dllp = Dllp.unpack(packet.data[:4])
        kind, fc_type = fc_kind(dllp)
        return kind in self.kinds and fc_type in self.fc_types and dllp.vc == self.vc

    def __call__(self, packet, partner):
        if not self.matches(packet):
            return [packet]
        self.seen += 1
        self.seen_cycles.append(partner.cycle)
        if not self.active or (self.limit is not None and self.count >= self.limit):
            return [packet]
        self.count += 1
        self.cycles.append(partner.cycle)
        if self.action == "drop":
            return []
        if self.action == "repeat":
            return [packet, packet]
        return [Packet(DLLP, partner._corrupt(packet.data, 0, 6), note="corrupted")]


def chain(*filters):
    def run(packet, partner):
        packets = [packet]
        for item in filters:
            packets = [out for one in packets for out in item(one, partner)]
        return packets
    return run


# =============================================================================
# Harness steps
# =============================================================================

async def start(dut, seed, budget=300_000, **args):
    tb = RegsTb(dut, seed=seed, budget=budget, **args)
    await tb.reset()
    await tb.bring_up()
    return tb


def model_channel(tb):
    """Reference VC1 state of the block, driven by the test's own events."""
    channel = vcmod.Vc1Channel()
    if tb.dl_up:
        channel.entered_dl_active()
    return channel


async def expect_status(tb, what, ready, pending, state, idle=True):
    status = await tb.vc_status()
    want = {"ready": ready, "pending": pending, "state": state, "idle": idle}
    got = {key: status[key] for key in want}
    assert got == want, f"{what}: VC_STATUS {status['value']:#x} reads {got}, expected {want}"


async def expect_pending_held(tb, cycles, state=vcmod.FC_INIT1, poll=64):
    """VC_STATUS shows Negotiation Pending in the given state for a number of cycles."""
    end = tb.cycle + cycles
    while tb.cycle < end:
        await expect_status(tb, f"cycle {tb.cycle}", False, True, state)
        await tb.cycles(poll)


def partner_on_block_maps(tb, at=None):
    tb.partner_enable_vc1(at=at, vc0_map=VC0_MAP, vc1_map=VC1_MAP)


async def vc_traffic(tb, seed, count=24, tcs=(0, VC0_TC, VC1_TC), reads=4):
    """Writes both ways and read-backs on each TC, each checked against what was sent."""
    # The link-loss scoreboard takes outbound writes one at a time in issue order.
    board = tb.scoreboard
    operations = []
    for tc in tcs:
        vc = tb.cfg.vc_of(tc)
        base = EP_VC1 if vc == vcmod.VC1 else EP_VC0
        inbound = INBOUND_VC1 if vc == vcmod.VC1 else INBOUND_VC0
        for n in range(count):
            size = 4 * (1 + (n * 13 + tc) % 64)
            address = EP_BAR32 + base + 0x1000 * tc + 0x100 * (n % 16)
            data = pattern(seed + 97 * tc + n, size)
            tb.partner_write(inbound + 0x1000 * tc + 0x100 * n,
                             pattern(seed + 31 * tc + n, 4 * (1 + n % 32)), tc=tc)
            if board.link_loss:
                index = board.outbound.write_issued(address, data, tc)
                write = tb.axi_write_unchecked(address, data, tc=tc)
                await write.wait()
                board.outbound.response(index, write.data.resp)
                assert write.data.resp == tl.AXI_OKAY, f"write response {write.data.resp}"
            else:
                operations.append(tb.axi_write(address, data, tc=tc))
    for operation in operations:
        await operation.wait()
        assert operation.data.resp == tl.AXI_OKAY, f"write response {operation.data.resp}"

    # read back what the last writes of each TC left in endpoint memory
    for tc in tcs:
        vc = tb.cfg.vc_of(tc)
        base = EP_VC1 if vc == vcmod.VC1 else EP_VC0
        for n in range(reads):
            address = EP_BAR64 + base + 0x800 * tc + 0x40 * n
            data = pattern(seed + 7 * tc + n, 64)
            index = board.outbound.write_issued(address, data, tc) if board.link_loss else None
            write = (tb.axi_write_unchecked if board.link_loss else tb.axi_write)(address, data, tc=tc)
            await write.wait()
            if index is not None:
                board.outbound.response(index, write.data.resp)
            assert write.data.resp == tl.AXI_OKAY, f"write response {write.data.resp}"
            read = tb.axi_read(address, 64, tc=tc)
            await read.wait()
            assert read.data.resp == tl.AXI_OKAY, f"TC{tc} read response {read.data.resp}"
            assert bytes(read.data.data) == data, f"TC{tc} read at {address:#x} returned other data"


async def settle(tb, limit=100_000):
    await tb.wait_for(tb.inbound_done, limit, "inbound writes on AXI")
    await tb.wait_for(tb.outbound_done, limit, "outbound writes at the partner")
    await tb.quiesce(limit)


async def closing_checks(tb, errors_before=None, allowed=()):
    """Scoreboard, and no error counted apart from the allowed ones."""
    await settle(tb)
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    if errors_before is not None:
        after = await tb.error_counts()
        changed = {e: after[e] - errors_before[e] for e in range(len(after))
                   if after[e] != errors_before[e] and e not in allowed}
        assert not changed, f"error counts changed: {changed}"
    tb.final_check()


async def negotiated_with_traffic(tb, seed):
    channel_state = vcmod.NEGOTIATED
    await tb.wait_vc1_negotiated(NEGOTIATION_LIMIT)
    await expect_status(tb, "negotiated", True, False, channel_state)
    await vc_traffic(tb, seed)
    assert tb.partner.stats["rx_vc1_tlp"] > 0 and tb.partner.stats["tx_vc1_tlp"] > 0, \
        f"no VC1 TLP moved: {dict(tb.partner.stats)}"


# =============================================================================
# Enable order
# =============================================================================

@cocotb.test()
async def vc1_block_enables_first(dut):
    """The block enables VC1 and waits in FC_INIT1 until the partner enables it 4000 cycles later."""
    tb = await start(dut, 8101)
    before = await tb.error_counts()
    channel = model_channel(tb)
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    channel.enable()
    await expect_pending_held(tb, 4000, channel.state)
    partner_on_block_maps(tb)
    await negotiated_with_traffic(tb, 8101)
    await closing_checks(tb, before)


@cocotb.test()
async def vc1_partner_enables_first(dut):
    """The partner enables VC1 first: its InitFCs are discarded and counted until the block enables."""
    tb = await start(dut, 8102)
    before = await tb.error_counts()
    sent = FcFilter(vc=1, active=False)
    tb.partner.tx_filter = sent
    counter = vcmod.VcDiscardCounter()
    await tb.set_vc_maps(VC0_MAP, VC1_MAP)
    partner_on_block_maps(tb)
    await tb.wait_for(lambda: sent.seen >= 9, 4000, "three VC1 InitFC1 sets from the partner")
    await expect_status(tb, "disabled", False, False, vcmod.NOT_IN_USE)

    # The enable is written between two InitFC1 sets of the partner, which
    # come FC_RESEND cycles apart, so no DLLP is in flight across it.
    await tb.wait_for(lambda: sent.seen % 3 == 0 and tb.cycle - sent.seen_cycles[-1] >= 50,
                      1000, "gap between InitFC1 sets")
    assert tb.cycle - sent.seen_cycles[-1] < tb.partner.fc_resend - 50, "enable not placed between two sets"
    low = sent.seen
    counter.received(vcmod.VC1, False, low)
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    assert sent.seen == low, "a partner VC1 DLLP was sent during the enable write"
    discarded = await tb.vc_discard()
    assert discarded == counter.count, f"VC_DISCARD {discarded}, expected {counter.count}"

    # VC_DISCARD is RC, cleared by a write and kept by a read (Register Map, sections 1 and 8.5)
    assert await tb.vc_discard() == discarded, "VC_DISCARD changed by its read"
    await tb.clear_vc_discard()
    await negotiated_with_traffic(tb, 8102)
    assert await tb.vc_discard() == 0, "VC_DISCARD not cleared by its write, or counting a negotiated VC1"
    await closing_checks(tb, before)


@cocotb.test()
async def vc1_same_cycle(dut):
    """Both sides enable VC1 in one cycle."""
    tb = await start(dut, 8103)
    before = await tb.error_counts()
    await tb.set_vc_maps(VC0_MAP, VC1_MAP)
    tb.partner.set_vc_map(VC0_MAP, VC1_MAP)
    cycles = {}

    async def partner_at_access():
        while not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
            await RisingEdge(dut.clk_i)
        cycles["access"] = tb.cycle
        tb.partner.enable_vc1()
        cycles["partner"] = tb.cycle
    watcher = cocotb.start_soon(partner_at_access())
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    await watcher
    tb.log.info("APB access at cycle %d, partner enabled at cycle %d", cycles["access"], cycles["partner"])
    await negotiated_with_traffic(tb, 8103)
    await closing_checks(tb, before)


@cocotb.test()
async def vc1_partner_never(dut):
    """The partner never enables VC1: pending stays set, VC1 requests get DECERR in ID order, VC0 at full rate."""
    tb, stream = await perf_start(dut, 8104)
    channel = model_channel(tb)
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    channel.enable()
    await expect_pending_held(tb, PENDING_WATCH // 2, channel.state)
    before = await tb.error_counts()

    # reads and writes on one ID, alternating a negotiated and an unnegotiated TC
    order = {"write": vcmod.ResponseOrder("write"), "read": vcmod.ResponseOrder("read")}
    operations = []
    decerr = 0
    for n in range(32):
        tc = VC1_TC if n % 2 else VC0_TC
        _, immediate, _ = vcmod.axi_request(tb.cfg.tc_map(), channel.ready, tc)
        allowed = {immediate} if immediate is not None else {tl.AXI_OKAY}
        decerr += immediate is not None
        address = EP_BAR32 + EP_VC0 + 0x100 * n
        data = pattern(8104 + n, 4 * (1 + n % 16))
        order["write"].request(3, allowed, f"write {n} on TC{tc}")
        order["read"].request(3, allowed, f"read {n} on TC{tc}")
        if immediate is None:
            operations.append(("write", tb.axi_write(address, data, tc=tc, awid=3)))
        else:
            operations.append(("write", tb.axi_write_unchecked(address, data, tc=tc, awid=3)))
        operations.append(("read", tb.axi_read(address, len(data), tc=tc, arid=3)))
    for kind, operation in operations:
        await operation.wait()
        order[kind].response(tb.cycle, 3, operation.data.resp)
    for kind in order:
        assert not order[kind].errors, f"{kind} responses: {order[kind].errors[:4]}"
        assert order[kind].checked == 32, f"{order[kind].checked} {kind} responses checked"
    unmapped = await tb.error_count(vcmod.ERR_VC_UNMAPPED) - before[vcmod.ERR_VC_UNMAPPED]
    assert unmapped == 2 * decerr, f"VC_UNMAPPED counted {unmapped}, expected {2 * decerr}"
    await expect_status(tb, "after the VC1 requests", False, True, channel.state)

    # VC0 throughput both ways, as the release 1.0 throughput test measures it
    out_rate, in_rate, cycles = await steady(tb, stream, 1000)
    link = link_tlp_rate(PAYLOAD, HEADER_DWS)
    share = min(out_rate, in_rate) / link
    tb.log.info("VC0 with VC1 pending: outbound %.4f, inbound %.4f TLP per cycle over %d cycles, "
                "%.3f of the link rate", out_rate, in_rate, cycles, share)
    await perf_finish(tb)

    # VC0 latencies with nothing else in flight
    latency, read = await tb.measure_read_latency(EP_BAR32 + EP_VC0 + 0x8000, 4, tc=VC0_TC)
    await read.wait()
    write_latency = await tb.measure_write_latency(INBOUND_VC0 + 0x8_0000, pattern(1, 64), tc=VC0_TC)
    tb.log.info("VC0 read to the LPHY %d cycles, write to AWVALID %d cycles", latency, write_latency)
    await expect_pending_held(tb, 2000, channel.state)
    assert tb.partner.stats["vc1_fc_discarded"] > 0, "the partner saw no VC1 DLLP from the block"
    assert tb.partner.stats["rx_vc1_tlp"] == 0, "VC1 TLP from the block with the partner's VC1 off"
    await closing_checks(tb, before, allowed=(vcmod.ERR_VC_UNMAPPED,))
    assert share >= THROUGHPUT_MIN, f"VC0 throughput {share:.3f} of the link rate, target {THROUGHPUT_MIN}"
    assert latency <= READ_TO_PHY_MAX_CYCLES, f"VC0 read latency {latency}, target {READ_TO_PHY_MAX_CYCLES}"
    assert write_latency <= WRITE_TO_AXI_MAX_CYCLES, \
        f"VC0 inbound write latency {write_latency}, target {WRITE_TO_AXI_MAX_CYCLES}"


# =============================================================================
# VC_STATUS straight after VC_CTRL writes
# =============================================================================

async def status_after_write(tb, write, what):
    """VC_STATUS from a read whose setup phase is the cycle after a VC_CTRL write took effect."""
    await write()
    status = await tb.vc_status()

    # the monitor records each transfer one edge after the master returns
    await tb.cycles(2)
    ends = {(entry[1], entry[2]): entry[0] for entry in tb.apb_log[-4:]}
    write_end = ends.get((1, vcmod.REG_VC_CTRL))
    read_end = ends.get((0, vcmod.REG_VC_STATUS))
    assert write_end is not None and read_end == write_end + 2, \
        f"{what}: VC_STATUS read not back to back with the VC_CTRL write ({write_end}, {read_end})"
    return status["value"]


@cocotb.test()
async def vc1_status_at_once(dut):
    """VC_STATUS read right after each enable and idle disable, with the link down, in FC_INIT1 and negotiated."""
    tb = RegsTb(dut, seed=8151, budget=200_000)
    await tb.reset()
    await tb.cycles(20)
    before = await tb.error_counts()
    channel = vcmod.Vc1Channel()

    async def expect_after(write, what):
        value = await status_after_write(tb, write, what)
        want = channel.status()
        assert value == want, f"{what}: VC_STATUS {value:#x}, expected {want:#x}"

    # link down: pending, VC1 not in use
    channel.enable()
    await expect_after(lambda: tb.enable_vc1(VC0_MAP, VC1_MAP), "enabled with the link down")
    await tb.cycles(100)
    await expect_status(tb, "link still down", False, True, channel.state)
    await tb.bring_up()
    channel.entered_dl_active()
    await expect_status(tb, "after DL_Up", False, True, vcmod.FC_INIT1)

    # idle disable in FC_INIT1, then enabled again in DL_Active
    assert channel.disable(idle=True) is None
    await expect_after(tb.disable_vc1, "disabled in FC_INIT1")
    channel.enable()
    await expect_after(tb.enable_vc1, "enabled again in DL_Active")
    assert channel.state == vcmod.FC_INIT1

    # The partner enables after the block, so the block needs only its InitFCs.
    partner_on_block_maps(tb)
    start_wait = tb.cycle
    while not (await tb.vc_status())["ready"]:
        if tb.cycle - start_wait > NEGOTIATION_LIMIT:
            raise WatchdogExpired(f"block VC1 not negotiated; {tb.describe()}")
        await tb.cycles(16)
    for fc_type, credits in tb.partner.vc1_credits.items():
        channel.initfc(1, fc_type, *credits)
    channel.fi2 = True
    channel.init2_set_sent()
    channel.step()
    await expect_status(tb, "negotiated", True, False, channel.state)

    # idle disable once negotiated
    assert channel.disable(idle=True) is None
    await expect_after(tb.disable_vc1, "disabled once negotiated")
    tb.partner.disable_vc1()

    # nothing else changed, and TC0 carries traffic as before
    assert len(tb.dl_up_events) == 1, f"DL_Up changed: {tb.dl_up_events}"
    assert not any(levels[2] for _, levels in tb.levels), "containment during the VC1 mode changes"
    await vc_traffic(tb, 8151, tcs=(0,), reads=2)
    await closing_checks(tb, before)


# =============================================================================
# Lost, corrupted and repeated InitFC
# =============================================================================

async def faulted_negotiation(dut, seed, action, limit):
    tb = await start(dut, seed)
    before = await tb.error_counts()
    faults = FcFilter(vc=1, kinds=("InitFC1", "InitFC2"), action=action, limit=limit)
    tb.partner.tx_filter = faults
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    partner_on_block_maps(tb)
    await negotiated_with_traffic(tb, seed)
    assert faults.count == limit, f"{faults.count} of {limit} InitFCs faulted ({action})"
    bad = await tb.error_count(tl.ERR_BAD_DLLP) - before[tl.ERR_BAD_DLLP]
    expected = limit if action == "corrupt" else 0
    assert bad == expected, f"Bad DLLP counted {bad}, expected {expected}"
    await closing_checks(tb, before, allowed=(tl.ERR_BAD_DLLP,))


@cocotb.test()
async def vc1_initfc_lost(dut):
    """The partner's first eight VC1 InitFC1 and InitFC2 DLLPs are lost."""
    await faulted_negotiation(dut, 8111, "drop", 8)


@cocotb.test()
async def vc1_initfc_corrupted(dut):
    """The partner's first eight VC1 InitFC DLLPs arrive with a bad CRC."""
    await faulted_negotiation(dut, 8112, "corrupt", 8)


@cocotb.test()
async def vc1_initfc_repeated(dut):
    """The partner's first six VC1 InitFC DLLPs, its InitFC1 and InitFC2 sets, arrive twice."""
    await faulted_negotiation(dut, 8113, "repeat", 6)


@cocotb.test()
async def vc1_partner_fc_faults(dut):
    """The partner's own fault injection drops, corrupts and repeats its VC1 InitFCs, then its VC1 UpdateFCs."""
    tb = await start(dut, 8117)
    before = await tb.error_counts()
    partner = tb.partner
    faults = {"drop": 3, "corrupt": 3, "repeat": 3}
    partner.inject_fc_faults(vc=1, kinds=("InitFC1", "InitFC2"), **faults)
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    partner_on_block_maps(tb)
    await negotiated_with_traffic(tb, 8117)
    for action, count in faults.items():
        assert partner.stats[f"vc1_fc_{action}"] == count, \
            f"{partner.stats[f'vc1_fc_{action}']} of {count} VC1 InitFCs faulted ({action})"

    # UpdateFCs faulted while the block's VC1 writes need them
    updates = {"drop": 2, "corrupt": 2, "repeat": 2}
    partner.inject_fc_faults(vc=1, kinds=("UpdateFC",), **updates)
    await vc_traffic(tb, 8118, tcs=(VC1_TC,))
    await tb.wait_for(lambda: not partner.fc_faults, 20_000, "every VC1 UpdateFC fault used")
    await vc_traffic(tb, 8119, tcs=(0, VC1_TC), reads=2)
    for action, count in updates.items():
        total = faults[action] + count
        assert partner.stats[f"vc1_fc_{action}"] == total, \
            f"{partner.stats[f'vc1_fc_{action}']} of {total} VC1 flow control DLLPs faulted ({action})"
    bad = await tb.error_count(tl.ERR_BAD_DLLP) - before[tl.ERR_BAD_DLLP]
    corrupted = faults["corrupt"] + updates["corrupt"]
    assert bad == corrupted, f"Bad DLLP counted {bad}, expected {corrupted}"
    await settle(tb)
    await expect_status(tb, "after the faulted UpdateFCs", True, False, vcmod.NEGOTIATED)
    await closing_checks(tb, before, allowed=(tl.ERR_BAD_DLLP,))


@cocotb.test()
async def vc1_init1_lost(dut):
    """Every VC1 InitFC1-P of the partner is lost, so the block records P from InitFC2 (model rule 21)."""
    tb = await start(dut, 8114)
    before = await tb.error_counts()
    faults = FcFilter(vc=1, kinds=("InitFC1",), fc_types=(FC_P,))
    tb.partner.tx_filter = faults
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    partner_on_block_maps(tb)
    await tb.wait_for(lambda: tb.partner.vc1.state == VC1_INIT2, NEGOTIATION_LIMIT, "partner VC1 FC_INIT2")
    await negotiated_with_traffic(tb, 8114)
    assert faults.count >= 1 and tb.partner.stats["tx_vc1_tlp"], "no InitFC1-P lost or no VC1 TLP sent"
    await closing_checks(tb, before)


@cocotb.test()
async def vc1_block_initfc2_lost(dut):
    """Every VC1 InitFC2 of the block is lost at the partner, which then leaves FC_INIT2 on a VC1 UpdateFC (model rule 22)."""
    interval = 1000
    tb = await start(dut, 8115)
    await tb.write_checked(regmap.BY_NAME["UPDFC_INTERVAL"].offset, interval)
    tb.cfg.updfc_interval = interval
    before = await tb.error_counts()
    faults = FcFilter(vc=1, kinds=("InitFC2",))
    tb.partner.rx_filter = faults
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    partner_on_block_maps(tb)

    # The partner flags a VC1 TLP from a block whose VC1 InitFC2 it never
    # saw, unless it knows that a VC1 DLLP of the block was lost on the way.
    tb.partner.vc1.block_fc_corrupted = True

    # The partner sees no InitFC2 of the block, so only a VC1 UpdateFC of the
    # block can end its FC_INIT2 while no VC1 TLP is sent.
    start_wait = tb.cycle
    while not (await tb.vc_status())["ready"]:
        if tb.cycle - start_wait > NEGOTIATION_LIMIT:
            raise WatchdogExpired(f"block VC1 not negotiated; {tb.describe()}")
        await tb.cycles(16)
    ready_at = tb.cycle
    await tb.wait_for(tb.partner.vc1_ready, interval + 400, "partner VC1 negotiated by a VC1 UpdateFC")
    tb.log.info("block negotiated by cycle %d, partner at cycle %d, %d InitFC2 lost",
                ready_at, tb.cycle, faults.count)
    assert faults.count >= 3, f"only {faults.count} VC1 InitFC2 of the block seen"
    assert tb.partner.stats["rx_vc1_UpdateFC"] >= 1, "partner negotiated with no VC1 UpdateFC seen"
    assert tb.partner.stats["rx_vc1_tlp"] == 0, "the block sent a VC1 TLP before the partner was negotiated"
    await negotiated_with_traffic(tb, 8115)
    await closing_checks(tb, before)


@cocotb.test()
async def vc1_updatefc_lost(dut):
    """The block's VC1 UpdateFCs are lost while the partner's VC1 writes need twice the VC1 credits (model rule 22)."""
    interval = 1000
    tb = await start(dut, 8116)
    await tb.write_checked(regmap.BY_NAME["UPDFC_INTERVAL"].offset, interval)
    tb.cfg.updfc_interval = interval
    before = await tb.error_counts()
    await tb.bring_up_vc1(VC0_MAP, VC1_MAP)

    # every VC1 UpdateFC-P lost for a while, then only timed ones can free the partner
    faults = FcFilter(vc=1, kinds=("UpdateFC",), fc_types=(FC_P,))
    tb.partner.rx_filter = faults
    headers, data = tb.cfg.advertised_vc1[FC_P]
    size = 16 * data // headers
    for n in range(2 * headers):
        tb.partner_write(INBOUND_VC1 + size * n, pattern(8116 + n, size), tc=VC1_TC)
    await tb.wait_for(lambda: tb.partner.stats["tx_vc1_tlp"] >= headers, 20_000, "first VC1 credits used")
    await tb.cycles(2 * interval)
    assert tb.partner.stats["tx_vc1_tlp"] == headers, "partner sent past its VC1 credits with every UpdateFC lost"
    assert faults.count >= 1, "no VC1 UpdateFC of the block was lost"
    faults.active = False
    await tb.wait_for(lambda: tb.partner.stats["tx_vc1_tlp"] >= 2 * headers, interval + 2000,
                      "VC1 writes after the next timed UpdateFC")
    await closing_checks(tb, before)


# =============================================================================
# LinkUp loss
# =============================================================================

async def link_loss_and_back(tb, channel, on_down=None):
    tb.lphy.drop_link(200)
    await tb.wait_for(lambda: not tb.dl_up, 1000, "DL_Up low")
    channel.torn_down()
    if on_down is not None:
        on_down()
    await tb.bring_up(40_000)
    channel.entered_dl_active()


async def linkloss_in_state(dut, seed, held_filters, state, block_filters=(), partner_state=None):
    tb = RegsTb(dut, seed=seed, budget=400_000, link_loss=True)
    tb.follow_bursts()
    await tb.reset()
    await tb.bring_up()
    channel = model_channel(tb)
    tb.partner.tx_filter = chain(*held_filters)
    if block_filters:
        tb.partner.rx_filter = chain(*block_filters)
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    channel.enable()
    partner_on_block_maps(tb)
    if state == vcmod.FC_INIT2:
        for fc_type in (FC_P, FC_NP, FC_CPL):
            credits = tb.partner.vc1_credits[fc_type]
            channel.initfc(1, fc_type, *credits)
    await tb.cycles(3000)
    await expect_pending_held(tb, 2000, channel.state)
    assert channel.state == state, f"model VC1 state {channel.state}, wanted {state}"
    if partner_state is not None:
        assert tb.partner.vc1.state == partner_state, \
            f"partner in {tb.partner.vc1.state} at the loss, wanted {partner_state}"

    await link_loss_and_back(tb, channel)
    for item in (*held_filters, *block_filters):
        item.active = False
    assert channel.state == vcmod.FC_INIT1
    await negotiated_with_traffic(tb, seed)
    await tb.wait_for(tb.inbound_done, 100_000, "inbound writes on AXI")
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def vc1_linkloss_init1(dut):
    """LinkUp lost while the block is in VC1 FC_INIT1, VC1 negotiates after the next DL_Active."""
    await linkloss_in_state(dut, 8121, [FcFilter(vc=1, kinds=("InitFC1", "InitFC2"))], vcmod.FC_INIT1)


@cocotb.test()
async def vc1_linkloss_both_init1(dut):
    """LinkUp lost while the block and the partner are both in VC1 FC_INIT1, VC1 negotiates after the next DL_Active."""
    await linkloss_in_state(dut, 8124, [FcFilter(vc=1, kinds=("InitFC1", "InitFC2"))], vcmod.FC_INIT1,
                            block_filters=[FcFilter(vc=1, kinds=("InitFC1", "InitFC2"))],
                            partner_state=VC1_INIT1)


@cocotb.test()
async def vc1_linkloss_init2(dut):
    """LinkUp lost while the block is in VC1 FC_INIT2, VC1 negotiates after the next DL_Active."""
    await linkloss_in_state(dut, 8122, [FcFilter(vc=1, kinds=("InitFC2", "UpdateFC"))], vcmod.FC_INIT2)


@cocotb.test()
async def vc1_linkloss_negotiated(dut):
    """LinkUp lost with VC1 writes held at the AXI master, then VC1 writes up to the VC1 credits (model rule 23)."""
    tb = RegsTb(dut, seed=8123, budget=500_000, link_loss=True)
    tb.follow_bursts()
    await tb.reset()
    await tb.bring_up()
    channel = model_channel(tb)
    await tb.bring_up_vc1(VC0_MAP, VC1_MAP)
    channel.enable()
    aw = tb.ram.write_if.aw_channel
    aw.clear_pause_generator()

    # Inbound VC1 writes that the AXI master cannot issue, and outbound VC1
    # writes waiting on withheld VC1 credits (model rule 24), then the loss.
    aw.pause = True
    for n in range(16):
        tb.partner_write(INBOUND_VC1 + 0x100 * n, pattern(8123 + n, 256), tc=VC1_TC)
    await tb.wait_for(lambda: not tb.partner.vc1.queue and not tb.partner.replay, 20_000,
                      "VC1 writes acknowledged")
    tb.partner.hold_credits(1)
    board = tb.scoreboard.outbound
    headers, data = tb.partner.vc1_credits[FC_P]
    queued = []
    for n in range(min(headers, data // 16) + 8):
        address = EP_BAR32 + EP_VC1 + 0x200 * n
        payload = pattern(8500 + n, 256)
        queued.append((board.write_issued(address, payload, VC1_TC),
                       tb.axi_write_unchecked(address, payload, tc=VC1_TC)))
    await tb.cycles(1000)
    received = tb.partner.stats["rx_vc1_tlp"]

    # containment waits for the AW already offered, so the fabric takes it
    def release():
        aw.pause = False
        tb.partner.hold_credits(1, False)
    await link_loss_and_back(tb, channel, release)
    for index, write in queued:
        await write.wait()
        board.response(index, write.data.resp)
        assert write.data.resp in (tl.AXI_OKAY, tl.AXI_SLVERR), f"queued VC1 write got {write.data.resp}"
    await tb.wait_vc1_negotiated(NEGOTIATION_LIMIT)
    tb.log.info("%d outbound VC1 writes queued at the loss, %d answered SLVERR, %d VC1 TLPs at the "
                "partner before it", len(queued), sum(w.data.resp == tl.AXI_SLVERR for _, w in queued),
                received)

    # exactly the advertised VC1 posted credits, held again until all are sent
    aw.pause = True
    headers, data = tb.cfg.advertised_vc1[FC_P]
    size = 16 * data // headers
    for n in range(headers):
        tb.partner_write(INBOUND_VC1 + 0x10_0000 + size * n, pattern(9000 + n, size), tc=VC1_TC)
    await tb.wait_for(lambda: not tb.partner.vc1.queue and not tb.partner.replay, 20_000,
                      "VC1 writes up to the credits acknowledged")
    aw.pause = False
    await tb.wait_for(tb.inbound_done, 100_000, "inbound writes on AXI")
    await tb.quiesce()
    overflow = await tb.error_count(tl.ERR_RX_OVERFLOW)
    assert overflow == 0, f"Receiver Overflow counted {overflow} times"
    await expect_status(tb, "after the second period", True, False, vcmod.NEGOTIATED)
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# Partner VC1 TLPs in FC_INIT1 (finding V3)
# =============================================================================

@cocotb.test()
async def vc1_tlps_in_fc_init1(dut):
    """Partner VC1 writes arrive while the block is in VC1 FC_INIT1 with VC0 traffic running: each delivered once, in order."""
    tb = await start(dut, 8131)
    before = await tb.error_counts()
    partner = tb.partner
    corrupt = FcFilter(vc=1, kinds=("InitFC1", "InitFC2", "UpdateFC"), action="corrupt")
    partner.tx_filter = corrupt
    partner.vc1_send_in_init2 = True
    channel = model_channel(tb)
    await tb.enable_vc1(VC0_MAP, VC1_MAP)
    channel.enable()
    partner_on_block_maps(tb)
    await tb.wait_for(lambda: partner.vc1.state == VC1_INIT2, NEGOTIATION_LIMIT, "partner VC1 FC_INIT2")

    # VC0 both ways under the VC1 writes
    vc0 = cocotb.start_soon(vc_traffic(tb, 8131, count=16, tcs=(0, VC0_TC), reads=2))
    for n in range(24):
        tb.partner_write(INBOUND_VC1 + 0x100 * n, pattern(8131 + n, 4 * (1 + (n * 5) % 64)), tc=VC1_TC)
    await tb.wait_for(lambda: partner.stats["tx_vc1_tlp"] >= 24 and not partner.replay, 20_000,
                      "VC1 writes sent and acknowledged")
    await expect_status(tb, "VC1 writes taken in FC_INIT1", False, True, channel.state)
    assert channel.receiving and channel.tlp() == "accepted"
    await vc0

    # the partner's InitFCs get through and VC1 completes
    corrupt.active = False
    await negotiated_with_traffic(tb, 8131)
    naks = partner.stats["rx_nak"]
    bad = await tb.error_count(tl.ERR_BAD_DLLP) - before[tl.ERR_BAD_DLLP]
    assert bad == corrupt.count, f"Bad DLLP counted {bad}, {corrupt.count} corrupted"
    assert naks == 0, f"the block sent {naks} Naks"
    await closing_checks(tb, before, allowed=(tl.ERR_BAD_DLLP,))


# =============================================================================
# Flow control DLLPs for other VCs
# =============================================================================

@cocotb.test()
async def vc_fc_other_vcs(dut):
    """Flow control DLLPs for VC 2 to 7 and for a disabled VC1 are counted in VC_DISCARD and do nothing else."""
    tb = await start(dut, 8141)
    before = await tb.error_counts()
    counter = vcmod.VcDiscardCounter()
    partner = tb.partner
    assert await tb.vc_discard() == 0, "VC_DISCARD not zero after reset"

    def burst(vcs, vc1_en):
        sent = 0
        for vc in vcs:
            for kind in FC_KINDS:
                for fc_type in (FC_P, FC_NP, FC_CPL):
                    # values that would break VC0 if they were taken for it
                    partner.send_fc_dllp(kind, fc_type, vc, 1, 1)
                    counter.received(vc, vc1_en)
                    sent += 1
        return sent

    # VC1 disabled here: VC1 and VC 2 to 7, many in one receive beat
    sent = burst(range(1, 8), False)
    await tb.wait_for(lambda: not partner.inject, 2000, "DLLPs sent")
    await tb.cycles(50)
    expected = counter.count
    assert await tb.vc_discard() == expected, f"VC_DISCARD after {sent} DLLPs, expected {expected}"

    # RC: a read keeps the count, a write clears it only with a strobe of the
    # field's own bytes (Register Map, sections 1 and 8.5)
    assert await tb.vc_discard() == expected, "VC_DISCARD changed by its read"
    await tb.clear_vc_discard(strobe=0x4)
    assert await tb.vc_discard() == expected, "VC_DISCARD cleared by a write with no strobe of its bytes"
    await tb.clear_vc_discard(strobe=0x2)
    assert await tb.vc_discard() == 0, "VC_DISCARD not cleared by a write with a strobe of its bytes"
    await expect_status(tb, "VC1 disabled", False, False, vcmod.NOT_IN_USE)
    await vc_traffic(tb, 8141, tcs=(0,), reads=2)

    # VC1 negotiated: only VC 2 to 7
    await tb.bring_up_vc1(VC0_MAP, VC1_MAP)
    counter.clear()
    burst(range(2, 8), True)
    await tb.wait_for(lambda: not partner.inject, 2000, "DLLPs sent")
    await tb.cycles(50)
    expected = counter.count
    assert await tb.vc_discard() == expected, f"VC_DISCARD with VC1 negotiated, expected {expected}"
    await expect_status(tb, "negotiated", True, False, vcmod.NEGOTIATED)
    await vc_traffic(tb, 8142)
    await closing_checks(tb, before)
