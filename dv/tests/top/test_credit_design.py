# =============================================================================
# test_credit_design.py : transmit credits, ordering and replay room
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.partner import (BLOCK_ADVERTISEMENT, DATA_MOD, FC_CPL, FC_NP, FC_P, HDR_MOD, INIT2_TYPES,
                             TINY_CREDITS, UPDATE_TYPES, fc_dllp)
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_closure import wait_restart
from test_tl_env import TlTb, pattern
from test_tl_inbound import ReadCapture
from test_tl_mixed import both_ways

# Flow control protocol error, from the register map
ERR_FCPE = 9
CONTAIN = 2

# 7 posted data credits are below one TLP of the smallest MPS (128 bytes)
BELOW_MINIMUM = {FC_P: (1, 7), FC_NP: (1, 1), FC_CPL: (0, 0)}

# Smallest legal advertisement with finite completion credits as well
TINY_FINITE_CPL = {FC_P: (1, 32), FC_NP: (1, 1), FC_CPL: (1, 32)}

# Writes that split into full 512-byte TLPs, reads of several TLPs
LARGE_SIZES = (1, 4, 60, 256, 512, 700, 1024, 3000)


@cocotb.test()
async def minimum_credits_both_ways(dut):
    """The partner advertises 1 PH, 32 PD, 1 NPH and 1 NPD with traffic both ways."""
    tb = TlTb(dut, seed=2101, budget=400_000, credits=TINY_CREDITS, credit_return_delay=60)
    await tb.reset()
    await tb.bring_up()
    await both_ways(tb, 60, 2101, sizes=LARGE_SIZES)
    tb.final_check()


@cocotb.test()
async def minimum_credits_finite_cpl(dut):
    """As above with 1 completion header and 32 completion data credits."""
    tb = TlTb(dut, seed=2102, budget=400_000, credits=TINY_FINITE_CPL, credit_return_delay=60)
    await tb.reset()
    await tb.bring_up()
    await both_ways(tb, 60, 2102, sizes=LARGE_SIZES)
    tb.final_check()


@cocotb.test()
async def below_minimum_credits_contained(dut):
    """7 posted data credits: ERR_FCPE, containment, and every request answered."""
    tb = TlTb(dut, seed=2103, budget=60_000, credits=BELOW_MINIMUM)
    await tb.reset()
    tb.lphy.start_link(20)
    await tb.wait_for(lambda: tb.level(CONTAIN) == 1, 5_000, "containment")
    status = await tb.read_reg(tl.REG_ERR_STATUS)
    assert status >> ERR_FCPE & 1, f"ERR_STATUS {status:#x} without FCPE"
    count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)
    assert count >= 1, "FCPE counter did not count"

    # the partner repeats the value after every restart, and every request
    # made meanwhile is answered at once
    for n in range(8):
        address = EP_BAR32 + 0x1000 * n
        write = await tb.axi.write(address, pattern(n, 700))
        read = await tb.axi.read(address, 256)
        assert write.resp == tl.AXI_SLVERR, f"write {n}: response {write.resp}"
        assert read.resp == tl.AXI_SLVERR, f"read {n}: response {read.resp}"
        await tb.cycles(tb.rng.randint(100, 2000))
    assert not any(up for _, up in tb.dl_up_events), "DL_Up rose with illegal credits"
    assert not tb.partner_log, "a TLP reached the partner"
    entered = await tb.read_reg(tl.REG_CTM_COUNT) & 0xFFFF
    assert entered >= 2, f"{entered} containments, expected one per link start"
    tb.check_exactly_one_outcome()
    tb.scoreboard.check_link()
    assert not tb.scoreboard.errors, "\n".join(tb.scoreboard.errors[:8])


