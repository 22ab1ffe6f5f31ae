# =============================================================================
# test_err_design.py : issued writes in containment and exact error counts
# =============================================================================

import collections
import random
import zlib

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.dllp import Dllp

from frp_env import crc
from frp_env.lphy import DLLP, TLP, Packet
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_regs_ctm import CONTAIN, REQUESTER, RegsTb

WRITE_BYTES = 512
WRITES_PER_ROUND = 48
ROUND_BASE = 0x0040_0000
ROUND_STRIDE = 0x0010_0000
ERR_BAD_TLP = 0
ERR_BAD_DLLP = 1
ERR_DUP_TLP = 4
ERR_DLPE = 5
ERR_SURPRISE = 6
ERR_MALFORMED = 10
ERR_NULLIFIED = 22


def payload(seed, size):
    """Bytes that are never zero, so an unwritten byte is told apart."""
    return bytes(1 + (seed * 37 + k * 11 + (k >> 5)) % 255 for k in range(size))


# =============================================================================
# AXI master monitor
# =============================================================================

class MasterLog:
    """Cycles of AW, last W and B handshakes on the AXI master."""

    def __init__(self, tb):
        self.tb = tb
        self.aw = []
        self.w_last = []
        self.b = []
        self.awvalid = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.tb.in_reset:
                continue
            cycle = self.tb.cycle
            if int(dut.m_axi_awvalid.value):
                self.awvalid.append(cycle)
                if int(dut.m_axi_awready.value):
                    self.aw.append(cycle)
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) \
                    and int(dut.m_axi_wlast.value):
                self.w_last.append(cycle)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b.append(cycle)

    @staticmethod
    def upto(log, cycle):
        return sum(1 for when in log if when <= cycle)


def set_write_backpressure(tb, rate, seed):
    channels = tb.ram.write_if
    for n, channel in enumerate((channels.aw_channel, channels.w_channel, channels.b_channel)):
        rng = random.Random(seed + n)

        def pauses(rng=rng, rate=rate if n else 0.2):
            while True:
                yield rng.random() < rate
        channel.set_pause_generator(pauses())


# =============================================================================
# Containment during long inbound writes
# =============================================================================

