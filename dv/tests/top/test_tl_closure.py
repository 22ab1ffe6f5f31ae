# =============================================================================
# test_tl_closure.py : credit, completion, containment and counter rules
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.dllp import Dllp

from frp_env import crc
from frp_env.lphy import DLLP, TLP, Packet
from frp_env.partner import FC_CPL, FC_NP, FC_P, TINY_CREDITS, UPDATE_TYPES, fc_dllp
from frp_env.tb import EP_BAR32
from frp_model import credits as creditmod
from frp_model import outcomes, regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.dl_receive import DlReceiveModel
from test_tl_env import TlTb, markers, pattern, pause
from test_tl_inbound import REQUESTER, ReadCapture
from test_tl_review import EP_ID, answer, fill_ring_behind_b, held_reads

INTX, PME, CONTAIN, DISABLE, COR, NONFATAL, FATAL = range(7)

ERR_FCPE = 9
STATUS = 0x100
SEVERITY = 0x108
HDR_LOG_CTRL = 0x110
COUNT_MAX = regmap.COUNT_MAX

FC_TYPE_NAMES = {FC_P: "P", FC_NP: "NP", FC_CPL: "Cpl"}


# =============================================================================
# Monitors
# =============================================================================

class EdgeLog:
    """DL_Up, AXI slave W ends and LPHY transmit TLP beats, sampled at one edge.

    Everything sits in one coroutine so that the cycle numbers of the three
    records can be compared directly.
    """

    def __init__(self, tb):
        self.tb = tb
        self.dl_up = 0
        self.dl_up_changes = []
        self.w_last = []
        self.tx_tlp_beats = []
        self.tx_tlp_starts = []
        self._tx_open = False
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        dut = tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if tb.in_reset:
                self._tx_open = False
                continue
            cycle = tb.cycle
            dl_up = int(dut.dl_up_o.value)
            if dl_up != self.dl_up:
                self.dl_up_changes.append((cycle, dl_up))
                self.dl_up = dl_up
            if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value) \
                    and int(dut.s_axi_wlast.value):
                self.w_last.append(cycle)
            if int(dut.lphy_tx_valid_o.value) and int(dut.lphy_tx_ready_i.value):
                self._tx_beat(dut, cycle)

    def _tx_beat(self, dut, cycle):
        sop = int(dut.lphy_tx_sop_o.value)
        eop = int(dut.lphy_tx_eop_o.value)
        dllp = int(dut.lphy_tx_sop_dllp_o.value)
        events = [(pos, 0, slot) for slot, pos in enumerate(markers(sop, int(dut.lphy_tx_sop_pos_o.value)))]
        events += [(pos, 1, slot) for slot, pos in enumerate(markers(eop, int(dut.lphy_tx_eop_pos_o.value)))]
        events.sort()

        # a packet starting at DW 0 means that no earlier TLP continues here
        if events and events[0][:2] == (0, 0):
            self._tx_open = False
        carries = self._tx_open
        for pos, is_end, slot in events:
            if is_end:
                self._tx_open = False
            elif not dllp >> slot & 1:
                self._tx_open = True
                carries = True
                if not self.tx_tlp_starts or self.tx_tlp_starts[-1] != cycle:
                    self.tx_tlp_starts.append(cycle)
        if carries:
            self.tx_tlp_beats.append(cycle)

    def dl_down_after(self, cycle):
        """First cycle at or after the given one in which DL_Up reads low."""
        for when, value in self.dl_up_changes:
            if when >= cycle and not value:
                return when
        return None

    def dl_up_after(self, cycle):
        for when, value in self.dl_up_changes:
            if when > cycle and value:
                return when
        return None


class BlockDllps:
    """Every good DLLP the partner receives from the block, with its cycle."""

    def __init__(self, tb):
        self.log = []
        partner = tb.partner
        receive = partner._receive_dllp

        def logged(packet, injected):
            if not injected and len(packet.data) == 8:
                self.log.append((partner.cycle, packet.data[0], packet.data[:4]))
            receive(packet, injected)
        partner._receive_dllp = logged

    def cycles(self, code, after=0):
        return [cycle for cycle, kind, _ in self.log if kind == code and cycle >= after]

    def values(self, code, after=0):
        out = []
        for cycle, kind, body in self.log:
            if kind == code and cycle >= after:
                word = int.from_bytes(body, "big")
                out.append((cycle, (word >> 14) & 0xFF, word & 0xFFF))
        return out


class WireModel:
    """Feeds every packet the partner puts on the wire into the receive model.

    Also keeps, per receive beat, the number of packets that the model found
    bad, for the cover point of four bad packets in one beat.
    """

    def __init__(self, tb, next_rcv_seq=0, classify=None):
        self.model = DlReceiveModel(next_rcv_seq)
        self.classify = classify
        self.outcomes = []
        self.beat_bad = []
        self._beat = None
        partner = tb.partner
        packer = tb.lphy.packer
        pull = partner.pull_tx
        next_beat = packer.next_beat

        def pulled():
            packet = pull()
            if packet is not None:
                self._feed(packet)
            return packet

        def beat(source):
            self._beat = 0
            result = next_beat(source)
            if result is not None:
                self.beat_bad.append(self._beat)
            self._beat = None
            return result
        partner.pull_tx = pulled
        packer.next_beat = beat

    def _feed(self, packet):
        if packet.kind == DLLP:
            verdict = self.model.dllp(packet.data, packet.err)
        else:
            verdict = self.model.tlp(packet.data, packet.err)
            if verdict == "accepted" and self.classify is not None:
                self.outcomes.append(self.classify(packet.data[4:-4]))
        if verdict == "bad" or verdict == "ahead":
            if self._beat is not None:
                self._beat += 1

    def most_bad_in_a_beat(self):
        return max(self.beat_bad, default=0)