async def advertise(tb, fc_type, hdr_ahead=None, data_ahead=None):
    """Make the partner advertise its received count plus the given credits.

    A field given as None keeps its present limit. The link must be quiet,
    so that the received count equals what the block has consumed.
    """
    partner = tb.partner
    await tb.wait_for(lambda: not partner.credit_returns and not partner.updfc_pending,
                      2_000, "credit returns")
    received = partner.rx_received[fc_type]
    allocated = partner.rx_allocated[fc_type]
    if hdr_ahead is not None:
        allocated[0] = (received[0] + hdr_ahead) % HDR_MOD
    if data_ahead is not None:
        allocated[1] = (received[1] + data_ahead) % DATA_MOD
    partner.updfc_pending.add(fc_type)
    await tb.cycles(150)


async def round_trip(tb, seed):
    address = EP_BAR32 + 0x2000 + 0x40 * seed
    data = pattern(seed, 600)
    tb.scoreboard.axi_slave_write(address, data)
    write = await tb.axi.write(address, data)
    read = await tb.axi.read(address, 600)
    assert write.resp == tl.AXI_OKAY and read.resp == tl.AXI_OKAY, \
        f"responses {write.resp} and {read.resp} after the ignored UpdateFC"
    assert read.data == data, "read data differs after the ignored UpdateFC"


@cocotb.test()
async def over_advertised_updatefc_ignored(dut):
    """UpdateFCs that each step less than half the range but leave more than half available."""
    tb = TlTb(dut, seed=2104, budget=120_000, credits={FC_P: (32, 256), FC_NP: (16, 16), FC_CPL: (0, 0)},
              updfc_interval=100_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(4)
    # masked, so the block carries on and each ignored UpdateFC is only counted
    await tb.write_reg(tl.REG_ERR_MASK, 1 << ERR_FCPE)
    await round_trip(tb, 1)
    await tb.quiesce()

    expected = 0
    cases = ((FC_P, (100, None), (200, None)),     # posted headers
             (FC_P, (None, 1500), (None, 3000)),   # posted data
             (FC_NP, (100, None), (200, None)),    # non-posted headers
             (FC_NP, (None, 1500), (None, 3000)))  # non-posted data
    for fc_type, good, bad in cases:
        await advertise(tb, fc_type, *good)
        assert await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE) == expected, \
            f"type {fc_type}: a legal UpdateFC was counted as FCPE"
        await advertise(tb, fc_type, *bad)
        expected += 1
        assert await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE) == expected, \
            f"type {fc_type}: {bad} ahead of the consumed count not counted as FCPE"
        # back to what the block kept, so later UpdateFCs are legal again
        await advertise(tb, fc_type, *good)
        await round_trip(tb, 10 + expected)
        await tb.quiesce()

    # a nonzero UpdateFC for infinite completion credits
    tb.partner.send_raw_dllp(fc_dllp(UPDATE_TYPES, FC_CPL, 4, 64))
    await tb.cycles(150)
    expected += 1
    assert await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE) == expected, \
        "nonzero UpdateFC for infinite completion credits not counted"
    await round_trip(tb, 20)
    await tb.quiesce()
    assert tb.level(CONTAIN) == 0, "containment started with FCPE masked"
    tb.scoreboard.check_outbound_writes()
    tb.check_exactly_one_outcome()
    tb.final_check()


