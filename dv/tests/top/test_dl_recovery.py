# =============================================================================
# test_dl_recovery.py : REPLAY_NUM, recovery and replay buffer rows
# =============================================================================

import cocotb

from frp_env.lphy import DLLP, TLP, Packet
from frp_env.tb import EP_BAR32
from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern

ACK = 0x00
NAK = 0x10
REPLAY_NUM_LIMIT = 4


def frame_seq(frame):
    return ((frame[0] & 0xF) << 8) | frame[1]


class ReplayTb(TlTb):
    """Acks held at the partner and every copy of every TLP from the block kept."""

    def __init__(self, dut, seed, **args):
        super().__init__(dut, seed=seed, **args)
        self.copies = {}
        self.changed = []
        self.hold = False
        self.errors = regmap.ErrorModel()
        self.partner.rx_filter = self._keep
        self.partner.tx_filter = self._hold_acks

    def _keep(self, packet, partner):
        if packet.kind == TLP:
            seq = frame_seq(packet.data)
            copies = self.copies.setdefault(seq, [])
            if copies and packet.data != copies[0][1]:
                self.changed.append(f"cycle {self.cycle}: copy {len(copies)} of TLP {seq} differs "
                                    f"from the first one sent")
            copies.append((self.cycle, packet.data))
        return [packet]

    def _hold_acks(self, packet, partner):
        if self.hold and packet.kind == DLLP and packet.data[0] in (ACK, NAK):
            return []
        return [packet]

    def release(self):
        """Let Acks through and send one at once, before the timer replays again."""
        self.hold = False
        self.partner.acknak = self.partner.acknak or "ack"

    def sends(self, seq):
        return [cycle for cycle, _ in self.copies.get(seq, [])]

    async def counts(self):
        status = await self.read_reg(tl.REG_ERR_STATUS)
        counts = [await self.read_reg(tl.REG_ERR_COUNT + 4 * e) for e in (2, 3)]
        return status, counts

    def final_check(self):
        self.scoreboard.errors.extend(self.changed)
        super().final_check()


async def write(tb, address, size, seed):
    data = pattern(seed, size)
    tb.scoreboard.axi_slave_write(address, data)
    result = await tb.axi.write(address, data)
    assert result.resp == tl.AXI_OKAY, f"write {address:#x}: response {result.resp}"


async def replays_to(tb, seq, count, limit):
    """Wait until the TLP has been sent count + 1 times, the first send included."""
    await tb.wait_for(lambda: len(tb.sends(seq)) >= count + 1, limit, f"replay {count} of TLP {seq}")


# =============================================================================
# REPLAY_NUM with and without recovery
# =============================================================================