# =============================================================================
# Helpers
# =============================================================================

async def error_counts(tb):
    return [await tb.read_reg(tl.REG_ERR_COUNT + 4 * e) for e in range(regmap.ERRORS)]


async def clear_counters(tb):
    await tb.write_reg(STATUS, 0x007F_FFFF)
    for error in range(regmap.ERRORS):
        await tb.write_reg(tl.REG_ERR_COUNT + 4 * error, 0)
    await tb.write_reg(HDR_LOG_CTRL, regmap.HDR_LOG_VALID)


def model_outcomes(tb, firewall, dropped):
    """The model's outcome of every write the partner sends, kept in the returned list.

    A write whose outcome is dropped never reaches the scoreboard.
    """
    inbound = tb.scoreboard.inbound
    deliver = inbound.link_delivered
    outcomes = []

    def delivered(raw):
        outcome = regmap.inbound_write_outcome(tb.cfg, firewall, raw)
        outcomes.append(outcome)
        if outcome != dropped:
            deliver(raw)
    inbound.link_delivered = delivered
    return outcomes


async def requests(tb, count, seed, results, spacing=(0, 40)):
    """Outbound writes and reads in a stream; every response is kept."""
    rng = random.Random(seed)
    for n in range(count):
        size = rng.choice((4, 64, 256, 512, 1024))
        address = EP_BAR32 + 0x1000 * (n % 200) + rng.randrange(0, 0x400)
        if n % 3 == 2:
            result = await tb.axi.read(address, size)
        else:
            result = await tb.axi.write(address, pattern(seed + n, size))
        results.append(result.resp)
        await tb.cycles(rng.randint(*spacing))


def check_responses(results, count, allowed, what):
    assert len(results) == count, f"{what}: {len(results)} of {count} requests answered"
    bad = [resp for resp in results if resp not in allowed]
    assert not bad, f"{what}: responses {sorted(set(bad))} outside {sorted(allowed)}"


async def wait_restart(tb, what, limit=60_000):
    try:
        await tb.wait_for(lambda: not tb.level(CONTAIN), limit, f"{what}: containment end")
    except AssertionError as exc:
        link = await tb.read_reg(tl.REG_LINK_STATUS)
        raise AssertionError(f"{exc}; LINK_STATUS {link:#x}, AXI master {len(tb.m_aw)} AW, "
                             f"{len(tb.m_b)} B, {len(tb.m_ar)} AR, AXI slave {len(tb.s_aw)} AW, "
                             f"{len(tb.s_b)} B, {len(tb.s_ar)} AR, {len(tb.s_r_last)} R") from None
    await tb.bring_up(limit=limit)


def stale_generation(tag):
    """The generation an index had before its current one."""
    generation = tag >> 8
    return ((generation + 1) % 3 + 1) << 8 | (tag & 0xFF)


def next_generation(tag):
    generation = tag >> 8
    return (generation % 3 + 1) << 8 | (tag & 0xFF)


# =============================================================================
# Partner credits below the minimum
# =============================================================================

async def illegal_advertisement(dut, seed, credits):
    tb = TlTb(dut, seed=seed, budget=200_000, credits=credits)
    await tb.reset()
    tb.fill_endpoint(seed)
    bad = [t for t in (FC_P, FC_NP, FC_CPL) if not creditmod.initfc_legal(t, *credits[t])]
    assert bad, "the partner's advertisement is legal, so the case tests nothing"
    results = []
    task = cocotb.start_soon(requests(tb, 40, seed, results, spacing=(20, 200)))
    tb.lphy.start_link(20)
    await tb.wait_for(lambda: tb.level(FATAL), 20_000,
                      f"err_fatal_o after InitFC below the minimum for {FC_TYPE_NAMES[bad[0]]}")
    status = await tb.read_reg(STATUS)
    count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)
    assert status >> ERR_FCPE & 1 and count >= 1, \
        f"ERR_STATUS {status:#x}, FCPE count {count} after an illegal InitFC"
    await tb.wait_for(lambda: tb.level(CONTAIN), 1000, "containment after the illegal InitFC")

    # the partner advertises legal credits from the next bring-up on
    tb.partner.credits = dict(TINY_CREDITS)
    await wait_restart(tb, "illegal InitFC")
    await tb.wait_for(task.done, 100_000, "responses to every outbound request")
    check_responses(results, 40, (tl.AXI_OKAY, tl.AXI_SLVERR), "illegal InitFC")
    address = EP_BAR32 + 0xF_0000
    data = pattern(seed, 512)
    tb.scoreboard.axi_slave_write(address, data)
    assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY, "no write after the restart"
    read = await tb.axi.read(address, 512)
    assert read.resp == tl.AXI_OKAY and read.data == data, "no read after the restart"
    tb.check_exactly_one_outcome()
    tb.final_check()


