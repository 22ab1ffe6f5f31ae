# =============================================================================
# test_dl_traffic.py : Ack/Nak, replay and errors under traffic
# =============================================================================

import cocotb
from cocotbext.pcie.core.dllp import DllpType

from frp_env.lphy import DLLP, TLP, Packet
from frp_env.partner import TINY_CREDITS
from frp_env.tb import EP_BAR32, EP_BAR64, FrpTb
from frp_model import tlp as tlpmod

AXI_OKAY = 0
DMA_BASE = 0x0010_0000


def pattern(seed, size):
    return bytes((seed * 31 + k * 7 + (k >> 8)) & 0xFF for k in range(size))


class Traffic:
    """Outbound AXI writes and reads to the endpoint, inbound DMA writes."""

    def __init__(self, tb, seed):
        self.tb = tb
        self.rng = tb.rng
        self.seed = seed
        self.read_checks = 0

    async def outbound(self, count, base=EP_BAR32, span=0x8000, sizes=(4, 64, 128, 256, 300, 512, 1024)):
        tb = self.tb
        for n in range(count):
            size = self.rng.choice(sizes)
            offset = self.rng.randrange(0, span - size) & ~0x3
            if self.rng.random() < 0.3:
                offset |= self.rng.randrange(4)
            address = base + offset
            data = pattern(self.seed + n, size)
            tb.scoreboard.axi_slave_write(address, data)
            write = await tb.axi.write(address, data)
            assert write.resp == AXI_OKAY, f"write {address:#x} response {write.resp}"
            if self.rng.random() < 0.4:
                read = await tb.axi.read(address, size)
                assert read.resp == AXI_OKAY, f"read {address:#x} response {read.resp}"
                want = bytes(tb.scoreboard.mirror[address + k] for k in range(size))
                assert read.data == want, f"read {address:#x} of {size} bytes differs"
                self.read_checks += 1

    def inbound(self, count, size=256, base=DMA_BASE):
        for n in range(count):
            address = base + (n * size) % 0x80000
            self.tb.partner.send_tlp(tlpmod.mem_write(address, pattern(self.seed + 1000 + n, size)))

    async def finish(self, limit=100_000):
        tb = self.tb
        await tb.wait_for(tb.inbound_done, limit, "inbound writes on AXI")
        await tb.wait_for(tb.outbound_done, limit, "outbound writes at the partner")
        await tb.quiesce(limit)
        tb.scoreboard.check_inbound_writes()
        tb.scoreboard.check_outbound_writes()
        for address, value in tb.scoreboard.mirror.items():
            region = tb.ep_mem32 if address < EP_BAR64 else tb.ep_mem64
            base = EP_BAR32 if address < EP_BAR64 else EP_BAR64
            if region[address - base] != value:
                raise AssertionError(f"endpoint memory at {address:#x} differs from the model")
        tb.final_check()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def traffic_both_ways(dut):
    """AXI writes and reads to the partner, DMA writes to AXI memory, Acks purge."""
    tb = FrpTb(dut, seed=301, budget=300_000)
    traffic = Traffic(tb, 301)
    await tb.reset()
    await tb.bring_up()
    traffic.inbound(200)
    await traffic.outbound(60)
    await traffic.outbound(20, base=EP_BAR64)
    await traffic.finish()
    stats = tb.partner.stats
    assert stats["rx_tlp_duplicate"] == 0, "the block replayed with no error on the link"
    assert stats["replays_timer"] == 0 and stats["replays_nak"] == 0
    assert stats["rx_ack"] > 0
    assert traffic.read_checks > 0