@cocotb.test()
async def completion_passes_by_ro(dut):
    """Posted writes wait for credits: a completion with RO passes them, one without waits."""
    tb = TlTb(dut, seed=2105, budget=100_000, credits=TINY_CREDITS)
    await tb.reset()
    await tb.bring_up()
    tb.ram.write(0x7_2000, pattern(14, 512))
    partner = tb.partner
    return_credits = partner._return_credits
    held = {"on": True}

    # posted credits come back only once the flag is cleared
    def gated():
        if held["on"]:
            kept = [item for item in partner.credit_returns if item[1] == FC_P]
            partner.credit_returns = type(partner.credit_returns)(
                item for item in partner.credit_returns if item[1] != FC_P)
            return_credits()
            partner.credit_returns.extend(kept)
        else:
            return_credits()
    partner._return_credits = gated

    for n in range(4):
        address = EP_BAR32 + 0x40 * n
        data = pattern(n + 60, 64)
        tb.scoreboard.axi_slave_write(address, data)
        assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY
    capture = ReadCapture(tb)
    relaxed = capture.send(0x7_2000, 256, attr=tl.ATTR_RO)
    strict = capture.send(0x7_2100, 256)
    await tb.wait_for(lambda: capture.done(relaxed), 3000, "the completion with RO")
    await tb.cycles(1000)
    assert not capture.done(strict), "a completion without RO passed the blocked posted writes"
    held["on"] = False
    await tb.wait_for(lambda: capture.done(strict), 5000, "the completion without RO")
    capture.check(relaxed)
    capture.check(strict)
    order = [tlpmod.decode(raw) for _, raw in tb.partner_log]
    writes_before = [sum(1 for head in order[:n] if head.is_mem and head.has_data)
                     for n, head in enumerate(order) if head.is_cpl]
    assert writes_before[0] < 4 and writes_before[-1] == 4, \
        f"posted writes ahead of each completion: {writes_before}"
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def posted_passes_starved_reads(dut):
    """Reads wait for the one non-posted credit while a later posted write goes out."""
    tb = TlTb(dut, seed=2106, budget=100_000, credits=TINY_CREDITS, credit_return_delay=400)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(6)
    reads = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x1000 * n, 64)) for n in range(3)]
    await tb.cycles(60)
    address = EP_BAR32 + 0x8000
    data = pattern(7, 128)
    tb.scoreboard.axi_slave_write(address, data)
    assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY
    for n, task in enumerate(reads):
        await tb.wait_for(task.done, 10_000, f"read {n}")
        result = task.result()
        assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(EP_BAR32 + 0x1000 * n, 64), \
            f"read {n}: response {result.resp}"
    order = [tlpmod.decode(raw) for _, raw in tb.partner_log]
    kinds = ["write" if head.is_mem and head.has_data else "read" for head in order if head.is_mem]
    assert kinds.index("write") < 2, f"the write waited behind reads held for credits: {kinds}"
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.check_exactly_one_outcome()
    tb.final_check()


@cocotb.test()
async def updatefc_in_fc_init1(dut):
    """An UpdateFC that reaches the block in FC_INIT1 is ignored, even one that would be illegal later."""
    tb = TlTb(dut, seed=2107, budget=60_000)
    partner = tb.partner
    linked = partner.link_changed
    start = {}

    def on_link(up, cycle):
        linked(up, cycle)
        if up:
            # the partner's own InitFC sets wait until the UpdateFC has arrived
            partner.initfc_queue.clear()
            partner.initfc_due = cycle + 400
            start["cycle"] = cycle
    partner.link_changed = on_link

    async def early_update():
        await tb.wait_for(lambda: "cycle" in start, 5_000, "LinkUp")
        await tb.cycles(30)
        partner.send_raw_dllp(fc_dllp(UPDATE_TYPES, FC_P, 200, 3000))
        await tb.cycles(30)
        for fc_type in (FC_P, FC_NP, FC_CPL):
            partner.send_raw_dllp(fc_dllp(INIT2_TYPES, fc_type, *partner.credits[fc_type]))
    task = cocotb.start_soon(early_update())
    await tb.reset()
    await tb.bring_up()
    await task
    status = await tb.read_reg(tl.REG_ERR_STATUS)
    assert status == 0, f"ERR_STATUS {status:#x} after an UpdateFC in FC_INIT1"
    await round_trip(tb, 30)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def replay_full_keeps_oldest(dut):
    """Acks held back while 512-byte writes stream out: the 32 KiB replay buffer fills."""
    tb = TlTb(dut, seed=2108, budget=100_000, slave_backpressure=False)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    partner.ack_extra_delay = 5000
    received = partner.stats["rx_tlp_accepted"]
    acks = partner.stats["tx_ACK"]

    async def writes():
        for n in range(90):
            address = EP_BAR32 + 0x200 * n
            data = pattern(n + 80, 512)
            tb.scoreboard.axi_slave_write(address, data)
            assert (await tb.axi.write(address, data)).resp == tl.AXI_OKAY
    task = cocotb.start_soon(writes())

    # A 512-byte write with a 3-DW header is 133 DWs with its sequence DW and
    # LCRC, so 61 of them fit in 8,192 DWs while the room for one more is kept.
    # The check comes before the replay timer of 1,024 cycles runs out.
    await tb.cycles(800)
    sent = partner.stats["rx_tlp_accepted"] - received
    assert partner.stats["tx_ACK"] == acks, "the partner sent an Ack while the buffer filled"
    assert 55 <= sent <= 61, f"{sent} TLPs sent without an Ack, the buffer holds 61"
    partner.ack_extra_delay = 0
    await tb.wait_for(task.done, 20_000, "the writes")
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# Restart with other initial credits after an FCPE containment
# =============================================================================