@cocotb.test()
async def illegal_initfc_posted_data(dut):
    """InitFC with 7 posted data credits, below the 8 of one 128-byte payload: FCPE, no hang."""
    await illegal_advertisement(dut, 1101, {FC_P: (1, 7), FC_NP: (1, 1), FC_CPL: (0, 0)})


@cocotb.test()
async def illegal_initfc_completion_data(dut):
    """InitFC with 7 completion data credits, below one 128-byte payload: FCPE, no hang."""
    await illegal_advertisement(dut, 1102, {FC_P: (64, 512), FC_NP: (32, 32), FC_CPL: (1, 7)})


# =============================================================================
# UpdateFC that puts more than half the counter range outstanding
# =============================================================================

async def over_advertised(dut, seed, fc_type, field):
    credits = {FC_P: (64, 512), FC_NP: (32, 32), FC_CPL: (32, 512)}
    tb = TlTb(dut, seed=seed, budget=300_000, credits=credits)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(seed)
    tb.ram.write(0x30_0000, pattern(seed, 0x1_0000))
    capture = ReadCapture(tb)

    # some traffic of every type first, so the consumed counts are not zero
    for n in range(6):
        address = EP_BAR32 + 0x200 * n
        data = pattern(seed + n, 256)
        tb.scoreboard.axi_slave_write(address, data)
        assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY
        assert (await tb.axi.read(address, 64)).resp == tl.AXI_OKAY
    tags = [capture.send(0x30_0000 + 0x400 * n, 256) for n in range(6)]
    for tag in tags:
        await tb.wait_for(lambda: capture.done(tag), 10_000, "completions of the warm-up reads")
    await tb.quiesce()
    await tb.cycles(200)

    # the block's gate as the model sees it, with the link quiet
    gate = creditmod.CreditGate(credits)
    for t in (FC_P, FC_NP, FC_CPL):
        gate.fields[t][0].consumed, gate.fields[t][1].consumed = partner.rx_received[t]
        gate.fields[t][0].limit, gate.fields[t][1].limit = partner.rx_allocated[t]
    mod = creditmod.HDR_MOD if field == 0 else creditmod.DATA_MOD
    consumed = partner.rx_received[fc_type][field]
    limit = partner.rx_allocated[fc_type][field]
    half = (consumed + mod // 2) % mod
    assert 0 < (half - limit) % mod < mod // 2, "the legal step is not below half the range"

    # a legal step to exactly half the range available, sent by the partner itself
    allocated = list(partner.rx_allocated[fc_type])
    allocated[field] = half
    assert gate.update(fc_type, *allocated), "the model refuses the legal step"
    partner.rx_allocated[fc_type] = allocated
    sent = partner.stats[f"tx_{UPDATE_TYPES[fc_type].name}"]
    partner.updfc_pending.add(fc_type)
    await tb.wait_for(lambda: partner.stats[f"tx_{UPDATE_TYPES[fc_type].name}"] > sent, 1000,
                      "the legal UpdateFC")
    await tb.cycles(200)
    status = await tb.read_reg(STATUS)
    assert not status >> ERR_FCPE & 1, "FCPE for an UpdateFC that leaves half the range available"

    # one credit more: the step is small, but more than half the range is outstanding
    illegal = list(allocated)
    illegal[field] = (half + 1) % mod
    assert not gate.update(fc_type, *illegal), "the model accepts the illegal step"
    before = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)
    start = tb.cycle
    partner.send_raw_dllp(fc_dllp(UPDATE_TYPES, fc_type, *illegal))

    # outbound requests and inbound reads meet the error
    results = []
    task = cocotb.start_soon(requests(tb, 24, seed + 7, results, spacing=(0, 20)))
    for n in range(6):
        capture.send(0x30_0000 + 0x400 * (n + 8), 512)
    await tb.wait_for(lambda: tb.level(FATAL), 5000, "err_fatal_o after the illegal UpdateFC")
    await tb.wait_for(lambda: tb.level(CONTAIN), 1000, "containment after the illegal UpdateFC")
    status = await tb.read_reg(STATUS)
    count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)
    assert status >> ERR_FCPE & 1, f"ERR_STATUS {status:#x} without FCPE"
    assert count - before == 1, f"FCPE counted {count - before} times for one illegal UpdateFC"
    tb.log.info("FCPE at cycle %d, %d after the UpdateFC was queued", tb.cycle, tb.cycle - start)
    await tb.wait_for(task.done, 60_000, "responses to every outbound request")
    check_responses(results, 24, (tl.AXI_OKAY, tl.AXI_SLVERR), "illegal UpdateFC")
    await wait_restart(tb, "illegal UpdateFC")
    address = EP_BAR32 + 0xE_0000
    result = await tb.axi.read(address, 256)
    assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(address, 256), \
        "no read after the restart"
    tb.check_exactly_one_outcome()
    tb.final_check()


@cocotb.test()
async def over_advertised_posted_header(dut):
    """UpdateFC-P leaves 129 posted header credits outstanding in small steps: FCPE."""
    await over_advertised(dut, 1111, FC_P, 0)