@cocotb.test()
async def sequence_wrap_replay(dut):
    """Sequence numbers wrap at 4095 with a replay spanning the wrap, both ways."""
    tb = FrpTb(dut, seed=302, budget=600_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    state = {"inbound": False, "outbound": False}

    # a bad LCRC on TLP 4094 towards the block makes it Nak TLPs across the wrap
    transmit = partner._transmit_new

    def corrupt_near_wrap(item):
        if partner.next_transmit_seq == 4094 and not state["inbound"]:
            state["inbound"] = True
            partner.corrupt_next_tlps = 1
        return transmit(item)
    partner._transmit_new = corrupt_near_wrap

    # a bad LCRC seen here on the block's TLP 4095 makes the partner Nak it
    def corrupt_received(packet, p):
        if packet.kind == TLP and not state["outbound"]:
            seq = ((packet.data[0] & 0xF) << 8) | packet.data[1]
            if seq == 4095:
                state["outbound"] = True
                data = bytearray(packet.data)
                data[-1] ^= 0x10
                p.stats["rx_tlp_corrupted"] += 1
                p._receive_tlp(Packet(TLP, bytes(data)), True)
                return []
        return [packet]
    partner.rx_filter = corrupt_received

    for n in range(4200):
        partner.send_tlp(tlpmod.mem_write(DMA_BASE + 16 * (n % 4096), pattern(n, 16)))
    writes = []
    for n in range(4200):
        address = EP_BAR32 + 16 * (n % 2048)
        data = pattern(n + 5000, 16)
        tb.scoreboard.axi_slave_write(address, data)
        writes.append(cocotb.start_soon(tb.axi.write(address, data)))
    for task in writes:
        result = await task
        assert result.resp == AXI_OKAY
    traffic = Traffic(tb, 302)
    await traffic.finish(limit=200_000)
    assert state["inbound"] and state["outbound"], "no error was placed at the wrap"
    assert partner.stats["rx_nak"] >= 1, "the block did not Nak the bad TLP"
    assert partner.next_transmit_seq == 4200 % 4096
    tb.log.info("partner stats %s", dict(partner.stats))


@cocotb.test()
async def bad_lcrc_and_bad_dllp(dut):
    """Bad LCRC TLPs and corrupted, dropped and repeated DLLPs in both directions."""
    tb = FrpTb(dut, seed=303, budget=600_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    partner.tlp_error_rate = 0.02
    partner.dllp_error_rate = 0.02
    partner.dllp_drop_rate = 0.01
    partner.dllp_repeat_rate = 0.01
    partner.rx_tlp_error_rate = 0.02
    partner.rx_dllp_error_rate = 0.02
    traffic = Traffic(tb, 303)
    traffic.inbound(400)
    await traffic.outbound(150)
    await traffic.finish(limit=200_000)
    stats = partner.stats
    tb.log.info("partner stats %s", dict(stats))
    assert stats["tx_tlp_corrupted"] > 0 and stats["rx_tlp_corrupted"] > 0
    assert stats["rx_nak"] > 0, "the block never Naked a bad TLP"
    assert stats["rx_tlp_duplicate"] + stats["replays_nak"] > 0


@cocotb.test()
async def nak_mid_replay(dut):
    """A second Nak reaches the block while it is replaying."""
    tb = FrpTb(dut, seed=304, budget=300_000, ack_latency=400)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    state = {"bad": 0}

    # Spoil TLP 3, let its replayed copy through, then spoil the next
    # replayed TLP so that the second Nak arrives while the replay runs.
    def corrupt(packet, p):
        if packet.kind != TLP:
            return [packet]
        seq = ((packet.data[0] & 0xF) << 8) | packet.data[1]
        in_order = seq == p.next_rcv_seq
        if state["bad"] == 0 and seq == 3:
            state["bad"] = 1
        elif state["bad"] == 1 and in_order:
            state["bad"] = 2
            return [packet]
        elif state["bad"] == 2 and in_order:
            state["bad"] = 3
        else:
            return [packet]
        data = bytearray(packet.data)
        data[-2] ^= 0x01
        p.stats["rx_tlp_corrupted"] += 1
        p._receive_tlp(Packet(TLP, bytes(data)), True)
        return []
    partner.rx_filter = corrupt

    traffic = Traffic(tb, 304)
    writes = []
    for n in range(40):
        address = EP_BAR32 + 0x1000 + 128 * n
        data = pattern(n, 128)
        tb.scoreboard.axi_slave_write(address, data)
        writes.append(cocotb.start_soon(tb.axi.write(address, data)))
    for task in writes:
        assert (await task).resp == AXI_OKAY
    await traffic.finish()
    tb.log.info("corruption state %s, stats %s", state, dict(partner.stats))
    assert state["bad"] == 3, f"second error not placed during the replay ({state})"
    assert partner.stats["tx_NAK"] == 2, "the partner did not send two Naks"


@cocotb.test()
async def nullified_tlps(dut):
    """Nullified TLPs are dropped with no Nak and no delivery."""
    tb = FrpTb(dut, seed=305)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    partner.nullify_count = 8
    traffic = Traffic(tb, 305)
    traffic.inbound(40)
    await traffic.finish()
    assert partner.stats["tx_nullified"] == 8
    assert partner.stats["rx_nak"] == 0, "the block Naked a nullified TLP"


@cocotb.test()
async def nak_storm_and_late_acks(dut):
    """A storm of Naks and Acks held past the replay timeout."""
    tb = FrpTb(dut, seed=306, budget=400_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    partner.ack_extra_delay = 3 * tb.cfg.replay_timeout
    traffic = Traffic(tb, 306)
    traffic.inbound(50)
    task = cocotb.start_soon(traffic.outbound(40))
    await tb.cycles(300)
    partner.nak_storm(30)
    await task
    partner.ack_extra_delay = 0
    await traffic.finish(limit=200_000)
    stats = partner.stats
    tb.log.info("partner stats %s", dict(stats))
    assert stats["rx_tlp_duplicate"] > 0, "late Acks caused no replay"


@cocotb.test()
async def tiny_partner_credits(dut):
    """The partner advertises tiny credits: the block must wait for UpdateFC."""
    tb = FrpTb(dut, seed=307, budget=300_000, credits=TINY_CREDITS, credit_return_delay=40)
    await tb.reset()
    await tb.bring_up()
    traffic = Traffic(tb, 307)
    await traffic.outbound(40)
    await traffic.finish()


@cocotb.test()
async def bad_dllp_crc_from_partner(dut):
    """Acks with bad CRCs are ignored: the block must replay on its timer."""
    tb = FrpTb(dut, seed=308)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()

    def spoil_acks(packet, p):
        if packet.kind == DLLP and packet.data[0] == DllpType.ACK and p.stats["spoiled"] < 3:
            p.stats["spoiled"] += 1
            data = bytearray(packet.data)
            data[5] ^= 0x80
            return [Packet(DLLP, bytes(data))]
        return [packet]
    partner.tx_filter = spoil_acks
    traffic = Traffic(tb, 308)
    await traffic.outbound(1, sizes=(256,))
    await tb.wait_for(lambda: partner.stats["spoiled"] == 3 and partner.stats["tx_ACK"] >= 4,
                      6 * tb.cfg.replay_timeout, "replays after the lost Acks")
    await traffic.finish()
    assert partner.stats["rx_tlp_duplicate"] >= 1, "the block never replayed an unacknowledged TLP"