# Per type: finite, then infinite, then the legal minimum, one link period each
RESTART_PHASES = {
    FC_P: ((8, 160), (0, 0), TINY_CREDITS[FC_P]),
    FC_NP: ((4, 4), (0, 0), TINY_CREDITS[FC_NP]),
    FC_CPL: ((8, 160), (0, 0), TINY_FINITE_CPL[FC_CPL]),
}


def sent_by_type(tb, start):
    """Posted, non-posted and completion TLPs the partner took since an index of its log."""
    counts = {FC_P: 0, FC_NP: 0, FC_CPL: 0}
    for _, raw in tb.partner_log[start:]:
        head = tlpmod.decode(raw)
        if head.is_cpl:
            counts[FC_CPL] += 1
        elif head.is_posted:
            counts[FC_P] += 1
        else:
            counts[FC_NP] += 1
    return counts


async def illegal_update(tb, fc_type):
    """An UpdateFC that breaks the check of the present advertisement, sent on a quiet link."""
    partner = tb.partner
    advertised = partner.credits[fc_type]
    if advertised == (0, 0):
        update = (1, 1)
    else:
        hdr, data = partner.rx_received[fc_type]
        update = ((hdr + HDR_MOD // 2 + 1) % HDR_MOD, (data + DATA_MOD // 2 + 1) % DATA_MOD)
    before = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)
    partner.send_raw_dllp(fc_dllp(UPDATE_TYPES, fc_type, *update))
    await tb.wait_for(lambda: tb.level(CONTAIN) == 1, 2_000, "containment after the illegal UpdateFC")
    count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)
    assert count == before + 1, f"FCPE counted {count - before} times for one UpdateFC"


async def credit_restart(dut, seed, fc_type):
    phases = RESTART_PHASES[fc_type]
    credits = {FC_P: (64, 512), FC_NP: (32, 32), FC_CPL: (0, 0)}
    credits[fc_type] = phases[0]
    tb = TlTb(dut, seed=seed, budget=900_000, credits=credits, credit_return_delay=60)
    await tb.reset()
    await tb.bring_up()
    for phase, advertised in enumerate(phases):
        if phase:
            await illegal_update(tb, fc_type)
            tb.partner.credits[fc_type] = advertised
            await wait_restart(tb, f"restart {phase}")
        start = len(tb.partner_log)
        await both_ways(tb, 24, seed + 100 * phase)
        sent = sent_by_type(tb, start)
        assert all(sent.values()), f"credits {advertised} after restart {phase}: TLPs sent {sent}"
        link = await tb.read_reg(tl.REG_LINK_STATUS)
        tb.log.info("phase %d, credits %s: TLPs sent %s, LINK_STATUS %#x", phase, advertised, sent, link)
    entered = await tb.read_reg(tl.REG_CTM_COUNT) & 0xFFFF
    assert entered == len(phases) - 1, f"{entered} containments, expected {len(phases) - 1}"
    tb.final_check()


@cocotb.test()
async def restart_posted_credits(dut):
    """Posted credits finite, infinite, then the minimum, with an FCPE containment between."""
    await credit_restart(dut, 2111, FC_P)


@cocotb.test()
async def restart_nonposted_credits(dut):
    """Non-posted credits finite, infinite, then the minimum, with an FCPE containment between."""
    await credit_restart(dut, 2112, FC_NP)


@cocotb.test()
async def restart_completion_credits(dut):
    """Completion credits finite, infinite, then the minimum, with an FCPE containment between."""
    await credit_restart(dut, 2113, FC_CPL)