@cocotb.test()
async def over_advertised_posted_data(dut):
    """UpdateFC-P leaves 2049 posted data credits outstanding in small steps: FCPE."""
    await over_advertised(dut, 1112, FC_P, 1)


@cocotb.test()
async def over_advertised_nonposted_header(dut):
    """UpdateFC-NP leaves 129 non-posted header credits outstanding: FCPE."""
    await over_advertised(dut, 1113, FC_NP, 0)


@cocotb.test()
async def over_advertised_nonposted_data(dut):
    """UpdateFC-NP leaves 2049 non-posted data credits outstanding: FCPE."""
    await over_advertised(dut, 1114, FC_NP, 1)


@cocotb.test()
async def over_advertised_completion_header(dut):
    """UpdateFC-Cpl leaves 129 completion header credits outstanding: FCPE."""
    await over_advertised(dut, 1115, FC_CPL, 0)


@cocotb.test()
async def over_advertised_completion_data(dut):
    """UpdateFC-Cpl leaves 2049 completion data credits outstanding: FCPE."""
    await over_advertised(dut, 1116, FC_CPL, 1)


# =============================================================================
# Stray completions with the completion ring fully reserved
# =============================================================================

@cocotb.test()
async def stray_completion_burst(dut):
    """Strays of four kinds while 256 reads fill the ring behind a slow B fence."""
    tb = TlTb(dut, seed=1121, budget=400_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(1121)
    root = tb.cfg.root_id

    # a first round moves every index past its first generation
    held = held_reads(tb)
    first = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x80 * n, 128)) for n in range(256)]
    await tb.wait_for(lambda: len(held) >= 256, 20_000, "256 first-round reads at the partner")
    old_tags = {head.tag & 0xFF: head.tag for _, head in held}
    for _, head in held:
        answer(tb, head, chunk=128)
    for task in first:
        assert (await task).resp == tl.AXI_OKAY, "a first-round read failed"
    await tb.cycles(6 * tl.TICK_CYCLES)

    # the slow B fence, then 256 reads of one beat each fill the 32 KiB ring
    await clear_counters(tb)
    answered = len(tb.s_r_last)
    held, tasks = await fill_ring_behind_b(tb, 0x7_1000, 9, base=EP_BAR32 + 0x1_0000)
    owed = {head.tag: 128 for _, head in held}
    heads = [head for _, head in held]

    # strays: unused tags, old generations, another requester, too long,
    # 40 KiB of data in all against the 32 KiB ring
    strays = []
    for n, head in enumerate(heads[:64]):
        tag = (head.tag & 0xFF) if n % 2 else next_generation(head.tag)
        strays.append(tl.completion(EP_ID, tlpmod.CPL_SC, 128, root, tag, head.address & 0x7F,
                                    pattern(n, 128)))
    for n, head in enumerate(heads[64:128]):
        tag = old_tags.get(head.tag & 0xFF, stale_generation(head.tag))
        if tag == head.tag:
            tag = stale_generation(head.tag)
        strays.append(tl.completion(EP_ID, tlpmod.CPL_SC, 128, root, tag, head.address & 0x7F,
                                    pattern(n + 64, 128)))
    for n, head in enumerate(heads[128:192]):
        strays.append(tl.completion(EP_ID, tlpmod.CPL_SC, 128, root ^ 0x0108, head.tag,
                                    head.address & 0x7F, pattern(n + 128, 128)))
    for n, head in enumerate(heads[192:256]):
        strays.append(tl.completion(EP_ID, tlpmod.CPL_SC, 256, root, head.tag,
                                    head.address & 0x7F, pattern(n + 192, 256)))
    for raw in strays:
        reason = outcomes.stray_reason(tlpmod.decode(raw), owed, root)
        assert reason is not None, "the model takes a stray completion as valid"
        tb.partner.send_tlp(raw)
    await tb.wait_for(lambda: not tb.partner.tl_queue or tb.level(CONTAIN), 10_000, "strays sent")
    await tb.cycles(300)
    if tb.level(CONTAIN) or tb.level(FATAL):
        status = await tb.read_reg(STATUS)
        counts = await error_counts(tb)
        control = await tb.read_reg(HDR_LOG_CTRL)
        log = [await tb.read_reg(0x120 + 4 * k) for k in range(4)]
        raise AssertionError(f"the strays started containment: ERR_STATUS {status:#x}, counts "
                             f"{[(e, c) for e, c in enumerate(counts) if c]}, HDR_LOG_CTRL "
                             f"{control:#x}, header log {' '.join(f'{dw:08x}' for dw in log)}")

    # then every valid completion, while B is still held
    for head in heads:
        answer(tb, head, chunk=128)
    await tb.wait_for(lambda: not tb.partner.tl_queue, 20_000, "valid completions sent")
    await tb.cycles(2000)
    early = len(tb.s_r_last) - answered
    tb.hold_b(False)
    for address, task in tasks:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 128), f"read {address:#x}: data differs"
    assert early == 0, f"{early} reads returned before the fence's B"

    counts = await error_counts(tb)
    status = await tb.read_reg(STATUS)
    assert counts[tl.ERR_UNEXP_CPL] == len(strays), \
        f"UNEXP_CPL counted {counts[tl.ERR_UNEXP_CPL]} for {len(strays)} strays"
    others = [e for e in range(regmap.ERRORS) if counts[e] and e != tl.ERR_UNEXP_CPL]
    assert not others, f"other errors counted: {[(e, counts[e]) for e in others]}"
    assert status == 1 << tl.ERR_UNEXP_CPL, f"ERR_STATUS {status:#x}"
    control = await tb.read_reg(HDR_LOG_CTRL)
    logged = [await tb.read_reg(0x120 + 4 * k) for k in range(4)]
    assert control == regmap.HDR_LOG_VALID | tl.ERR_UNEXP_CPL << regmap.HDR_LOG_ERROR_SHIFT, \
        f"HDR_LOG_CTRL {control:#x}"
    assert logged == regmap.header_log_dws(strays[0]), \
        f"header log {[f'{dw:08x}' for dw in logged]} is not the first stray"
    assert tb.level(NONFATAL) and not tb.level(CONTAIN) and tb.dl_up, \
        "a stray completion changed the link or missed err_nonfatal_o"
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


