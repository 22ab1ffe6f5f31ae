# =============================================================================
# test_dllp_order.py : transmit DLLP order at the LPHY
# =============================================================================

import collections

import cocotb

from frp_env.dl_ports import DlPortMonitor
from frp_env.tb import EP_BAR32
from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model.dl_transmit import ACK, NAK, RETURN, TLP, UPDATEFC, DllpSchedule, classify
from frp_model.transaction import AXI_OKAY
from test_regs_ctm import RegsTb
from test_tl_env import pattern

REG = {name: regmap.BY_NAME[name].offset for name in ("ACK_LATENCY", "UPDFC_INTERVAL")}

ACK_LATENCY = 4
UPDFC_INTERVAL = 1
STREAM_BYTES = 512


# =============================================================================
# Exercise counts
# =============================================================================

def kinds_of(beats, after):
    return [(edge, {classify(is_dllp, first)[0] for _, is_dllp, first in starts})
            for edge, starts in beats if edge >= after]


def contention(kinds):
    """Ack/Nak beats that share a beat with an UpdateFC or sit between two."""
    shared = 0
    between = 0
    for index in range(1, len(kinds) - 1):
        _, found = kinds[index]
        if not found & {ACK, NAK}:
            continue
        if UPDATEFC in found:
            shared += 1
        elif UPDATEFC in kinds[index - 1][1] and UPDATEFC in kinds[index + 1][1]:
            between += 1
    return shared, between


# =============================================================================
# Shared body
# =============================================================================