# =============================================================================
# Restart with one field infinite and the other finite
# =============================================================================

# Per type: both fields finite, then header infinite, then data infinite,
# each with the fields that can pace its burst. Reads carry no non-posted
# data, so the data field of NP paces nothing.
MIXED_PHASES = {
    FC_P: (((8, 160), (0, 1)), ((0, 32), (1,)), ((8, 0), (0,))),
    FC_NP: (((4, 4), (0,)), ((0, 4), ()), ((4, 0), (0,))),
    FC_CPL: (((8, 160), (0, 1)), ((0, 32), (1,)), ((8, 0), (0,))),
}
# Below this many credits left, the next TLP of the burst had to wait
PACED_BELOW = (1, 32)
PACED_WRITE_SIZES = (64, 128, 256, 512, 700, 1024)


def watch_available(partner):
    """Least header and data credits left at the partner per type, reset by the caller."""
    least = {}
    account = partner._rx_account

    def accounted(fc_type, hdr, data, note):
        account(fc_type, hdr, data, note)
        allocated, received = partner.rx_allocated[fc_type], partner.rx_received[fc_type]
        left = ((allocated[0] - received[0]) % HDR_MOD, (allocated[1] - received[1]) % DATA_MOD)
        old = least.get(fc_type, (HDR_MOD, DATA_MOD))
        least[fc_type] = (min(old[0], left[0]), min(old[1], left[1]))
    partner._rx_account = accounted
    return least


async def paced_burst(tb, fc_type, count, seed):
    """Requests of one type issued together, so that the finite field runs out."""
    if fc_type == FC_P:
        tasks = []
        for n in range(count):
            address = EP_BAR32 + 0x8_0000 + 0x1000 * n
            data = pattern(seed + n, PACED_WRITE_SIZES[n % len(PACED_WRITE_SIZES)])
            tb.scoreboard.axi_slave_write(address, data)
            tasks.append(cocotb.start_soon(tb.axi.write(address, data)))
        for n, task in enumerate(tasks):
            await tb.wait_for(task.done, 30_000, f"paced write {n}")
            assert task.result().resp == tl.AXI_OKAY, f"paced write {n}: response {task.result().resp}"
    elif fc_type == FC_NP:
        tasks = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0xC_0000 + 0x100 * n, 64)) for n in range(count)]
        for n, task in enumerate(tasks):
            await tb.wait_for(task.done, 30_000, f"paced read {n}")
            result = task.result()
            want = tb.endpoint_bytes(EP_BAR32 + 0xC_0000 + 0x100 * n, 64)
            assert result.resp == tl.AXI_OKAY and result.data == want, \
                f"paced read {n}: response {result.resp}, data {'equal' if result.data == want else 'differs'}"
    else:
        tb.ram.write(0x38_0000, pattern(seed, 0x200 * count))
        capture = ReadCapture(tb)
        tags = [capture.send(0x38_0000 + 0x200 * n, 512) for n in range(count)]
        for tag in tags:
            await tb.wait_for(lambda: capture.done(tag), 30_000, "paced read completions")
            capture.check(tag)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()