# =============================================================================
# Issued inbound writes under containment
# =============================================================================

WRITE_REGION = 0x40_0000


async def issued_writes(dut, seed, trigger, episodes=3, writes=40):
    tb = TlTb(dut, seed=seed, budget=500_000)
    rng = random.Random(seed)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    pages = episodes * writes
    background = bytes(rng.getrandbits(8) for _ in range(0x1000 * pages))
    tb.ram.write(WRITE_REGION, background)

    # slow W and B, so containment finds writes with beats and responses owed
    def slow_b():
        while True:
            for _ in range(rng.randint(10, 200)):
                yield True
            for _ in range(rng.randint(1, 8)):
                yield False
    tb.ram.write_if.w_channel.set_pause_generator(pause(0.6, seed + 50))
    tb.ram.write_if.b_channel.set_pause_generator(slow_b())

    sent = []

    def check_memory(what):
        whole = 0
        torn = []
        for address, data in sent:
            offset = address - WRITE_REGION
            got = tb.ram.read(address, len(data))
            if got == data:
                whole += 1
            elif got != background[offset:offset + len(data)]:
                changed = sum(1 for a, b in zip(got, data) if a == b)
                torn.append(f"{address:#x}+{len(data)} ({changed} bytes equal to the write)")
        assert not torn, f"{what}: {len(torn)} torn writes in memory: {torn[:6]}"
        return whole

    for episode in range(episodes):
        for n in range(writes):
            page = episode * writes + n
            size = rng.randint(300, 508)
            offset = rng.randrange(0, 0x1000 - 512)
            address = WRITE_REGION + 0x1000 * page + offset
            data = bytes(rng.getrandbits(8) for _ in range(size))
            sent.append((address, data))
            partner.send_tlp(tlpmod.mem_write(address, data))
        await tb.wait_for(lambda: tb.m_aw and len(tb.m_aw) > len(tb.m_b), 20_000, "writes on AXI")
        await tb.cycles(rng.randint(0, 600))
        start = tb.cycle
        if trigger == "fatal":
            # an Ack for a sequence number never sent is a fatal protocol error
            partner.send_raw_dllp(Dllp.create_ack((partner.next_rcv_seq + 1500) % 4096))
        else:
            tb.lphy.drop_link(rng.randint(100, 400))
        await tb.wait_for(lambda: tb.level(CONTAIN), 2000, f"episode {episode}: containment")
        tb.log.info("episode %d: containment at cycle %d, %d after the trigger, %d AW, %d B",
                    episode, tb.cycle, tb.cycle - start, len(tb.m_aw), len(tb.m_b))

        # memory is checked once the AXI master is quiet, before the restart
        for _ in range(100):
            issued = len(tb.m_aw)
            await tb.cycles(500)
            if len(tb.m_aw) == issued and len(tb.m_b) == issued:
                break
        check_memory(f"episode {episode}")
        await wait_restart(tb, f"episode {episode}")
    await tb.wait_for(lambda: not partner.tl_queue and len(tb.m_b) == len(tb.m_aw), 100_000,
                      "the last writes on AXI")
    await tb.cycles(500)

    whole = check_memory("after the last episode")
    tb.log.info("%d writes whole, %d never issued, %d AW handshakes", whole, len(sent) - whole,
                len(tb.m_aw))
    assert whole == len(tb.m_aw), f"{whole} whole writes for {len(tb.m_aw)} AW handshakes"
    assert whole < len(sent), "containment discarded no write, so no write was cut short"
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def issued_writes_fatal_error_1(dut):
    """A fatal error at random points in long inbound writes: none torn."""
    await issued_writes(dut, 1131, "fatal")


@cocotb.test()
async def issued_writes_fatal_error_2(dut):
    """The same on a second seed."""
    await issued_writes(dut, 1132, "fatal")


@cocotb.test()
async def issued_writes_link_loss_1(dut):
    """Surprise LinkUp loss at random points in long inbound writes: none torn."""
    await issued_writes(dut, 1133, "link")


@cocotb.test()
async def issued_writes_link_loss_2(dut):
    """The same on a second seed."""
    await issued_writes(dut, 1134, "link")


# =============================================================================
# Exact error counts
# =============================================================================

def small_write(n):
    return tlpmod.mem_write(0x9_0000 + 0x40 * (n % 1024), pattern(n, 4))


