# =============================================================================
# test_cpl_design.py : early completion check before the ring commit
# =============================================================================

import cocotb

from frp_env.tb import EP_BAR32
from frp_model import outcomes, regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern
from test_tl_review import EP_ID, answer, fill_ring_behind_b, held_reads

CONTAIN = 2
HDR_LOG_CTRL = 0x110
HDR_LOG_DW = 0x120


async def header_log(tb):
    control = await tb.read_reg(HDR_LOG_CTRL)
    dws = [await tb.read_reg(HDR_LOG_DW + 4 * k) for k in range(4)]
    return control, dws


def other_generation(tag):
    """The same index with the generation before the current one."""
    generation = tag >> 8
    return ((generation + 1) % 3 + 1) << 8 | (tag & 0xFF)


# =============================================================================
# Strays against a fully reserved ring
# =============================================================================

@cocotb.test()
async def strays_full_ring(dut):
    """256 reads fill the ring behind a slow B fence, then four kinds of stray, then the data."""
    tb = TlTb(dut, seed=1201, budget=300_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    assert tb.cfg.tag10, "the test needs 10-bit tags"
    tb.fill_endpoint(41)

    # 256 aligned 128-byte reads reserve 256 x 8 granules, the whole 32 KiB
    # ring, and their R data waits on an inbound write whose B is held
    held, tasks = await fill_ring_behind_b(tb, 0x7_3000, 12)
    await tb.cycles(20)
    credit = int(dut.u_ob_tracker.u_ring.credit_q.value)
    assert credit == 0, f"the ring was not fully reserved: {credit} granules free"

    before = await tb.error_counts()
    log_before, _ = await header_log(tb)
    root = tb.cfg.root_id
    heads = [head for _, head in held]

    def stray(head, tag=None, requester=None, size=128):
        return tl.completion(EP_ID, tlpmod.CPL_SC, size, root if requester is None else requester,
                             head.tag if tag is None else tag, head.address & 0x7F,
                             pattern(77, size))

    strays = [
        stray(heads[10], tag=heads[10].tag & 0xFF),
        stray(heads[20], tag=other_generation(heads[20].tag)),
        stray(heads[30], requester=root ^ 0x0100),
        stray(heads[40], size=256),
    ]
    for raw in strays:
        tb.partner.send_tlp(raw)
    await tb.cycles(400)
    middle = await tb.error_counts()
    assert middle[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL] == len(strays), \
        f"{middle[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL]} unexpected completions counted " \
        f"for {len(strays)} strays"

    for head in heads:
        answer(tb, head, chunk=128)
    await tb.cycles(2000)
    tb.hold_b(False)
    for address, task in tasks:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 128), f"read {address:#x}: data differs"

    after = await tb.error_counts()
    assert after[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL] == len(strays), \
        f"{after[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL]} unexpected completions in all"
    for error in (tl.ERR_RX_OVERFLOW, tl.ERR_MALFORMED, tl.ERR_CPL_TIMEOUT):
        assert after[error] == before[error], f"error {error} counted"
    if not log_before & regmap.HDR_LOG_VALID:
        control, dws = await header_log(tb)
        want = regmap.HDR_LOG_VALID | (tl.ERR_UNEXP_CPL << regmap.HDR_LOG_ERROR_SHIFT)
        assert control == want, f"HDR_LOG_CTRL {control:#x}, expected {want:#x}"
        assert dws == regmap.header_log_dws(strays[0]), "the first stray is not in the header log"
    assert not tb.level(CONTAIN) and tb.dl_up, "the strays started containment"
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


# =============================================================================
# Completions of one read close together
# =============================================================================

@cocotb.test()
async def split_reads_with_strays_in_beat(dut):
    """Reads answered by two one-DW completions, led by over-long and wrong-requester strays."""
    tb = TlTb(dut, seed=1202, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(43)
    held = held_reads(tb)

    # 8 bytes across a 64-byte boundary, in 4-byte beats, give a read of two
    # DWs that is answered by two completions of one DW each
    count = 48
    tasks = []
    for n in range(count):
        address = EP_BAR32 + 0x1000 + 0x40 * n + 60
        tasks.append((address, cocotb.start_soon(tb.axi.read(address, 8, size=2))))
    await tb.wait_for(lambda: len(held) >= count, 20_000, "the reads at the partner")
    before = await tb.error_counts()

    sent = 0
    for n, (_, head) in enumerate(held):
        if n % 2 == 0:
            # one DW more than the read owes, just ahead of its own data
            size = 4 * (head.dw_length + 1)
            tb.partner.send_tlp(tl.completion(EP_ID, tlpmod.CPL_SC, size, tb.cfg.root_id, head.tag,
                                              head.address & 0x7F, pattern(n, size)))
            sent += 1
        if n % 3 == 0:
            tb.partner.send_tlp(tl.completion(EP_ID, tlpmod.CPL_SC, 8, tb.cfg.root_id ^ 0x0800,
                                              head.tag, head.address & 0x7F, pattern(n, 4)))
            sent += 1
        answer(tb, head, chunk=64)
    for address, task in tasks:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 8), f"read {address:#x}: data differs"
    await tb.cycles(200)
    after = await tb.error_counts()
    assert after[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL] == sent, \
        f"{after[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL]} unexpected completions for {sent} strays"
    for error in (tl.ERR_RX_OVERFLOW, tl.ERR_MALFORMED, tl.ERR_CPL_TIMEOUT):
        assert after[error] == before[error], f"error {error} counted"
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Completion timeout off
# =============================================================================