async def mixed_restart(dut, seed, fc_type):
    phases = MIXED_PHASES[fc_type]
    credits = {FC_P: (64, 512), FC_NP: (32, 32), FC_CPL: (0, 0)}
    credits[fc_type] = phases[0][0]
    tb = TlTb(dut, seed=seed, budget=900_000, credits=credits, credit_return_delay=60)
    partner = tb.partner
    least = watch_available(partner)
    await tb.reset()
    await tb.bring_up()
    for phase, (advertised, paced) in enumerate(phases):
        if phase:
            await illegal_update(tb, fc_type)
            partner.credits[fc_type] = advertised
            await wait_restart(tb, f"restart {phase}")
        errors = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)

        # credits come back late, so the finite field runs out in the burst
        least.clear()
        partner.credit_return_delay = 1500
        await paced_burst(tb, fc_type, 16, seed + 100 * phase)
        partner.credit_return_delay = 60
        if paced:
            assert any(least[fc_type][field] < PACED_BELOW[field] for field in paced), \
                f"credits {advertised}: the burst left {least[fc_type]} available, the field never paced it"

        start = len(tb.partner_log)
        await both_ways(tb, 12, seed + 100 * phase, sizes=LARGE_SIZES)
        sent = sent_by_type(tb, start)
        assert all(sent.values()), f"credits {advertised} after restart {phase}: TLPs sent {sent}"
        assert not partner.violations, f"credits {advertised}: {partner.violations[:3]}"
        assert await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE) == errors, \
            f"credits {advertised}: FCPE counted in traffic"
        assert tb.level(CONTAIN) == 0 and tb.dl_up, f"credits {advertised}: link left DL_Active"
        tb.log.info("phase %d, credits %s: least available %s, TLPs sent %s",
                    phase, advertised, least[fc_type], sent)
    entered = await tb.read_reg(tl.REG_CTM_COUNT) & 0xFFFF
    assert entered == len(phases) - 1, f"{entered} containments, expected {len(phases) - 1}"
    tb.final_check()


@cocotb.test()
async def restart_mixed_infinite(dut):
    """Posted credits restarted with header infinite and data 32, then header 8 and data infinite."""
    await mixed_restart(dut, 2115, FC_P)


@cocotb.test()
async def restart_mixed_infinite_nonposted(dut):
    """Non-posted credits restarted with header infinite and data 4, then header 4 and data infinite."""
    await mixed_restart(dut, 2116, FC_NP)


@cocotb.test()
async def restart_mixed_infinite_completion(dut):
    """Completion credits restarted with header infinite and data 32, then header 8 and data infinite."""
    await mixed_restart(dut, 2117, FC_CPL)


# =============================================================================
# Restart while an inbound posted write is part-delivered
# =============================================================================

# Cycles from the first W beat offered to the illegal UpdateFC. Two beats
# are let through at PARTIAL_AT, so the sweep starts containment before,
# during and after the write is part-delivered.
PARTIAL_AT = 4
PARTIAL_OFFSETS = (0, 2, 3, 4, 5, 6, 8, 12, 24)
# Poisoned writes between the held ones are dropped with their payload
POISONED_OFFSETS = (0, 3, 6, 12)
# MSIs behind the held write wait for its B and are not issued
MSI_WINDOW = (0x60_0000, 0x60_0FFF)
MSI_OFFSETS = (0, 4, 12)
# Containment in a stream of writes with W and AW free
STREAM_OFFSETS = (0, 1, 2, 3, 5, 7, 10, 15, 20, 30)
# With AW held and W free the payload can be read ahead of its header
AHEAD_OFFSETS = (0, 2, 4, 8, 16)
ERR_RX_OVERFLOW = tl.ERR_RX_OVERFLOW