@cocotb.test()
async def exact_counts_bad_lcrc(dut):
    """Bad LCRCs in runs of up to four per beat: BAD_TLP and DUP_TLP equal the model."""
    tb = TlTb(dut, seed=1141, budget=300_000)
    partner = tb.partner
    rng = random.Random(1141)
    await tb.reset()
    await tb.bring_up()
    await clear_counters(tb)
    assert partner.next_transmit_seq == 0, "TLPs were sent before the model started"
    wire = WireModel(tb)
    run = {"left": 0}

    def corrupt(packet, p):
        if packet.kind == DLLP:
            return [packet]
        if not run["left"] and rng.random() < 0.05:
            run["left"] = rng.randint(1, 4)
        if run["left"]:
            run["left"] -= 1
            data = bytearray(packet.data)
            data[rng.randrange(4, len(data))] ^= 1 << rng.randrange(8)
            return [Packet(TLP, bytes(data), note="bad LCRC")]
        return [packet]
    partner.tx_filter = corrupt
    for n in range(1500):
        partner.send_tlp(small_write(n))
        if n % 100 == 99:
            await tb.cycles(200)
    await tb.wait_for(lambda: not partner.tl_queue, 100_000, "writes sent")
    partner.tx_filter = None
    await tb.quiesce()
    await tb.cycles(500)
    counts = await error_counts(tb)
    model = wire.model.counts
    tb.log.info("model: %s, most bad in a beat %d", dict(model), wire.most_bad_in_a_beat())
    assert wire.most_bad_in_a_beat() == 4, \
        f"no beat carried four bad TLPs (most {wire.most_bad_in_a_beat()})"
    assert counts[tl.ERR_BAD_TLP] == model["bad_tlp"], \
        f"BAD_TLP {counts[tl.ERR_BAD_TLP]}, model {model['bad_tlp']}"
    assert counts[tl.ERR_DUP_TLP] == model["dup_tlp"], \
        f"DUP_TLP {counts[tl.ERR_DUP_TLP]}, model {model['dup_tlp']}"
    assert counts[tl.ERR_NULLIFIED] == model["nullified"]
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


def nop_frame(bad_crc=False):
    frame = bytearray(crc.frame_dllp(bytes([0x31, 0, 0, 0])))
    if bad_crc:
        frame[4] ^= 0x01
    return bytes(frame)


@cocotb.test()
async def exact_counts_bad_dllp(dut):
    """Bad DLLP CRCs and flagged DLLPs, up to four per beat: BAD_DLLP equals the model."""
    tb = TlTb(dut, seed=1142, budget=200_000)
    partner = tb.partner
    rng = random.Random(1142)
    await tb.reset()
    await tb.bring_up()
    await clear_counters(tb)
    wire = WireModel(tb)
    for burst in range(300):
        for _ in range(rng.randint(1, 8)):
            kind = rng.random()
            if kind < 0.5:
                partner.send_raw(Packet(DLLP, nop_frame(bad_crc=True), note="bad CRC"))
            elif kind < 0.6:
                partner.send_raw(Packet(DLLP, nop_frame(), err=True, note="flagged"))
            else:
                partner.send_raw(Packet(DLLP, nop_frame(), note="NOP"))
        await tb.cycles(rng.randint(1, 12))
    await tb.wait_for(lambda: not partner.inject, 10_000, "DLLPs sent")
    await tb.cycles(200)
    counts = await error_counts(tb)
    model = wire.model.counts
    tb.log.info("model: %s, most bad in a beat %d", dict(model), wire.most_bad_in_a_beat())
    assert wire.most_bad_in_a_beat() == 4, "no beat carried four bad DLLPs"
    assert counts[tl.ERR_BAD_DLLP] == model["bad_dllp"], \
        f"BAD_DLLP {counts[tl.ERR_BAD_DLLP]}, model {model['bad_dllp']}"
    address = EP_BAR32 + 0x100
    assert (await tb.axi.read(address, 64)).resp == tl.AXI_OKAY, "no traffic after the bad DLLPs"
    tb.scoreboard.checks += 1
    tb.final_check()


def crosses_4k(n):
    """A write of two DWs across a 4 KiB boundary, which is malformed."""
    return tlpmod.mem_write(0xA_0000 + 0x1000 * (n % 64) + 0xFFC, pattern(n, 8))


def malformed(raw):
    head = tlpmod.decode(raw)
    size = 4 * head.dw_length
    return head.is_mem and head.has_data and head.address // 4096 != (head.address + size - 1) // 4096


