# =============================================================================
# test_tl_gaps.py : posted order wrap, 64 KiB bursts, per-event counts
# =============================================================================

import cocotb
from cocotbext.axi import AxiResp
from cocotbext.pcie.core.dllp import Dllp

from frp_env import crc
from frp_env.lphy import DLLP, Packet
from frp_env.partner import FC_CPL, FC_NP, FC_P, UPDATE_TYPES, fc_dllp
from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import discard, events, regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.credits import CreditGate
from test_tl_closure import CONTAIN, clear_counters, model_outcomes
from test_tl_env import TlTb, pattern
from test_tl_inbound import ReadCapture

SEVERITY = 0x108
ERR_DLPE = 5
ERR_RX_OVERFLOW = 8
ERR_FCPE = 9
BEAT_BYTES = 128
RAW_ID = 0xFF


async def count_of(tb, error):
    return await tb.read_reg(tl.REG_ERR_COUNT + 4 * error)


async def non_fatal(tb, error):
    await tb.write_reg(SEVERITY, regmap.SEVERITY_RESET & ~(1 << error))


async def wait_queue_steady(tb):
    """Wait until the partner's TLP queue keeps its length for 200 cycles, 40 steps at most."""
    partner = tb.partner
    previous = None
    for _ in range(40):
        await tb.cycles(200)
        if len(partner.tl_queue) == previous:
            break
        previous = len(partner.tl_queue)