class WriteGate:
    """The AW and W channels of the memory model, held or free, with the W beat count."""

    def __init__(self, tb):
        self.tb = tb
        self.held = False
        self.address_held = False
        self.beats = 0
        tb.ram.write_if.w_channel.set_pause_generator(self._cycles(lambda: self.held))
        tb.ram.write_if.aw_channel.set_pause_generator(self._cycles(lambda: self.address_held))
        cocotb.start_soon(self._count())

    def _cycles(self, held):
        while True:
            yield held()

    async def _count(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.beats += 1

    async def let_through(self, count):
        start = self.beats
        self.held = False
        await self.tb.wait_for(lambda: self.beats >= start + count, 2_000, f"{count} W beats")
        self.held = True


def watch_posted_returns(tb):
    """Posted credits the block has left available at the partner, checked at each UpdateFC."""
    partner = tb.partner
    faults = []
    received = partner._receive_updatefc

    def checked(dllp):
        received(dllp)
        limit = partner.tx_limit.get(FC_P)
        if limit is None:
            return
        consumed = partner.tx_consumed[FC_P]
        available = ((limit[0] - consumed[0]) % HDR_MOD, (limit[1] - consumed[1]) % DATA_MOD)
        advertised = BLOCK_ADVERTISEMENT[FC_P]
        if available[0] > advertised[0] or available[1] > advertised[1]:
            faults.append(f"cycle {tb.cycle}: UpdateFC P leaves {available} available, "
                          f"more than the {advertised} advertised")
    partner._receive_updatefc = checked
    return faults


def posted_available(partner):
    limit, consumed = partner.tx_limit[FC_P], partner.tx_consumed[FC_P]
    return ((limit[0] - consumed[0]) % HDR_MOD, (limit[1] - consumed[1]) % DATA_MOD)


@cocotb.test()
async def restart_during_partial_write(dut):
    """Containment around a part-delivered inbound write, then a full set of posted headers behind W held.

    The sweep is repeated with poisoned writes or MSIs between the held
    ones, in a stream with nothing held, and with AW held and W free, which
    lets the payload be read ahead of its header.
    """
    tb = TlTb(dut, seed=2118, budget=900_000, link_loss=True)
    tb.follow_bursts()
    partner = tb.partner
    faults = watch_posted_returns(tb)
    await tb.reset()
    await tb.bring_up()
    gate = WriteGate(tb)

    await tb.set_msi_window(*MSI_WINDOW)
    rounds = ([(offset, "plain") for offset in PARTIAL_OFFSETS]
              + [(offset, "poisoned") for offset in POISONED_OFFSETS]
              + [(offset, "msi") for offset in MSI_OFFSETS])
    for sweep, (offset, kind) in enumerate(rounds):
        base = 0x10_0000 * (sweep % 3)
        gate.held = True
        for n in range(6):
            partner.send_tlp(tlpmod.mem_write(base + 0x1000 * n, pattern(sweep * 16 + n, 512),
                                              ep=kind == "poisoned" and n % 2 == 1))
            if kind == "msi" and n < 2:
                partner.send_tlp(tlpmod.mem_write(MSI_WINDOW[0] + 4 * sweep, bytes([sweep + 1]) * 4))
        await tb.wait_for(lambda: int(dut.m_axi_wvalid.value), 5_000, "the first W beat offered")
        offered = tb.cycle

        # two of the write's four beats land, then W is held again
        async def partial():
            await tb.cycles(PARTIAL_AT)
            await gate.let_through(2)
        task = cocotb.start_soon(partial())
        await tb.cycles(offset)
        await illegal_update(tb, FC_P)
        await tb.wait_for(task.done, 2_000, "the partial write")
        await tb.cycles(300)
        assert tb.level(CONTAIN) == 1, \
            f"offset {offset}: containment ended with an issued write's W beats held"

        # the restart takes place with W held again as soon as containment ends
        gate.held = False
        await tb.wait_for(lambda: not tb.level(CONTAIN), 20_000, f"offset {offset}: containment end")
        gate.held = True
        await wait_restart(tb, f"offset {offset}")
        tb.log.info("offset %d: first W beat at %d, %d W beats so far", offset, offered, gate.beats)

    # containment in a stream of writes with nothing held
    gate.held = False
    for sweep, offset in enumerate(STREAM_OFFSETS):
        for n in range(12):
            partner.send_tlp(tlpmod.mem_write(0x28_0000 + 0x800 * n, pattern(sweep * 16 + 300 + n, 512)))
        await tb.wait_for(lambda: int(dut.m_axi_wvalid.value), 5_000, "the first W beat of the stream")
        await tb.cycles(offset)
        await illegal_update(tb, FC_P)
        await wait_restart(tb, f"stream offset {offset}")

    # the same with the address held instead, so W beats can run ahead
    for sweep, offset in enumerate(AHEAD_OFFSETS):
        gate.address_held = True
        for n in range(6):
            partner.send_tlp(tlpmod.mem_write(0x20_0000 + 0x1000 * n, pattern(sweep * 16 + 500 + n, 512)))
        await tb.wait_for(lambda: int(dut.m_axi_awvalid.value), 5_000, "the first AW offered")
        await tb.cycles(offset)
        await illegal_update(tb, FC_P)
        await tb.cycles(300)
        assert tb.level(CONTAIN) == 1, \
            f"address offset {offset}: containment ended with an issued write's AW held"
        gate.address_held = False
        await wait_restart(tb, f"address offset {offset}")
        tb.log.info("address offset %d: %d W beats so far", offset, gate.beats)
    gate.held = True

    # every posted header and data credit the block advertises, and more
    # behind them, while W is held
    errors = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE)
    for n in range(80):
        partner.send_tlp(tlpmod.mem_write(0x30_0000 + 0x100 * n, pattern(5000 + n, 256)))
    await tb.cycles(6_000)
    status = await tb.read_reg(tl.REG_ERR_STATUS)
    assert not status >> ERR_RX_OVERFLOW & 1, f"receive overflow behind W held, ERR_STATUS {status:#x}"
    assert tb.level(CONTAIN) == 0 and tb.dl_up, "containment behind W held"
    assert not faults, "\n".join(faults[:4])
    held_available = posted_available(partner)
    gate.held = False
    await tb.wait_for(tb.inbound_done, 50_000, "inbound writes on AXI")
    await tb.quiesce()

    # a full interval for the last UpdateFC P to carry every returned credit
    updates = partner.stats["rx_updatefc"]
    await tb.wait_for(lambda: partner.stats["rx_updatefc"] >= updates + 4, 20_000, "UpdateFCs")
    assert posted_available(partner) == BLOCK_ADVERTISEMENT[FC_P], \
        f"posted credits {posted_available(partner)} available once every write has landed, " \
        f"{BLOCK_ADVERTISEMENT[FC_P]} advertised"
    assert await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_FCPE) == errors, "FCPE after the last restart"
    assert not faults, "\n".join(faults[:4])
    entered = await tb.read_reg(tl.REG_CTM_COUNT) & 0xFFFF
    expected = (len(PARTIAL_OFFSETS) + len(POISONED_OFFSETS) + len(MSI_OFFSETS) + len(STREAM_OFFSETS)
                + len(AHEAD_OFFSETS))
    assert entered == expected, f"{entered} containments, expected {expected}"
    tb.log.info("posted credits available with W held %s, %d W beats", held_available, gate.beats)
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