@cocotb.test()
async def exact_counts_malformed(dut):
    """Malformed TLPs up to four per beat, severity non-fatal: MALFORMED equals the model."""
    tb = TlTb(dut, seed=1143, budget=200_000)
    partner = tb.partner
    rng = random.Random(1143)
    await tb.reset()
    await tb.bring_up()
    await tb.write_reg(SEVERITY, regmap.SEVERITY_RESET & ~(1 << tl.ERR_MALFORMED))
    await clear_counters(tb)
    assert partner.next_transmit_seq == 0
    wire = WireModel(tb, classify=malformed)
    inbound = tb.scoreboard.inbound
    deliver = inbound.link_delivered

    def delivered(raw):
        if not malformed(raw):
            deliver(raw)
    inbound.link_delivered = delivered
    for n in range(400):
        partner.send_tlp(crosses_4k(n) if rng.random() < 0.7 else small_write(n))
        if n % 50 == 49:
            await tb.cycles(100)
    await tb.wait_for(lambda: not partner.tl_queue, 50_000, "TLPs sent")
    await tb.quiesce()
    await tb.cycles(500)
    counts = await error_counts(tb)
    expected = sum(1 for outcome in wire.outcomes if outcome)
    tb.log.info("%d malformed delivered, most bad in a beat %d", expected,
                max(wire.beat_bad, default=0))
    assert counts[tl.ERR_MALFORMED] == expected, \
        f"MALFORMED {counts[tl.ERR_MALFORMED]}, model {expected}"
    assert not tb.level(CONTAIN) and tb.dl_up, "a non-fatal malformed TLP started containment"
    for n in range(64):
        assert tb.ram.read(0xA_0000 + 0x1000 * n + 0xFFC, 8) == bytes(8), "a malformed write landed"
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def exact_counts_several_units(dut):
    """UR and poisoned TLPs from several paths at once: counts equal the TLPs sent."""
    tb = TlTb(dut, seed=1144, budget=300_000)
    partner = tb.partner
    rng = random.Random(1144)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(1144)
    tb.ram.write(0, pattern(3, 0x10_0000))
    await tb.set_firewall(0, 0, 0x00FF_FFFF, 0x7)
    await clear_counters(tb)
    capture = ReadCapture(tb)

    # outbound reads held at the partner, answered later with a poisoned completion
    held = []
    capture_take = capture.take

    def take(raw, head):
        if head.is_mem and not head.has_data:
            held.append((tb.cycle, head))
            return True
        return capture_take(raw, head)
    tb.request_filter = take
    tasks = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x200 * n, 64)) for n in range(20)]
    await tb.wait_for(lambda: len(held) >= 20, 10_000, "reads at the partner")

    unsupported = poisoned = 0
    for n in range(240):
        kind = n % 6
        if kind == 0:
            partner.send_tlp(tlpmod.mem_write(0x4000_0000 + 0x100 * n, pattern(n, 64)))
            unsupported += 1
        elif kind == 1:
            capture.send(0x4000_0000 + 0x100 * n, 64)
            unsupported += 1
        elif kind == 2:
            raw = tlpmod.encode_request(tlpmod.FMT_3DW, tlpmod.TYPE_IO, REQUESTER, 128 + n % 64,
                                        0x100, 1, 0xF, 0)
            partner.send_tlp(raw)
            unsupported += 1
        elif kind == 3:
            partner.send_tlp(tlpmod.mem_write(0x20_0000 + 0x100 * n, pattern(n, 64), ep=True))
            poisoned += 1
        elif kind == 4 and held:
            _, head = held.pop(0)
            for raw in tl.completions_for_read(head, tb.endpoint_bytes, EP_ID, ep_last=True):
                partner.send_tlp(raw)
            poisoned += 1
        else:
            raw = tlpmod.encode_request(tlpmod.FMT_3DW, tlpmod.TYPE_CFG0, REQUESTER, 192 + n % 64,
                                        0x10, 1, 0xF, 0)
            partner.send_tlp(raw)
            unsupported += 1
        if rng.random() < 0.1:
            await tb.cycles(rng.randint(1, 30))
    for _, head in held:
        answer(tb, head)
    for task in tasks:
        result = await task
        assert result.resp in (tl.AXI_OKAY, tl.AXI_SLVERR)
    await tb.wait_for(lambda: not partner.tl_queue, 50_000, "TLPs sent")
    await tb.quiesce()
    await tb.cycles(1000)
    counts = await error_counts(tb)
    assert (counts[tl.ERR_UR], counts[tl.ERR_POISONED]) == (unsupported, poisoned), \
        f"UR {counts[tl.ERR_UR]} for {unsupported} sent, POISONED {counts[tl.ERR_POISONED]} " \
        f"for {poisoned} sent"
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def counter_saturation(dut):
    """65,540 bad DLLPs, four per beat: BAD_DLLP counts exactly, then stays at 0xFFFF."""
    tb = TlTb(dut, seed=1145, budget=200_000, slave_backpressure=False)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    await clear_counters(tb)
    wire = WireModel(tb)
    checkpoint = 60_000
    total = COUNT_MAX + 5
    sent = 0
    for target in (checkpoint, total):
        while sent < target:
            chunk = min(400, target - sent)
            for _ in range(chunk):
                partner.send_raw(Packet(DLLP, nop_frame(bad_crc=True), note="bad CRC"))
            sent += chunk
            await tb.wait_for(lambda: len(partner.inject) < 40, 2000, "bad DLLPs sent")
        await tb.wait_for(lambda: not partner.inject, 2000, "bad DLLPs sent")
        await tb.cycles(100)
        count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_BAD_DLLP)
        want = min(wire.model.counts["bad_dllp"], COUNT_MAX)
        assert wire.model.counts["bad_dllp"] == target
        assert count == want, f"BAD_DLLP {count:#x} after {target} bad DLLPs, expected {want:#x}"
    assert wire.most_bad_in_a_beat() == 4
    tb.scoreboard.checks += 1
    tb.final_check()