async def torn_write_round(tb, log, index, trigger):
    """Long writes under W and B backpressure, containment at a random cycle."""
    rng = tb.rng
    base = ROUND_BASE + ROUND_STRIDE * index
    writes = []
    for n in range(WRITES_PER_ROUND):
        offset = 4 * rng.randrange(0, (0x1000 - WRITE_BYTES) // 4)
        address = base + 0x1000 * n + offset
        data = payload(index * 64 + n, WRITE_BYTES)
        writes.append((address, data))
    set_write_backpressure(tb, rng.choice([0.5, 0.7, 0.85]), tb.seed + 100 * index)

    aw_start = len(log.aw)
    for address, data in writes:
        tb.partner.send_tlp(tlpmod.mem_write(address, data))
    await tb.wait_for(lambda: len(log.aw) > aw_start, 20_000, f"round {index}: first AW")
    await tb.cycles(rng.randint(0, 400))

    start = tb.cycle
    if trigger == "dlpe":
        # an Ack naming a sequence number that was never sent
        tb.partner.send_raw_dllp(Dllp.create_ack(2000))
    else:
        tb.lphy.drop_link(rng.randint(20, 200))
    await tb.wait_for(lambda: tb.level(CONTAIN), 5000, f"round {index}: contain_o")
    rise = tb.level_rise(CONTAIN, start)
    tb.partner.tl_queue.clear()

    # writes issued at entry and not yet through W and B
    issued = MasterLog.upto(log.aw, rise) + (1 if rise in log.awvalid
                                              and rise not in log.aw else 0)
    w_owed = issued - MasterLog.upto(log.w_last, rise)
    b_owed = issued - MasterLog.upto(log.b, rise)

    await tb.wait_for(lambda: tb.level_fall(CONTAIN, rise) is not None, 60_000,
                      f"round {index}: containment end")
    end = tb.level_fall(CONTAIN, rise)
    await tb.bring_up(limit=40_000)
    await tb.cycles(200)

    whole = empty = 0
    for n, (address, data) in enumerate(writes):
        memory = tb.ram.read(address, WRITE_BYTES)
        if memory == data:
            whole += 1
        elif memory == bytes(WRITE_BYTES):
            empty += 1
        else:
            written = sum(1 for a, b in zip(memory, data) if a == b)
            tb.scoreboard.error(f"round {index} ({trigger}): write {n} at {address:#x} torn, "
                                f"{written} of {WRITE_BYTES} bytes landed")
    aws = len(log.aw) - aw_start
    if whole != aws:
        tb.scoreboard.error(f"round {index} ({trigger}): {whole} whole writes, {aws} AW handshakes")
    if len(log.b) != len(log.aw):
        tb.scoreboard.error(f"round {index}: {len(log.aw)} AW handshakes, {len(log.b)} B responses")
    last_b = max((when for when in log.b if when >= rise), default=rise)
    if last_b >= end:
        tb.scoreboard.error(f"round {index}: containment ended at {end}, before the B at {last_b}")
    tb.scoreboard.checks += 1
    tb.log.info("round %d (%s): contain_o at %d for %d cycles, %d whole, %d never issued, "
                "W owed by %d and B by %d writes at entry", index, trigger, rise, end - rise,
                whole, empty, w_owed, b_owed)
    return w_owed, b_owed


async def torn_write_rounds(dut, seed, triggers):
    tb = RegsTb(dut, seed=seed, budget=900_000)
    tb.lphy.down_delay = (40, 120)
    log = MasterLog(tb)
    await tb.reset()
    await tb.bring_up()
    owed = []
    for index, trigger in enumerate(triggers):
        owed.append(await torn_write_round(tb, log, index, trigger))
    status = await tb.read_checked(0x100)
    for trigger in set(triggers):
        bit = ERR_DLPE if trigger == "dlpe" else ERR_SURPRISE
        assert status >> bit & 1, f"{trigger}: error status bit {bit} not set"
    assert any(w for w, _ in owed), f"no round started containment with W beats owed: {owed}"
    tb.final_check()


@cocotb.test()
async def ctm_issued_writes_whole_a(dut):
    """Containment by a fatal error and by LinkUp loss during long inbound writes (seed a)."""
    await torn_write_rounds(dut, 941, ["dlpe", "surprise", "dlpe", "surprise", "dlpe", "surprise"])


@cocotb.test()
async def ctm_issued_writes_whole_b(dut):
    """Containment by a fatal error and by LinkUp loss during long inbound writes (seed b)."""
    await torn_write_rounds(dut, 942, ["surprise", "dlpe", "surprise", "dlpe", "surprise", "dlpe"])


@cocotb.test()
async def ctm_issued_writes_whole_c(dut):
    """Containment by a fatal error and by LinkUp loss during long inbound writes (seed c)."""
    await torn_write_rounds(dut, 943, ["dlpe", "dlpe", "surprise", "surprise", "dlpe", "surprise"])


# =============================================================================
# Several errors of one kind in one beat
# =============================================================================

def small_read(address, tag):
    return tlpmod.encode_request(tlpmod.FMT_3DW, tlpmod.TYPE_MEM, REQUESTER, tag, address,
                                 1, 0xF, 0)


def page_crossing_read(tag):
    """A 2-DW read from the last DW of a page, malformed for its 4 KB crossing."""
    return tlpmod.encode_request(tlpmod.FMT_3DW, tlpmod.TYPE_MEM, REQUESTER, tag, 0x0008_0FFC,
                                 2, 0xF, 0xF)


def bad_lcrc_packet(seq, tlp):
    frame = bytearray(crc.frame_tlp(seq, tlp))
    frame[-1] ^= 0x10
    return Packet(TLP, bytes(frame), note="bad LCRC")


class EndLog:
    """TLP and DLLP ends per receive beat, read from the LPHY pins."""

    def __init__(self, tb):
        self.tb = tb
        self.tlp_ends = collections.Counter()
        self.dllp_ends = collections.Counter()
        self.open_dllp = False
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.tb.in_reset or not int(dut.lphy_rx_valid_i.value):
                continue
            sop = int(dut.lphy_rx_sop_i.value)
            eop = int(dut.lphy_rx_eop_i.value)
            dllp = int(dut.lphy_rx_sop_dllp_i.value)
            sop_pos = int(dut.lphy_rx_sop_pos_i.value)
            eop_pos = int(dut.lphy_rx_eop_pos_i.value)
            events = [((sop_pos >> 5 * s) & 31, 0, dllp >> s & 1) for s in range(4) if sop >> s & 1]
            events += [((eop_pos >> 5 * s) & 31, 1, 0) for s in range(4) if eop >> s & 1]
            for _, is_end, is_dllp in sorted(events):
                if is_end:
                    counter = self.dllp_ends if self.open_dllp else self.tlp_ends
                    counter[self.tb.cycle] += 1
                else:
                    self.open_dllp = bool(is_dllp)

    def beats_with(self, counter, count, after):
        return sum(1 for cycle, ends in counter.items() if cycle >= after and ends >= count)


async def burst(tb, packets, what):
    for packet in packets:
        tb.partner.send_raw(packet)
    await tb.wait_for(lambda: not tb.partner.inject, 2000, f"{what} sent")
    await tb.cycles(300)


@cocotb.test()
async def err_counts_several_per_beat(dut):
    """Four bad LCRCs, nullified TLPs, duplicates, bad DLLPs or malformed TLPs per beat."""
    tb = RegsTb(dut, seed=951, budget=200_000)
    ends = EndLog(tb)
    await tb.reset()
    await tb.bring_up()
    await tb.write_mask(1 << ERR_MALFORMED)
    await tb.clear_errors()
    partner = tb.partner
    start = tb.cycle
    tag = 0

    for repeat in range(4):
        seq = partner.next_transmit_seq
        await burst(tb, [bad_lcrc_packet(seq, small_read(0x9000 + 4 * k, k)) for k in range(4)],
                    "bad LCRCs")
        tb.errors.report(ERR_BAD_TLP, 4)

        seq = partner.next_transmit_seq
        await burst(tb, [Packet(TLP, crc.frame_tlp(seq, small_read(0x9100, k), True), err=True,
                                note="nullified") for k in range(4)], "nullified TLPs")
        tb.errors.report(ERR_NULLIFIED, 4)

        seq = (partner.next_transmit_seq - 1) % 4096
        await burst(tb, [Packet(TLP, crc.frame_tlp(seq, small_read(0x9200, k)), note="duplicate")
                         for k in range(4)], "duplicates")
        tb.errors.report(ERR_DUP_TLP, 4)

        for _ in range(4):
            partner.send_raw_dllp(Dllp.create_ack((partner.next_rcv_seq - 1) % 4096), bad_crc=True)
        await burst(tb, [], "bad DLLPs")
        tb.errors.report(ERR_BAD_DLLP, 4)

        for _ in range(4):
            partner.send_tlp(page_crossing_read(tag))
            tag += 1
        await tb.wait_for(lambda: not partner.tl_queue, 5000, "malformed reads sent")
        await tb.cycles(300)
        tb.errors.report(ERR_MALFORMED, 4)

        # two bad LCRCs, a nullified TLP and a bad DLLP together
        seq = partner.next_transmit_seq
        partner.send_raw_dllp(Dllp.create_ack((partner.next_rcv_seq - 1) % 4096), bad_crc=True)
        await burst(tb, [bad_lcrc_packet(seq, small_read(0x9300, 1)),
                         Packet(TLP, crc.frame_tlp(seq, small_read(0x9300, 2), True), err=True),
                         bad_lcrc_packet(seq, small_read(0x9300, 3))], "mixed errors")
        tb.errors.report(ERR_BAD_TLP, 2)
        tb.errors.report(ERR_NULLIFIED, 1)
        tb.errors.report(ERR_BAD_DLLP, 1)
        await tb.check_errors(f"error bursts, round {repeat}")

    four_tlps = ends.beats_with(ends.tlp_ends, 4, start)
    four_dllps = ends.beats_with(ends.dllp_ends, 4, start)
    tb.log.info("beats with four TLP ends %d, with four DLLP ends %d", four_tlps, four_dllps)
    assert four_tlps >= 8, f"only {four_tlps} receive beats held four TLP ends"
    assert four_dllps >= 2, f"only {four_dllps} receive beats held four DLLP ends"
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Every firewall window, and errors that other tests do not raise
# =============================================================================

WINDOW_BASE = 0x0020_0000
WINDOW_STRIDE = 0x0008_0000
ERR_ECRC = 11
ERR_UR = 13
ERR_CPL_UR_CA = 16


def window_range(index):
    base = WINDOW_BASE + WINDOW_STRIDE * index
    return base, base + 0xFFFF


async def read_back(tb, address, size, tag):
    tb.partner.send_tlp(tl.mem_read(address, size, REQUESTER, tag))
    await tb.wait_for(lambda: any(c.tag == tag for c in tb.captured), 5000,
                      f"completion of the read at {address:#x}")
    return [c for c in tb.captured if c.tag == tag]


@cocotb.test()
async def firewall_every_window(dut):
    """A read and a write in each of the 16 windows, and one of each outside them all."""
    tb = RegsTb(dut, seed=961, budget=200_000)
    await tb.reset()
    for index in range(16):
        base, limit = window_range(index)
        await tb.set_firewall(index, base, limit, 0x7)
        tb.firewall.program(index, base, limit, 0x7)
    await tb.bring_up()
    tb.ram.write(WINDOW_BASE, payload(5, WINDOW_STRIDE * 16))
    await tb.clear_errors()

    for index in range(16):
        base, _ = window_range(index)
        tb.partner.send_tlp(tlpmod.mem_write(base + 0x100, payload(index, 64)))
    outside = WINDOW_BASE + WINDOW_STRIDE * 16 + 0x100
    tb.partner.send_tlp(tlpmod.mem_write(outside, payload(99, 64)))
    await tb.wait_for(tb.inbound_done, 20_000, "writes inside the windows")
    await tb.cycles(300)
    for index in range(16):
        base, _ = window_range(index)
        assert tb.ram.read(base + 0x100, 64) == payload(index, 64), f"write in window {index}"
    assert tb.ram.read(outside, 64) == bytes(64), "the write outside every window landed"
    tb.errors.report(ERR_UR)

    for index in range(16):
        base, _ = window_range(index)
        completions = await read_back(tb, base + 0x200, 64, 0x20 + index)
        data = b"".join(c.data for c in completions)[:64]
        assert all(c.status == tlpmod.CPL_SC for c in completions), f"read in window {index}"
        assert data == tb.ram.read(base + 0x200, 64), f"read in window {index}: data differs"
    completions = await read_back(tb, outside, 64, 0x40)
    assert len(completions) == 1 and completions[0].status == tlpmod.CPL_UR, \
        f"read outside every window: {completions}"
    tb.errors.report(ERR_UR)
    await tb.check_errors("every window")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


def bad_ecrc_write(address, data):
    """A posted write with TD set and a digest that cannot match."""
    raw = bytearray(tlpmod.mem_write(address, data))
    raw[2] |= 0x80
    digest = zlib.crc32(bytes(raw)) ^ 0x5A5A_0001
    return bytes(raw) + digest.to_bytes(4, "little")


@cocotb.test()
async def err_counts_rare_kinds(dut):
    """ECRC errors four to a beat, and a completion with UR status for an outbound read."""
    tb = RegsTb(dut, seed=962, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    await tb.clear_errors()
    for repeat in range(3):
        for n in range(4):
            tb.partner.send_tlp(bad_ecrc_write(0x2_0000 + 0x100 * (4 * repeat + n), payload(n, 4)))
        await tb.wait_for(lambda: not tb.partner.tl_queue, 5000, "ECRC writes sent")
        await tb.cycles(300)
        tb.errors.report(ERR_ECRC, 4)
    await tb.check_errors("bad ECRCs")
    assert tb.ram.read(0x2_0000, 0x1000) == bytes(0x1000), "a write with a bad ECRC landed"

    # the endpoint answers a read outside its BARs with UR
    result = await tb.axi.read(EP_BAR32 + 0x0100_0000, 64)
    assert result.resp == tl.AXI_DECERR, f"read outside the BARs got {result.resp}"
    tb.errors.report(ERR_CPL_UR_CA)
    await tb.check_errors("completion with UR")
    tb.final_check()


@cocotb.test()
async def err_replay_rollover(dut):
    """Acks withheld: replay timeouts, then a REPLAY_NUM rollover with a retrain request."""
    tb = RegsTb(dut, seed=963, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    await tb.write_checked(tl.REG_REPLAY_TIMEOUT, 300)
    await tb.clear_errors()

    def no_acks(packet, partner):
        if packet.kind == DLLP and packet.data[0] in (0x00, 0x10):
            return []
        return [packet]
    tb.partner.tx_filter = no_acks
    data = payload(7, 256)
    tb.scoreboard.axi_slave_write(EP_BAR32 + 0x3000, data)
    write = cocotb.start_soon(tb.axi.write(EP_BAR32 + 0x3000, data))
    await tb.wait_for(lambda: tb.retrain_pulses, 20_000, "retrain request on REPLAY_NUM rollover")
    tb.partner.tx_filter = None
    assert (await write).resp == tl.AXI_OKAY, "the outbound write failed"
    await tb.quiesce()
    await tb.wait_for(tb.outbound_done, 10_000, "the write at the partner")
    counts = [await tb.read_checked(0x180 + 4 * e) for e in range(23)]
    status = await tb.read_checked(0x100)
    assert counts[3] >= 1 and status >> 3 & 1, f"REPLAY_ROLL count {counts[3]}"
    assert counts[2] >= 4 and status >> 2 & 1, f"REPLAY_TO count {counts[2]}"
    assert tb.dl_up and not tb.level(CONTAIN), "the rollover took the link down"
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def err_receiver_overflow(dut):
    """A partner that ignores the advertised credits: receiver overflow starts containment."""
    tb = RegsTb(dut, seed=964, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    await tb.clear_errors()
    tb.hold_writes(True)
    tb.partner._tx_has_credit = lambda fc_type, hdr, data: True
    start = tb.cycle
    for n in range(80):
        tb.partner.send_tlp(tlpmod.mem_write(0x8_0000 + 0x40 * n, payload(n, 16)))
    await tb.wait_for(lambda: tb.level(CONTAIN), 20_000, "containment on receiver overflow")
    tb.partner.tl_queue.clear()
    tb.hold_writes(False)
    await tb.wait_for(lambda: tb.level_fall(CONTAIN, start) is not None, 20_000,
                      "containment end")
    status = await tb.read_checked(0x100)
    count = await tb.read_checked(0x180 + 4 * 8)
    assert status >> 8 & 1 and count >= 1, f"RX_OVERFLOW status {status:#x}, count {count}"
    tb.final_check()


@cocotb.test()
async def err_posted_starvation(dut):
    """Posted credits never returned: STARVE after STARVE_LIMIT, fatal, containment."""
    tb = RegsTb(dut, seed=965, budget=200_000, credits={0: (2, 64), 1: (32, 32), 2: (0, 0)})
    await tb.reset()
    await tb.bring_up()
    await tb.write_checked(0x03C, 2)
    await tb.clear_errors()

    def no_posted_updates(packet, partner):
        if packet.kind == DLLP and packet.data[0] == 0x80:
            return []
        return [packet]
    tb.partner.tx_filter = no_posted_updates
    start = tb.cycle
    writes = [cocotb.start_soon(tb.axi.write(EP_BAR32 + 0x4000 + 0x100 * n, payload(n, 256)))
              for n in range(6)]
    await tb.wait_for(lambda: tb.level(CONTAIN), 20_000, "containment on starvation")
    rise = tb.level_rise(CONTAIN, start)
    assert rise - start >= 2 * 1024, f"STARVE after {rise - start} cycles, limit 2048"
    tb.partner.tx_filter = None
    for task in writes:
        await task
    await tb.wait_for(lambda: tb.level_fall(CONTAIN, rise) is not None, 20_000,
                      "containment end")
    status = await tb.read_checked(0x100)
    count = await tb.read_checked(0x180 + 4 * 18)
    assert status >> 18 & 1 and count >= 1, f"STARVE status {status:#x}, count {count}"
    tb.final_check()


@cocotb.test()
async def err_fabric_responses(dut):
    """SLVERR on B for two inbound writes and on R for a read: AXI_M counts each, CA completion."""
    tb = RegsTb(dut, seed=966, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    await tb.clear_errors()
    bad_write = range(0xC_0000, 0xC_1000)
    bad_read = range(0xD_0000, 0xD_1000)
    write_if = tb.ram.write_if
    read_if = tb.ram.read_if
    ram_write = write_if._write
    ram_read = read_if._read

    async def failing_write(address, data):
        if address in bad_write:
            raise ValueError("write refused by the test")
        await ram_write(address, data)

    async def failing_read(address, length):
        if address in bad_read:
            raise ValueError("read refused by the test")
        return await ram_read(address, length)
    write_if._write = failing_write
    read_if._read = failing_read

    for n in range(2):
        tb.partner.send_tlp(tlpmod.mem_write(0xC_0000 + 0x100 * n, payload(n, 64)))
        await tb.cycles(200)
    await tb.cycles(300)
    tb.errors.report(17, 2)
    await tb.check_errors("two writes answered SLVERR")

    completions = await read_back(tb, 0xD_0000, 64, 0x50)
    assert len(completions) == 1 and completions[0].status == tlpmod.CPL_CA, \
        f"read answered SLVERR: {completions}"
    tb.errors.report(17)
    await tb.check_errors("a read answered SLVERR")
    assert tb.dl_up and not tb.level(CONTAIN), "a fabric error started containment"
    tb.final_check()