TIMEOUT_OFF_HOLD_TICKS = 6


@cocotb.test()
async def cpl_timeout_off(dut):
    """CPL_TIMEOUT of 0: a read held at the partner for 6 ticks gets its data, and no timeout is counted."""
    tb = TlTb(dut, seed=1207, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(47)
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 0)
    held = held_reads(tb)
    address = EP_BAR32 + 0x3000
    task = cocotb.start_soon(tb.axi.read(address, 256))
    await tb.wait_for(lambda: held, 5000, "the read at the partner")
    before = await tb.error_counts()
    await tb.cycles(TIMEOUT_OFF_HOLD_TICKS * tl.TICK_CYCLES)
    assert not task.done(), "the read was answered while its completions were held"
    answer(tb, held[0][1], chunk=64)
    result = await task
    assert result.resp == tl.AXI_OKAY, f"read held with the timeout off answered {result.resp}"
    assert result.data == tb.endpoint_bytes(address, 256), "read held with the timeout off: data differs"
    tb.request_filter = None
    after = await tb.error_counts()
    for error in (tl.ERR_CPL_TIMEOUT, tl.ERR_UNEXP_CPL):
        assert after[error] == before[error], f"error {error} counted with the timeout off"
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# A late completion after its timeout
# =============================================================================

@cocotb.test()
async def late_completion_after_timeout(dut):
    """A completion that arrives after its read timed out is one unexpected completion."""
    tb = TlTb(dut, seed=1203, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(45)
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 4)
    held = held_reads(tb)
    address = EP_BAR32 + 0x2000
    task = cocotb.start_soon(tb.axi.read(address, 256))
    await tb.wait_for(lambda: held, 5000, "the read at the partner")
    before = await tb.error_counts()
    result = await task
    assert result.resp == tl.AXI_SLVERR, f"timed-out read answered {result.resp}"
    answer(tb, held[0][1], chunk=64)
    await tb.cycles(600)
    tb.request_filter = None
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 0)
    after = await tb.error_counts()
    assert after[tl.ERR_CPL_TIMEOUT] - before[tl.ERR_CPL_TIMEOUT] == 1, "timeout not counted once"
    late = after[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL]
    assert late == 4, f"{late} unexpected completions for the four late ones"

    # the ring space of the read is back: a full ring of reads still passes
    tasks = []
    for n in range(256):
        read_address = EP_BAR32 + 0x8000 + 0x80 * n
        tasks.append((read_address, cocotb.start_soon(tb.axi.read(read_address, 128))))
    for read_address, read_task in tasks:
        result = await read_task
        assert result.resp == tl.AXI_OKAY, f"read {read_address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(read_address, 128), f"read {read_address:#x}"
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Posted buffer overflow
# =============================================================================

@cocotb.test()
async def posted_overflow(dut):
    """A partner that ignores the posted credits overflows the held posted buffer."""
    tb = TlTb(dut, seed=1204, budget=200_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    tb.hold_writes(True)
    before = await tb.error_counts()
    partner._tx_has_credit = lambda fc_type, hdr, data: True
    for n in range(80):
        partner.send_tlp(tlpmod.mem_write(0x6_0000 + 256 * n, pattern(n, 256)))
    await tb.wait_for(lambda: tb.level(CONTAIN), 20_000, "containment after the overflow")
    after = await tb.error_counts()
    assert after[tl.ERR_RX_OVERFLOW] > before[tl.ERR_RX_OVERFLOW], "the overflow was not counted"
    status = await tb.read_reg(tl.REG_ERR_STATUS)
    assert status >> tl.ERR_RX_OVERFLOW & 1, f"ERR_STATUS {status:#x} without Receiver Overflow"
    tb.scoreboard.checks += 1


# =============================================================================
# Completion header queue flood
# =============================================================================

@cocotb.test()
async def completion_header_flood(dut):
    """Completions without data for a live read: the first ends it, the rest are unexpected."""
    tb = TlTb(dut, seed=1205, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(47)
    held = held_reads(tb)
    task = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x3000, 64))
    await tb.wait_for(lambda: held, 5000, "the read at the partner")
    head = held[0][1]
    # the first flood completion is malformed at the tracker, which must not contain
    await tb.write_reg(tl.REG_ERR_MASK, 1 << tl.ERR_MALFORMED)
    before = await tb.error_counts()
    flood = tl.completion(EP_ID, tlpmod.CPL_SC, 64, tb.cfg.root_id, head.tag, head.address & 0x7F)
    count = 1500
    owed = 4 * head.dw_length
    assert outcomes.stray_reason(tlpmod.decode(flood), {head.tag: owed}, tb.cfg.root_id) is None
    assert outcomes.completion_rule_break(tlpmod.decode(flood), "mem_read", owed, head.address)
    for _ in range(count):
        tb.partner.send_tlp(flood)
    result = await task
    want = outcomes.broken_completion_response()
    assert result.resp == want, f"the read was answered {result.resp}, expected {want}"
    await tb.wait_for(lambda: tb.partner.idle(), 40_000, "the flood sent")
    await tb.cycles(2 * count)
    after = await tb.error_counts()
    malformed = after[tl.ERR_MALFORMED] - before[tl.ERR_MALFORMED]
    unexpected = after[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL]
    assert malformed == 1, f"{malformed} malformed completions, expected the first only"
    assert unexpected == count - 1, f"{unexpected} unexpected completions, expected {count - 1}"
    assert after[tl.ERR_RX_OVERFLOW] == before[tl.ERR_RX_OVERFLOW], "a completion was refused"
    assert not tb.level(CONTAIN) and tb.dl_up, "the flood started containment"
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Poisoned last completion at its timeout
# =============================================================================

def tracker_state(dut):
    """Coarse timer, its prescaler, the scan pointer and the acceptance ticks."""
    tracker = dut.u_ob_tracker
    return (int(tracker.tick_q.value), int(tracker.prescale_q.value),
            int(tracker.u_table.scan_q.value), int(tracker.u_table.tick_q.value))


@cocotb.test()
async def poisoned_last_meets_timeout(dut):
    """Split reads whose poisoned last completion is timed to meet the timeout scan."""
    tb = TlTb(dut, seed=1206, budget=400_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(49)
    timeout = 2
    await tb.write_reg(tl.REG_CPL_TIMEOUT, timeout)
    held = held_reads(tb)
    table = dut.u_ob_tracker.u_table
    count = 28
    tasks = []
    for n in range(count):
        address = EP_BAR32 + 0x4000 + 0x100 * n
        tasks.append((address, cocotb.start_soon(tb.axi.read(address, 128))))
    await tb.wait_for(lambda: len(held) >= count, 5000, "the reads at the partner")

    # first halves now, and the time one takes to reach the completion stage
    lasts = []
    latency = None
    for n, (_, head) in enumerate(held):
        first, last = tl.completions_for_read(head, tb.endpoint_bytes, EP_ID, chunk=64, ep_last=True)
        lasts.append((head.tag & 0xFF, last))
        sent = tb.cycle
        tb.partner.send_tlp(first)
        if n == 0:
            index = head.tag & 0xFF
            while not (int(table.cpl_valid_q.value) and int(table.c_index.value) == index):
                await tb.cycles(1)
                assert tb.cycle - sent < 2000, "the first completion never reached the tracker"
            latency = tb.cycle - sent
    await tb.wait_for(lambda: tb.partner.idle(), 5000, "the first halves sent")
    before = await tb.error_counts()

    # each last half is sent so that it should reach the completion stage in
    # the cycle the scan first visits its entry with the timeout due, give or
    # take a few cycles so that link jitter still leaves some exact meetings
    tick, prescale, scan, ticks = tracker_state(dut)
    now = tb.cycle
    plan = []
    for n, (index, last) in enumerate(lasts):
        accepted = (ticks >> (16 * index)) & 0xFFFF
        due = now + (1024 - prescale) + 1024 * ((accepted + timeout - tick - 1) & 0xFFFF)
        visit = due + ((index - (scan + due - now)) % 256)
        plan.append((visit - latency + (n % 5) - 2, index, last))
    plan.sort()
    for start, index, last in plan:
        if start > tb.cycle:
            await tb.cycles(start - tb.cycle)
        tb.partner.send_tlp(last)

    for address, task in tasks:
        result = await task
        assert result.resp == tl.AXI_SLVERR, f"read {address:#x}: response {result.resp}"
    await tb.cycles(600)
    after = await tb.error_counts()
    poisoned = after[tl.ERR_POISONED] - before[tl.ERR_POISONED]
    timeouts = after[tl.ERR_CPL_TIMEOUT] - before[tl.ERR_CPL_TIMEOUT]
    late = after[tl.ERR_UNEXP_CPL] - before[tl.ERR_UNEXP_CPL]
    tb.log.info(f"{poisoned} poisoned outcomes, {timeouts} timeouts, {late} late completions")
    assert poisoned + timeouts == count, f"{poisoned} poisoned and {timeouts} timeouts for {count} reads"
    assert late == timeouts, f"{late} unexpected completions for {timeouts} timeouts"
    tb.check_exactly_one_outcome()

    # the indices are taken again by reads that complete normally
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 0)
    tb.request_filter = None
    for n in range(count):
        address = EP_BAR32 + 0x4000 + 0x100 * n
        result = await tb.axi.read(address, 128)
        assert result.resp == tl.AXI_OKAY, f"second read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 128), f"second read {address:#x}: data"
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()