class OneBadPerBeat:
    """Puts one bad DLLP at the start of each receive beat while any are owed."""

    def __init__(self, tb):
        self.owed = 0
        self.sent = 0
        self._fresh = False
        partner = tb.partner
        packer = tb.lphy.packer
        pull = partner.pull_tx
        next_beat = packer.next_beat

        def pulled():
            if self._fresh and self.owed:
                self._fresh = False
                self.owed -= 1
                self.sent += 1
                return Packet(DLLP, nop_frame(bad_crc=True), note="bad CRC")
            self._fresh = False
            return pull()

        def beat(source):
            self._fresh = True
            return next_beat(source)
        partner.pull_tx = pulled
        packer.next_beat = beat


@cocotb.test()
async def counter_saturation_one_per_beat(dut):
    """65,540 bad DLLPs, one per beat: BAD_DLLP counts exactly, then stays at 0xFFFF."""
    tb = TlTb(dut, seed=1146, budget=150_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await clear_counters(tb)
    source = OneBadPerBeat(tb)
    wire = WireModel(tb)
    for target in (60_000, COUNT_MAX + 5):
        source.owed = target - source.sent
        await tb.wait_for(lambda: not source.owed, 120_000, "bad DLLPs sent")
        await tb.cycles(100)
        count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_BAD_DLLP)
        want = min(wire.model.counts["bad_dllp"], COUNT_MAX)
        assert wire.model.counts["bad_dllp"] == target
        assert count == want, f"BAD_DLLP {count:#x} after {target} bad DLLPs, expected {want:#x}"
    assert wire.most_bad_in_a_beat() == 1
    address = EP_BAR32 + 0x100
    assert (await tb.axi.read(address, 64)).resp == tl.AXI_OKAY, "no traffic after the bad DLLPs"
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# Outbound writes at DL_Up fall
# =============================================================================

async def writes_at_dl_up_fall_sweep(dut, seed, backpressure):
    tb = TlTb(dut, seed=seed, budget=600_000, slave_backpressure=backpressure)
    edges = EdgeLog(tb)
    await tb.reset()
    await tb.bring_up()
    sizes = (128, 1024, 256, 512)
    okay = slverr = 0
    wrong = []
    late = []
    for offset in range(0, 40):
        await tb.quiesce()
        first_w = len(edges.w_last)
        start = tb.cycle
        events = []
        for n, size in enumerate(sizes):
            address = EP_BAR32 + 0x1_0000 * (offset % 8) + 0x800 * n
            events.append(tb.axi.init_write(address, pattern(offset + n, size)))
        await tb.cycles(offset)
        tb.log.info("offset %d: writes queued at cycle %d, LinkUp dropped at %d", offset, start,
                    tb.cycle + 1)
        tb.lphy.drop_link(150)
        for event in events:
            await tb.wait_for(lambda: event.is_set(), 5000, f"offset {offset}: B")
        await tb.wait_for(lambda: edges.dl_down_after(start) is not None, 200,
                          f"offset {offset}: DL_Up falling")
        down = edges.dl_down_after(start)
        assert down is not None, (f"offset {offset}: DL_Up did not fall after cycle {start}; DL_Up "
                                  f"changes {edges.dl_up_changes[-4:]}, link {tb.lphy.link_events[-4:]}")
        ends = edges.w_last[first_w:first_w + len(sizes)]
        assert len(ends) == len(sizes), f"offset {offset}: {len(ends)} W ends for {len(sizes)} writes"
        for n, (event, end) in enumerate(zip(events, ends)):
            want = outcomes.write_response_at_dl_down(end, down)
            got = event.data.resp
            if got != want:
                wrong.append(f"offset {offset} write {n}: last W {end - down:+d} cycles from the "
                             f"first DL_Up low cycle, response {got}, expected {want}")
                tb.log.warning(wrong[-1])
            okay += want == tl.AXI_OKAY
            slverr += want == tl.AXI_SLVERR
        await wait_restart(tb, f"offset {offset}")
        back = edges.dl_up_after(down)
        beats = [c - down for c in edges.tx_tlp_beats if down <= c < (back or tb.cycle)]
        starts = [c - down for c in edges.tx_tlp_starts if down <= c < (back or tb.cycle)]
        if beats:
            late.append(f"offset {offset}: TLP beats at {beats[:4]} cycles after DL_Up fell, "
                        f"TLP starts at {starts[:4]}")
            tb.log.warning(late[-1])
    tb.log.info("%d writes expected OKAY, %d SLVERR", okay, slverr)
    assert okay and slverr, "the sweep never crossed the last W beat"
    assert not wrong, f"{len(wrong)} responses against the rule: " + "; ".join(wrong[:8])
    assert not late, "TLPs on LPHY transmit after DL_Up fell: " + "; ".join(late[:8])
    tb.check_exactly_one_outcome()
    tb.final_check()


@cocotb.test()
async def writes_at_dl_up_fall(dut):
    """LinkUp loss swept cycle by cycle across four writes: B by the W rule, no late TLP."""
    await writes_at_dl_up_fall_sweep(dut, 1151, False)


@cocotb.test()
async def writes_at_dl_up_fall_backpressure(dut):
    """The same sweep with W beats taken under random slave backpressure."""
    await writes_at_dl_up_fall_sweep(dut, 1152, True)