@cocotb.test()
async def replay_num_rollover_retrain(dut):
    """Four timer replays on a link that is up: one retrain request and REPLAY_ROLL."""
    tb = ReplayTb(dut, seed=7201, budget=150_000)
    await tb.reset()
    await tb.bring_up()
    timeout = tb.cfg.replay_timeout
    tb.hold = True
    await write(tb, EP_BAR32 + 0x100, 256, 1)
    await tb.wait_for(lambda: tb.copies, 2000, "the write on the LPHY")
    seq = min(tb.copies)

    # the first three replays leave REPLAY_NUM short of its rollover
    await replays_to(tb, seq, REPLAY_NUM_LIMIT - 1, 4 * (timeout + 500))
    assert not tb.retrain_pulses, f"retrain requested after {REPLAY_NUM_LIMIT - 1} replays"
    await replays_to(tb, seq, REPLAY_NUM_LIMIT, 2 * (timeout + 500))
    await tb.wait_for(lambda: tb.retrain_pulses, 200, "the retrain request on the fourth replay")
    sends = tb.sends(seq)
    pulse = tb.retrain_pulses[0]
    assert sends[REPLAY_NUM_LIMIT - 1] < pulse <= sends[REPLAY_NUM_LIMIT] + 50, \
        f"retrain at cycle {pulse}, sends of TLP {seq} at {sends}"

    # release the Acks before another four replays can pass
    await tb.cycles(100)
    tb.release()
    await tb.quiesce()
    await tb.cycles(3 * timeout)
    assert len(tb.retrain_pulses) == 1, f"{len(tb.retrain_pulses)} retrain requests, expected one"
    for _ in range(REPLAY_NUM_LIMIT):
        tb.errors.report(tl.ERR_REPLAY_TO)
    tb.errors.report(tl.ERR_REPLAY_ROLL)
    status, counts = await tb.counts()
    want = [tb.errors.counts[tl.ERR_REPLAY_TO], tb.errors.counts[tl.ERR_REPLAY_ROLL]]
    assert status >> tl.ERR_REPLAY_ROLL & 1, f"REPLAY_ROLL status not set: {status:#x}"
    assert counts == want, f"REPLAY_TO and REPLAY_ROLL counts {counts}, expected {want}"
    assert int(dut.err_cor_o.value) == tb.errors.levels()[0], "err_cor_o differs from the error model"
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def recovery_holds_replay_num(dut):
    """Two replays, a retrain of twelve replay timeouts, then the rollover on the fourth replay."""
    tb = ReplayTb(dut, seed=7202, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    timeout = tb.cfg.replay_timeout
    tb.hold = True
    for n in range(8):
        await write(tb, EP_BAR32 + 0x400 * n, 256, 10 + n)
    await tb.wait_for(lambda: len(tb.copies) >= 8, 5000, "the writes on the LPHY")
    seq = min(tb.copies)
    await replays_to(tb, seq, 2, 3 * (timeout + 500))

    # a long retrain with eight TLPs unacknowledged
    before_status, before = await tb.counts()
    pulses = len(tb.retrain_pulses)
    sends = len(tb.sends(seq))
    tb.lphy.retrain(12 * timeout)
    await tb.cycles(2)
    await tb.wait_for(lambda: not tb.lphy.recovery, 14 * timeout, "the end of recovery")
    end = tb.cycle
    after_status, after = await tb.counts()
    assert len(tb.retrain_pulses) == pulses, "retrain requested while recovery was high"
    assert after == before, f"REPLAY_TO and REPLAY_ROLL counts went from {before} to {after} in recovery"
    assert not after_status >> tl.ERR_REPLAY_ROLL & 1, "REPLAY_ROLL set while recovery was high"
    assert len(tb.sends(seq)) == sends, "the block replayed while recovery was high"

    # the held timer runs on, and REPLAY_NUM continues from two
    await replays_to(tb, seq, 3, timeout + 500)
    first = tb.sends(seq)[3]
    assert first - end <= timeout + 300, f"first replay {first - end} cycles after recovery"
    assert len(tb.retrain_pulses) == pulses, "retrain requested on the third replay"
    await replays_to(tb, seq, REPLAY_NUM_LIMIT, 2 * (timeout + 500))
    await tb.wait_for(lambda: len(tb.retrain_pulses) > pulses, 200, "the retrain request on the fourth replay")
    await tb.cycles(100)
    tb.release()
    await tb.quiesce()
    await tb.cycles(2 * timeout)
    assert len(tb.retrain_pulses) == pulses + 1, \
        f"{len(tb.retrain_pulses) - pulses} retrain requests after recovery, expected one"
    for _ in range(REPLAY_NUM_LIMIT):
        tb.errors.report(tl.ERR_REPLAY_TO)
    tb.errors.report(tl.ERR_REPLAY_ROLL)
    status, counts = await tb.counts()
    want = [tb.errors.counts[tl.ERR_REPLAY_TO], tb.errors.counts[tl.ERR_REPLAY_ROLL]]
    assert status >> tl.ERR_REPLAY_ROLL & 1, f"REPLAY_ROLL status not set: {status:#x}"
    assert counts == want, f"REPLAY_TO and REPLAY_ROLL counts {counts}, expected {want}"
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# Replay buffer row filled after a replay
# =============================================================================

async def sub_row_then_fill(tb, address, fill_size, seed):
    """A 3-DW read, a timer replay of it, then a write that completes its row."""
    timeout = tb.cfg.replay_timeout
    tb.hold = True
    seen = set(tb.copies)
    read = cocotb.start_soon(tb.axi.read(address, 4))
    await tb.wait_for(lambda: set(tb.copies) - seen, 2000, "the read on the LPHY")
    read_seq = min(set(tb.copies) - seen)
    await replays_to(tb, read_seq, 1, timeout + 500)

    seen = set(tb.copies)
    await write(tb, address + 0x80, fill_size, seed)
    await tb.wait_for(lambda: set(tb.copies) - seen, 2000, "the write on the LPHY")
    write_seq = min(set(tb.copies) - seen)
    await replays_to(tb, read_seq, 2, timeout + 500)
    await replays_to(tb, write_seq, 1, 500)
    second_replay = tb.sends(read_seq)[2]
    early = [cycle for cycle in tb.sends(write_seq) if cycle < second_replay]
    assert len(early) == 1, f"TLP {write_seq} sent {len(early)} times before the second replay"

    tb.release()
    await tb.quiesce()
    result = await read
    assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(address, 4), \
        f"read {address:#x}: response {result.resp}"
    return read_seq, write_seq


@cocotb.test()
async def replay_row_filled_after_replay(dut):
    """A sub-row TLP is replayed, then a TLP completes its replay buffer row."""
    tb = ReplayTb(dut, seed=7203, budget=150_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(3)

    # From a fresh link the read (5 DWs with its sequence DW and LCRC) opens
    # row 0 and an 88-byte write (27 DWs) fills it exactly. The second round
    # starts a row again and completes it with a write that runs past it.
    rounds = [await sub_row_then_fill(tb, EP_BAR32 + 0x2000, 88, 21),
              await sub_row_then_fill(tb, EP_BAR32 + 0x3000, 256, 22)]
    for read_seq, write_seq in rounds:
        assert len(tb.sends(read_seq)) >= 3 and len(tb.sends(write_seq)) >= 2
    tb.log.info("rounds %s, sends %s", rounds, {seq: len(tb.sends(seq)) for seq in sorted(tb.copies)})
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# REPLAY_NUM rollover of the partner
# =============================================================================

@cocotb.test()
async def partner_replay_num_rollover(dut):
    """The block's Acks are lost until the partner's REPLAY_NUM rolls over: duplicates counted."""
    tb = ReplayTb(dut, seed=7204, budget=100_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    lose = {"acks": True}

    def lose_acks(packet, p):
        if lose["acks"] and packet.kind == DLLP and packet.data[0] == ACK:
            return []
        return tb._keep(packet, p)
    partner.rx_filter = lose_acks
    for n in range(4):
        partner.send_tlp(tlpmod.mem_write(0x4_0000 + 0x100 * n, pattern(30 + n, 256)))
    await tb.wait_for(lambda: partner.cover["partner_replay_num_rollover"], 6 * (partner.replay_timeout + 500),
                      "the partner's REPLAY_NUM rollover")
    lose["acks"] = False
    await tb.quiesce()
    await tb.cycles(200)
    tb.scoreboard.check_inbound_writes()
    duplicates = partner.stats["tx_tlp_replayed"]
    counted = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_DUP_TLP)
    tb.log.info("partner replays %d, copies %d, DUP_TLP %d", partner.cover["partner_replay"], duplicates, counted)
    assert duplicates >= 16, f"only {duplicates} replayed copies"
    assert counted == duplicates, f"DUP_TLP counted {counted}, the partner replayed {duplicates} accepted TLPs"
    tb.final_check()


# =============================================================================
# Replay with the replay buffer full
# =============================================================================

@cocotb.test()
async def replay_buffer_full(dut):
    """Acks held until the replay buffer is full, then a timer replay and a Nak in it."""
    tb = ReplayTb(dut, seed=7205, budget=150_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()

    def acks_only(packet, p):
        if tb.hold and packet.kind == DLLP and packet.data[0] == ACK:
            return []
        return [packet]
    partner.tx_filter = acks_only
    tb.hold = True

    async def writes():
        for n in range(90):
            await write(tb, EP_BAR32 + 0x200 * n, 512, 40 + n)
    task = cocotb.start_soon(writes())

    # the block stops sending new TLPs once its replay buffer is full
    sent = -1
    while len(tb.copies) != sent:
        sent = len(tb.copies)
        await tb.cycles(300)
    held = sum(len(copies[0][1]) for copies in tb.copies.values())
    tb.log.info("%d TLPs of %d bytes with sequence DW and LCRC held unacknowledged", sent, held)
    assert held > 30 * 1024, f"only {held} bytes held when new TLPs stopped"

    # a timer replay of the full buffer, then a bad copy in it for a Nak
    oldest = min(tb.copies)
    await replays_to(tb, oldest, 1, tb.cfg.replay_timeout + 500)
    spoiled = {"done": False}
    keep = partner.rx_filter

    def spoil_one(packet, p):
        if packet.kind == TLP and not spoiled["done"] and len(tb.sends(frame_seq(packet.data))) >= 1:
            spoiled["done"] = True
            data = bytearray(packet.data)
            data[-1] ^= 0x08
            p.stats["rx_tlp_corrupted"] += 1
            p._receive_tlp(Packet(TLP, bytes(data)), True)
            return []
        return keep(packet, p)
    partner.rx_filter = spoil_one
    await tb.wait_for(lambda: spoiled["done"], 2000, "a TLP of the replay")
    await tb.wait_for(lambda: partner.cover["nak_mid_block_replay"] or len(tb.sends(oldest)) >= 3, 3000,
                      "the replay after the Nak")
    partner.rx_filter = keep
    tb.release()
    await task
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# Nak during a replay of the partner
# =============================================================================

@cocotb.test()
async def nak_mid_partner_replay(dut):
    """The block's Acks lost until the partner replays on its timer, a bad copy in that replay."""
    tb = ReplayTb(dut, seed=7206, budget=100_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    before = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_BAD_TLP)
    lose = {"acks": True}

    def lose_acks(packet, p):
        if lose["acks"] and packet.kind == DLLP and packet.data[0] == ACK:
            return []
        return tb._keep(packet, p)
    partner.rx_filter = lose_acks
    replayed = partner.stats["tx_tlp_replayed"]

    def spoil_third(packet, p):
        if packet.kind == TLP and p.stats["tx_tlp_replayed"] == replayed + 3 and p.replay_queue \
                and not p.stats["spoiled_replay"]:
            p.stats["spoiled_replay"] += 1
            data = bytearray(packet.data)
            data[-1] ^= 0x02
            return [Packet(TLP, bytes(data), note="bad LCRC")]
        return [packet]
    partner.tx_filter = spoil_third
    for n in range(24):
        partner.send_tlp(tlpmod.mem_write(0x6_0000 + 0x100 * n, pattern(60 + n, 256)))
    await tb.wait_for(lambda: partner.stats["spoiled_replay"], partner.replay_timeout + 2000,
                      "the bad copy in the partner's timer replay")
    await tb.wait_for(lambda: partner.stats["rx_nak"], 500, "the block's Nak")
    lose["acks"] = False
    partner.tx_filter = None
    await tb.quiesce()
    await tb.cycles(200)
    tb.scoreboard.check_inbound_writes()
    after = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_BAD_TLP)
    tb.log.info("Naks %d, replays %d, Nak during the partner's replay %d", partner.stats["rx_nak"],
                partner.cover["partner_replay"], partner.cover["nak_mid_partner_replay"])
    assert partner.cover["nak_mid_partner_replay"] >= 1, "the Nak came after the partner's replay had ended"
    assert after - before == 1, f"BAD_TLP counted {after - before}, one bad TLP was sent"
    tb.final_check()