# =============================================================================
# AXI slave requests at the end of containment
# =============================================================================

@cocotb.test()
async def request_at_containment_end(dut):
    """A read or write arriving in any cycle around the end of containment gets its SLVERR."""
    tb = TlTb(dut, seed=2114, budget=200_000)
    lphy = tb.lphy
    fall = 40
    lphy.down_delay = (fall, fall)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(2114)

    # LinkUp falls a fixed time after link-disable rises, and containment
    # ends a few cycles after that, so the sweep crosses the end
    for offset in range(fall - 4, fall + 8):
        for kind in ("read", "write"):
            events = len(lphy.link_events)
            tb.partner.send_raw_dllp(fc_dllp(UPDATE_TYPES, FC_CPL, 1, 1))
            await tb.wait_for(lambda: any(what == "disable" for _, what in lphy.link_events[events:]),
                              2_000, "link-disable after the illegal UpdateFC")
            disabled = next(when for when, what in lphy.link_events[events:] if what == "disable")
            await tb.cycles(max(0, disabled + offset - tb.cycle))
            address = EP_BAR32 + 0x100 * offset
            if kind == "read":
                task = cocotb.start_soon(tb.axi.read(address, 64))
            else:
                task = cocotb.start_soon(tb.axi.write(address, pattern(offset, 256)))
            await tb.wait_for(task.done, 3_000,
                              f"response to a {kind} issued {offset} cycles after link-disable")
            assert task.result().resp == tl.AXI_SLVERR, \
                f"{kind} issued {offset} cycles after link-disable: response {task.result().resp}"
            await wait_restart(tb, f"{kind} at offset {offset}")

    entered = await tb.read_reg(tl.REG_CTM_COUNT) & 0xFFFF
    assert entered == 24, f"{entered} containments for 24 illegal UpdateFCs"
    tb.check_exactly_one_outcome()
    tb.final_check()