class PostedCreditWatch:
    """The posted credits of the block as the model follows them from the partner's side.

    Every UpdateFC-P feeds the model, and each memory write the partner sends
    is charged to it, noted in ``fitted`` by address and, when it does not
    fit, by its note in ``overflowed``. With ``bypass`` set the partner no
    longer sees UpdateFC-P, so a test can send past the credits.
    """

    def __init__(self, tb, notes):
        header, data = tb.cfg.advertised[FC_P]
        self.model = events.ReceiveCredits(header, data)
        self.bypass = False
        self.fitted = {}
        self.overflowed = []
        partner = tb.partner
        receive_update = partner._receive_updatefc
        partner_sent = tb.scoreboard.partner_sent

        def update(dllp):
            if dllp.type == UPDATE_TYPES[FC_P]:
                self.model.advertised(dllp.hdr_fc, dllp.data_fc)
                if self.bypass:
                    return
            receive_update(dllp)

        def transmitted(raw):
            head = tlpmod.decode(raw)
            if head.is_mem and head.has_data:
                fits = self.model.sent(1, (4 * head.dw_length + 15) // 16)
                self.fitted[head.address] = fits
                if not fits:
                    self.overflowed.append(notes[head.address])
            partner_sent(raw)

        partner._receive_updatefc = update
        tb.scoreboard.partner_sent = transmitted
        tb.scoreboard.inbound.link_delivered = lambda raw: None


class BeatLog:
    """The notes of the packets that went into each receive beat."""

    def __init__(self, tb):
        self.beats = []
        packer = tb.lphy.packer
        next_beat = packer.next_beat

        def beat(pull):
            taken = []

            def pulled():
                packet = pull()
                if packet is not None:
                    taken.append(packet.note)
                return packet
            result = next_beat(pulled)
            if taken:
                self.beats.append(taken)
            return result
        packer.next_beat = beat

    def together(self, notes):
        return any(set(notes) <= set(beat) for beat in self.beats)


# =============================================================================
# Inbound posted order across the retired count's wrap
# =============================================================================

@cocotb.test()
async def posted_order_wrap(dut):
    """A held B, 2,100 unsupported writes, then a read: no AR before the held B."""
    tb = TlTb(dut, seed=1301, budget=200_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    await tb.set_firewall(0, 0, 0x00FF_FFFF, 0x7)
    firewall = regmap.Firewall()
    firewall.program(0, 0, 0x00FF_FFFF, 0x7)
    await clear_counters(tb)
    outcomes = model_outcomes(tb, firewall, "unsupported")

    address = 0x6_0000
    old = pattern(3, 256)
    new = pattern(4, 256)
    tb.ram.write(address, old)
    tb.hold_b(True)
    partner.send_tlp(tlpmod.mem_write(address, new))
    await tb.wait_for(lambda: tb.m_aw, 5000, "the first write's AW")

    for n in range(2100):
        partner.send_tlp(tlpmod.mem_write(0x4000_0000 + 0x40 * n, pattern(n, 4)))
    capture = ReadCapture(tb)
    tag = capture.send(address, 256)

    # B stays held until the partner has sent everything or the block has
    # stopped taking TLPs, which it may do by holding credits, and then longer
    left = None
    for _ in range(100):
        if not partner.tl_queue or len(partner.tl_queue) == left:
            break
        left = len(partner.tl_queue)
        await tb.cycles(500)
    await tb.cycles(3000)
    early = list(tb.m_ar)
    held_b = len(tb.m_b)
    tb.log.info("B held to cycle %d with %d TLPs not yet sent", tb.cycle, len(partner.tl_queue))

    tb.hold_b(False)
    await tb.wait_for(lambda: not partner.tl_queue, 50_000, "the unsupported writes and the read sent")
    await tb.wait_for(lambda: capture.done(tag), 20_000, "the read's completions")
    unsupported = outcomes.count("unsupported")
    assert unsupported == 2100, f"the model found {unsupported} unsupported writes"
    assert held_b == 0, f"{held_b} B responses while B was held"
    assert not early, f"AR at {early[0][1]:#x} issued at cycle {early[0][0]} ahead of the held B"
    assert tb.m_ar[0][0] > tb.m_b[0], \
        f"AR at cycle {tb.m_ar[0][0]}, the held write's B at cycle {tb.m_b[0]}"
    capture.check(tag)
    assert tb.ram.read(address, 256) == new

    count = await count_of(tb, tl.ERR_UR)
    assert count == unsupported, f"UR counted {count} for {unsupported} unsupported writes"
    assert not tb.level(CONTAIN) and tb.dl_up, "the unsupported writes started containment"
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


# =============================================================================
# Outbound bursts across a 64 KiB boundary
# =============================================================================

class RawBursts:
    """Single AXI bursts on the slave port, past the manager's 4 KiB split.

    They use one ID that the manager is kept from while they are owed, and
    their responses are taken out before the manager sees them.
    """

    def __init__(self, tb):
        self.tb = tb
        self.write_if = tb.axi.write_if
        self.read_if = tb.axi.read_if
        self.b = []
        self.r = []
        self.writes_owed = 0
        self.reads_owed = 0
        put_b = self.write_if.tag_context_manager.put_resp
        put_r = self.read_if.tag_context_manager.put_resp

        def take_b(tag, resp):
            if tag == RAW_ID and self.writes_owed:
                self.writes_owed -= 1
                self.write_if.active_id[RAW_ID] -= 1
                self.b.append(resp)
                return
            put_b(tag, resp)

        def take_r(tag, resp):
            if tag == RAW_ID and self.reads_owed:
                self.r.append(resp)
                if int(resp.rlast):
                    self.reads_owed -= 1
                    self.read_if.active_id[RAW_ID] -= 1
                return
            put_r(tag, resp)
        self.write_if.tag_context_manager.put_resp = take_b
        self.read_if.tag_context_manager.put_resp = take_r

    async def write(self, address, data, size):
        width = 1 << size
        beats = (address % width + len(data) + width - 1) // width
        aw = self.write_if.aw_channel._transaction_obj()
        aw.awid = RAW_ID
        aw.awaddr = address
        aw.awlen = beats - 1
        aw.awsize = size
        aw.awburst = 1
        aw.awlock = 0
        aw.awcache = 0b0011
        aw.awprot = 0b010
        self.writes_owed += 1
        self.write_if.active_id[RAW_ID] += 1
        first = len(self.b)
        await self.write_if.aw_channel.send(aw)

        end = address + len(data)
        beat_address = address
        for beat in range(beats):
            lane_end = (beat_address & ~(width - 1)) + width
            value = 0
            strobe = 0
            for byte_address in range(beat_address, min(lane_end, end)):
                lane = byte_address % BEAT_BYTES
                value |= data[byte_address - address] << (8 * lane)
                strobe |= 1 << lane
            w = self.write_if.w_channel._transaction_obj()
            w.wdata = value
            w.wstrb = strobe
            w.wlast = int(beat == beats - 1)
            await self.write_if.w_channel.send(w)
            beat_address = lane_end
        await self.tb.wait_for(lambda: len(self.b) > first, 20_000, f"B of the burst at {address:#x}")
        return int(self.b[first].bresp)

    async def read(self, address, beats, size):
        ar = self.read_if.ar_channel._transaction_obj()
        ar.arid = RAW_ID
        ar.araddr = address
        ar.arlen = beats - 1
        ar.arsize = size
        ar.arburst = 1
        ar.arlock = 0
        ar.arcache = 0b0011
        ar.arprot = 0b010
        self.reads_owed += 1
        self.read_if.active_id[RAW_ID] += 1
        first = len(self.r)
        await self.read_if.ar_channel.send(ar)
        await self.tb.wait_for(lambda: not self.reads_owed, 20_000, f"R of the burst at {address:#x}")
        return self.r[first:]


def manager_bursts(address, length, size):
    """(address, beats) of the bursts the AXI manager makes of one access."""
    width = 1 << size
    aligned = address & ~(width - 1)
    cycles = (length + address % width + width - 1) // width
    bursts = []
    current = address
    left = 0
    for k in range(cycles):
        if not left:
            beats = min(cycles - k, 256)
            beats = (min(beats * width, 0x1000 - (current & 0xFFF)) + width - 1) // width
            bursts.append((current, beats))
            left = beats
        left -= 1
        current = aligned + width if k == 0 else current + width
    return bursts


def header_fields(head):
    return head.address, head.dw_length, head.first_be, head.last_be


def describe(tlps):
    return ", ".join(f"{a:#x}/{n}/{f:x}{l:x}" for a, n, f, l in tlps)


# Start below the boundary by at most 512 bytes, so that every split
# piece past the first starts on a 512-byte boundary (see discard.split_spans).
CASES = (
    (4, 8, 7), (1, 2, 7), (127, 300, 7), (128, 640, 7), (200, 1500, 7), (384, 4580, 7),
    (511, 600, 5), (512, 4608, 7), (60, 200, 2), (3, 1000, 2), (300, 9000, 7), (17, 5000, 5),
)


def boundaries():
    for n, case in enumerate(CASES):
        base = EP_BAR64 if n % 3 == 2 else EP_BAR32
        yield base + 0x1_0000 * (1 + n % 12), case


@cocotb.test()
async def bursts_across_64k_writes(dut):
    """Writes across 64 KiB boundaries, split and single bursts: TLPs, bytes, B."""
    tb = TlTb(dut, seed=1311, budget=400_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(11)
    raw = RawBursts(tb)
    mismatches = []
    checked = {"bursts": 0, "tlps": 0}

    async def check_tlps(what, first, want):
        await tb.wait_for(lambda: len(write_heads(tb, first)) >= len(want), 20_000,
                          f"{what}: {len(want)} TLPs at the partner")
        await tb.cycles(200)
        got = [header_fields(head) for head in write_heads(tb, first)]
        if got != want:
            mismatches.append(f"{what}: TLPs {describe(got)}, model {describe(want)}")
        checked["tlps"] += len(want)

    for n, (boundary, (below, length, size)) in enumerate(boundaries()):
        start = boundary - below
        data = pattern(n + 30, length)

        # the manager splits at 4 KiB, so its first burst ends on the boundary
        first = len(tb.partner_log)
        want = []
        for burst, beats in manager_bursts(start, length, size):
            stop = min(start + length, (burst & ~((1 << size) - 1)) + (beats << size))
            want += discard.request_tlps(burst, stop, tb.cfg.mps)
        tb.scoreboard.axi_slave_write(start, data)
        result = await tb.axi.write(start, data, size=size)
        assert result.resp == AxiResp.OKAY, f"write {start:#x}+{length}: response {result.resp}"
        await check_tlps(f"split write {start:#x}+{length} size {size}", first, want)

        # one burst across the boundary when it fits in 256 beats
        width = 1 << size
        if (start % width + length + width - 1) // width > 256:
            continue
        start += 0x2_0000
        first = len(tb.partner_log)
        want = discard.request_tlps(start, start + length, tb.cfg.mps)
        tb.scoreboard.axi_slave_write(start, data)
        resp = await raw.write(start, data, size)
        assert resp == AxiResp.OKAY, f"burst {start:#x}+{length}: response {resp}"
        await check_tlps(f"burst {start:#x}+{length} size {size}", first, want)
        checked["bursts"] += 1

    await tb.quiesce()
    tb.log.info("%d single bursts across the boundary, %d TLPs checked", checked["bursts"],
                checked["tlps"])
    assert not mismatches, "; ".join(mismatches[:6])
    tb.scoreboard.check_outbound_writes()
    for address, value in tb.scoreboard.mirror.items():
        if tb.endpoint_bytes(address, 1)[0] != value:
            raise AssertionError(f"endpoint memory at {address:#x} differs from the model")
    tb.check_exactly_one_outcome()
    tb.final_check()


def write_heads(tb, first):
    return [tlpmod.decode(raw) for _, raw in tb.partner_log[first:]
            if tlpmod.decode(raw).is_mem and tlpmod.decode(raw).has_data]


def read_heads(tb, first):
    return [tlpmod.decode(raw) for _, raw in tb.partner_log[first:]
            if tlpmod.decode(raw).is_mem and not tlpmod.decode(raw).has_data]


@cocotb.test()
async def bursts_across_64k_reads(dut):
    """Reads across 64 KiB boundaries, split and single bursts: TLPs, data, responses."""
    tb = TlTb(dut, seed=1312, budget=400_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(12)
    raw = RawBursts(tb)
    mismatches = []
    checked = {"bursts": 0, "tlps": 0}

    def compare(what, first, want):
        got = [header_fields(head) for head in read_heads(tb, first)]
        if got != want:
            mismatches.append(f"{what}: TLPs {describe(got)}, model {describe(want)}")
        checked["tlps"] += len(want)

    for n, (boundary, (below, length, size)) in enumerate(boundaries()):
        start = boundary - below
        width = 1 << size

        first = len(tb.partner_log)
        want = []
        for burst, beats in manager_bursts(start, length, size):
            want += discard.request_tlps(*discard.read_span(burst, beats, size), tb.cfg.mrrs)
        result = await tb.axi.read(start, length, size=size)
        what = f"split read {start:#x}+{length} size {size}"
        assert result.resp == AxiResp.OKAY, f"{what}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(start, length), f"{what}: data differs"
        compare(what, first, want)

        beats = (start % width + length + width - 1) // width
        if beats > 256:
            continue
        start += 0x2_0000
        first = len(tb.partner_log)
        span = discard.read_span(start, beats, size)
        want = discard.request_tlps(*span, tb.cfg.mrrs)
        what = f"burst {start:#x} of {beats} beats size {size}"
        responses = await raw.read(start, beats, size)
        assert len(responses) == beats, f"{what}: {len(responses)} R beats"
        beat_address = start
        for k, r in enumerate(responses):
            assert int(r.rresp) == AxiResp.OKAY, f"{what}: beat {k} response {int(r.rresp)}"
            assert int(r.rlast) == (k == beats - 1), f"{what}: RLAST on beat {k}"
            lane_end = (beat_address & ~(width - 1)) + width
            data = int(r.rdata).to_bytes(BEAT_BYTES, "little")
            lanes = slice(beat_address % BEAT_BYTES, (lane_end - 1) % BEAT_BYTES + 1)
            if data[lanes] != tb.endpoint_bytes(beat_address, lane_end - beat_address):
                raise AssertionError(f"{what}: beat {k} data differs from the endpoint memory")
            beat_address = lane_end
        compare(what, first, want)
        checked["bursts"] += 1

    tb.log.info("%d single bursts across the boundary, %d TLPs checked", checked["bursts"],
                checked["tlps"])
    assert not mismatches, "; ".join(mismatches[:6])
    tb.check_exactly_one_outcome()
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# Several error events in one receive beat
# =============================================================================

def frame(dllp, note):
    return Packet(DLLP, crc.frame_dllp(dllp.pack()), note=note)


async def count_group(tb, beats, error, name, n, sent, notes, dllps, want):
    """Send DLLPs that must share a receive beat, then check the error counter against the model.

    The miss is returned as a message, or None, and the counter is cleared.
    """
    for note, dllp in zip(notes, dllps):
        tb.partner.send_raw(frame(dllp, note))
    await tb.wait_for(lambda: not tb.partner.inject, 2000, f"{sent} sent")
    await tb.cycles(100)
    assert beats.together(notes), f"group {n}: the {sent} did not share a beat"
    count = await count_of(tb, error)
    tb.log.info("group %d: model %d %s, counter %d", n, want, name, count)
    await tb.write_reg(tl.REG_ERR_COUNT + 4 * error, 0)
    if count != want:
        return f"group {n}: {name} counted {count}, model {want}"
    return None


@cocotb.test()
async def fcpe_four_per_beat(dut):
    """Four bad UpdateFCs in one receive beat count four FCPE events."""
    tb = TlTb(dut, seed=1321, budget=100_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    await tb.quiesce()
    await non_fatal(tb, ERR_FCPE)
    await clear_counters(tb)
    beats = BeatLog(tb)
    gate = CreditGate(partner.credits)
    wrong = []
    (p_hdr, p_data), (np_hdr, np_data) = partner.credits[FC_P], partner.credits[FC_NP]

    groups = (
        [(FC_CPL, 4, 0), (FC_CPL, 0, 16), (FC_CPL, 1, 1), (FC_CPL, 2, 0)],
        [(FC_P, p_hdr + 129, p_data), (FC_NP, np_hdr, np_data + 2049),
         (FC_P, p_hdr, p_data + 2049), (FC_NP, np_hdr + 129, np_data)],
        [(FC_P, p_hdr, p_data), (FC_P, p_hdr + 150, p_data), (FC_NP, np_hdr, np_data),
         (FC_CPL, 0, 8)],
    )
    for n, group in enumerate(groups):
        notes = [f"bad fc {n}.{k}" for k in range(len(group))]
        want = sum(not gate.update(fc_type, hdr % 256, data % 4096) for fc_type, hdr, data in group)
        dllps = [fc_dllp(UPDATE_TYPES, fc_type, hdr, data) for fc_type, hdr, data in group]
        miss = await count_group(tb, beats, ERR_FCPE, "FCPE", n, "UpdateFCs", notes, dllps, want)
        if miss:
            wrong.append(miss)
    assert not wrong, "; ".join(wrong)
    assert not tb.level(CONTAIN) and tb.dl_up, "a non-fatal FCPE started containment"
    address = EP_BAR32 + 0x100
    assert (await tb.axi.read(address, 64)).resp == tl.AXI_OKAY, "no traffic after the UpdateFCs"
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def dlpe_two_per_beat(dut):
    """Two Acks naming no outstanding TLP in one receive beat count two DLPE events."""
    tb = TlTb(dut, seed=1322, budget=100_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    await non_fatal(tb, ERR_DLPE)
    await clear_counters(tb)
    beats = BeatLog(tb)
    for n in range(4):
        tb.scoreboard.axi_slave_write(EP_BAR32 + 0x40 * n, pattern(n, 64))
        await tb.axi.write(EP_BAR32 + 0x40 * n, pattern(n, 64))
    await tb.quiesce()
    await tb.cycles(200)

    # the block has nothing outstanding, so only ACKD_SEQ may be named
    ackd = (partner.next_rcv_seq - 1) % 4096
    bad = (ackd + 1000) % 4096
    groups = ([bad, (bad + 7) % 4096], [bad, ackd], [ackd, bad], [bad, bad, ackd, bad])
    wrong = []
    for n, group in enumerate(groups):
        notes = [f"ack {n}.{k}" for k in range(len(group))]
        want = sum(events.acknak_protocol_error(ackd, (ackd + 1) % 4096, seq) for seq in group)
        dllps = [Dllp.create_ack(seq) for seq in group]
        miss = await count_group(tb, beats, ERR_DLPE, "DLPE", n, "Acks", notes, dllps, want)
        if miss:
            wrong.append(miss)
    assert not wrong, "; ".join(wrong)
    assert not tb.level(CONTAIN) and tb.dl_up, "a non-fatal DLPE started containment"
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def rx_overflow_per_beat(dut):
    """Posted TLPs past the advertised headers, four to a beat: each one RX_OVERFLOW."""
    tb = TlTb(dut, seed=1323, budget=200_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    await non_fatal(tb, ERR_RX_OVERFLOW)
    await clear_counters(tb)
    beats = BeatLog(tb)
    header = tb.cfg.advertised[FC_P][0]
    notes = {}
    watch = PostedCreditWatch(tb, notes)
    overflowed = watch.overflowed
    sent = watch.fitted

    # fill the posted buffer behind a held AXI master, then send past the limit
    tb.hold_writes(True)
    for n in range(header + 24):
        notes[0x20_0000 + 0x100 * n] = f"write {n}"
        partner.send_tlp(tlpmod.mem_write(0x20_0000 + 0x100 * n, pattern(n, 4)), note=f"write {n}")
    await wait_queue_steady(tb)
    await tb.cycles(2000)
    assert partner.tl_queue, "every write fitted in the advertised credits"
    assert not overflowed, "the partner overflowed the block while it kept to the credits"
    before = await count_of(tb, ERR_RX_OVERFLOW)
    assert before == 0, f"RX_OVERFLOW counted {before} before any TLP passed the credits"

    watch.bypass = True
    partner.tx_limit[FC_P] = [None, None]
    await tb.wait_for(lambda: not partner.tl_queue, 10_000, "writes past the credits sent")
    await tb.quiesce()
    await tb.cycles(300)
    count = await count_of(tb, ERR_RX_OVERFLOW)
    most = max((len(set(beat) & set(overflowed)) for beat in beats.beats), default=0)
    tb.log.info("%d TLPs past the credits, RX_OVERFLOW %d, most of them in a beat %d",
                len(overflowed), count, most)
    assert len(overflowed) >= 8 and most >= 3, "the writes past the credits did not share beats"
    assert count == len(overflowed), f"RX_OVERFLOW counted {count}, model {len(overflowed)}"
    assert not tb.level(CONTAIN) and tb.dl_up, "a non-fatal overflow started containment"

    # the writes within the credits land, the others never do
    tb.hold_writes(False)
    await tb.wait_for(lambda: len(tb.m_b) == len(tb.m_aw) and len(tb.m_aw) >= len(sent) - len(overflowed),
                      20_000, "the held writes on AXI")
    await tb.cycles(500)
    for n in range(header + 24):
        address = 0x20_0000 + 0x100 * n
        want = pattern(n, 4) if sent.get(address) else bytes(4)
        assert tb.ram.read(address, 4) == want, f"write {n} at {address:#x}: memory differs"
    tb.scoreboard.checks += 1
    tb.final_check()