async def run_order(dut, seed, tx_rate, writes, stream=0):
    tb = RegsTb(dut, seed=seed, budget=200_000, tx_rate=tx_rate)
    schedule = DllpSchedule(ACK_LATENCY, UPDFC_INTERVAL, tb.cfg.advertised)
    monitor = DlPortMonitor(schedule)
    tb.lphy.monitors.append(monitor)
    written = tb.scoreboard.axi_master_write

    def axi_written(pairs):
        schedule.posted_written(tb.cycle, pairs)
        written(pairs)
    tb.scoreboard.axi_master_write = axi_written
    partner = tb.partner
    await tb.reset()

    # frequent Acks and UpdateFCs
    await tb.write_checked(REG["ACK_LATENCY"], ACK_LATENCY)
    await tb.write_checked(REG["UPDFC_INTERVAL"], UPDFC_INTERVAL)
    tb.cfg.updfc_interval = UPDFC_INTERVAL
    await tb.bring_up()
    start = tb.cycle
    schedule.dl_active(start)

    # outbound writes, so that TLP starts share beats with DLLPs
    async def outbound(count):
        for n in range(count):
            size = 4 * (1 + (n * 11) % 64)
            address = EP_BAR32 + 0x400 * (n % 32)
            data = pattern(seed + 5000 + n, size)
            tb.scoreboard.axi_slave_write(address, data)
            write = await tb.axi.write(address, data)
            assert write.resp == AXI_OKAY, f"write {address:#x} response {write.resp}"
            await tb.cycles(30)

    # a steady stream of new TLPs, so that one can start at every boundary
    async def outbound_stream(count, in_flight):
        events = []
        for n in range(count):
            address = EP_BAR32 + 0x400 * (n % 32)
            data = pattern(seed + 5000 + n, STREAM_BYTES)
            tb.scoreboard.axi_slave_write(address, data)
            events.append(tb.axi.init_write(address, data))
            while sum(not event.is_set() for event in events) >= in_flight:
                await tb.cycles(1)
        for event in events:
            await event.wait()
            assert event.data.resp == AXI_OKAY, f"write response {event.data.resp}"
    writer = cocotb.start_soon(outbound_stream(stream, 16) if stream else outbound(writes // 4))

    # inbound writes, one in twelve with a bad LCRC
    partner.tlp_error_rate = 1 / 12
    sent = 0
    while sent < writes:
        for _ in range(4):
            size = 4 * (1 + (sent * 7) % 32)
            partner.send_tlp(tlpmod.mem_write(0x9_0000 + 0x100 * (sent % 256),
                                              pattern(seed + sent, size)))
            sent += 1
        await tb.cycles(20 + (sent * 13) % 40)
    await writer

    # A late DLLP ends the waits at once, with its own message.
    def faults():
        return "; ".join(schedule.errors[:5])

    async def settle(predicate, what):
        await tb.wait_for(lambda: schedule.errors or predicate(), 50_000, what)
        assert not schedule.errors, f"{len(schedule.errors)} DLLP schedule faults: {faults()}"
    await settle(tb.inbound_done, "inbound writes on AXI")
    await settle(tb.outbound_done, "outbound writes at the partner")
    partner.tlp_error_rate = 0.0
    await settle(lambda: partner.idle() and not partner.replay, "partner idle")
    problems = schedule.finish(tb.cycle)

    kinds = kinds_of(monitor.beats, start)
    shared, between = contention(kinds)
    mixed = sum(1 for _, found in kinds if found & {ACK, NAK, UPDATEFC} and TLP in found)
    counts = schedule.counts
    corrupted = partner.stats["tx_tlp_corrupted"]
    figures = {kind: (schedule.largest(kind), schedule.bounds[kind])
               for kind in (ACK, NAK, UPDATEFC, RETURN)}
    tb.log.info("%d beats, %d with Ack/Nak and UpdateFC, %d Ack/Nak between UpdateFC beats, "
                "%d with a DLLP and a TLP start, %d Naks for %d corrupted TLPs, "
                "%d TLPs accepted, %d Acks, %d UpdateFCs, %s",
                len(kinds), shared, between, mixed, counts[NAK], corrupted,
                counts["rx accepted"], counts[ACK], counts[UPDATEFC], dict(counts))
    tb.log.info("largest wait and bound in ready cycles: %s",
                ", ".join(f"{kind} {wait} of {bound}" for kind, (wait, bound) in figures.items()))
    tb.log.info("smallest Ack gap %s; Ack waits %s; Nak waits %s; UpdateFC waits %s; return waits %s",
                min(schedule.gaps, default=None),
                sorted(collections.Counter(schedule.waits[ACK]).items()),
                sorted(collections.Counter(schedule.waits[NAK]).items()),
                sorted(collections.Counter(schedule.waits[UPDATEFC]).items()),
                sorted(collections.Counter(schedule.waits[RETURN]).items()))
    assert corrupted >= 10 and counts[NAK], f"{corrupted} TLPs corrupted, {counts[NAK]} Naks sent"
    assert shared + between >= 50, \
        f"only {shared} shared and {between} flanked Ack/Nak beats, the rule was not exercised"
    assert mixed >= 20, f"only {mixed} beats hold a DLLP and a TLP start"
    assert all(schedule.waits[kind] for kind in (ACK, NAK, UPDATEFC, RETURN)), \
        f"a kind of DLLP was never measured: {figures}"
    assert len(schedule.last_update) == 2, f"UpdateFCs seen of types {sorted(schedule.last_update)} only"
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()
    assert not problems, f"{len(problems)} DLLP schedule faults: {faults()}"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def dllp_order_full_rate(dut):
    """LPHY takes every beat: every owed Ack, Nak and UpdateFC within its bound."""
    await run_order(dut, seed=4401, tx_rate=1.0, writes=600)


@cocotb.test()
async def dllp_order_backpressure(dut):
    """Random LPHY back-pressure: the same bounds in ready cycles."""
    await run_order(dut, seed=4402, tx_rate=0.684, writes=600)


@cocotb.test()
async def dllp_order_tlp_stream(dut):
    """New TLPs of 512 bytes back to back: owed DLLPs still within their bounds."""
    await run_order(dut, seed=4403, tx_rate=1.0, writes=600, stream=800)

