# =============================================================================
# test_tl_outbound.py : AXI slave writes and reads to the partner
# =============================================================================

import cocotb

from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import READ_TO_PHY_MAX_CYCLES
from frp_model.outbound import axi_write_bytes
from test_tl_env import TlTb, pattern, record, tlp_kind

SIZES = (1, 2, 3, 4, 5, 7, 8, 12, 63, 64, 65, 127, 128, 129, 200, 255, 256, 257,
         511, 512, 513, 700, 1024, 1500, 2048, 3000, 4096, 5000, 8192)


def region_of(rng):
    return EP_BAR64 if rng.random() < 0.4 else EP_BAR32


def partner_writes(tb, start):
    return [raw for _, raw in tb.partner_log[start:]
            if tlpmod.decode(raw).is_mem and tlpmod.decode(raw).has_data]


def partner_reads(tb, start):
    return [tlpmod.decode(raw) for _, raw in tb.partner_log[start:]
            if tlpmod.decode(raw).is_mem and not tlpmod.decode(raw).has_data]


def check_write_tlps(tb, start):
    for raw in partner_writes(tb, start):
        tb._rule(tl.check_write_tlp, tb.cfg, tlpmod.decode(raw))


async def check_writes_landed(tb, start):
    """Write TLPs by rule, endpoint memory against the model and one outcome per request."""
    await tb.quiesce()
    check_write_tlps(tb, start)
    tb.scoreboard.check_outbound_writes()
    for address, value in tb.scoreboard.mirror.items():
        if tb.endpoint_bytes(address, 1)[0] != value:
            raise AssertionError(f"endpoint memory at {address:#x} differs from the model")
    tb.check_exactly_one_outcome()


async def read_and_check(tb, address, length, serial=True):
    """One AXI read: data and response against the endpoint memory, TLPs by rule."""
    start = len(tb.partner_log)
    result = await tb.axi.read(address, length)
    assert result.resp == tl.AXI_OKAY, f"read {address:#x}+{length}: response {result.resp}"
    want = tb.endpoint_bytes(address, length)
    assert result.data == want, f"read {address:#x}+{length}: data differs from the endpoint memory"
    if not serial:
        return
    heads = partner_reads(tb, start)
    asked = []
    for head in heads:
        tb._rule(tl.check_read_tlp, tb.cfg, head)
        asked.extend(tlpmod.requested_bytes(head))
    span = tl.axi_read_span(address, length)
    if asked != sorted(set(asked)) or not asked:
        tb.rules.append(f"read {address:#x}+{length}: TLPs ask for overlapping or no bytes")
    elif asked[0] > address or asked[-1] < address + length - 1:
        tb.rules.append(f"read {address:#x}+{length}: TLPs ask for {asked[0]:#x}..{asked[-1]:#x}")
    elif asked[0] < span[0] or asked[-1] > span[-1] or len(asked) != asked[-1] - asked[0] + 1:
        tb.rules.append(f"read {address:#x}+{length}: TLPs ask beyond the burst or leave a gap")


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def outbound_write_sizes(dut):
    """Writes of 1 byte to 8 KiB at every offset in a beat, split by MPS and 4 KiB."""
    tb = TlTb(dut, seed=401, budget=600_000)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    start = len(tb.partner_log)
    tasks = []
    for offset in range(128):
        size = SIZES[(offset * 7) % len(SIZES)]
        base = region_of(rng)
        page = rng.randrange(0, 0xE0) * 0x1000
        if offset % 9 == 0:
            page += 0x1000 - 128
        address = base + page + offset
        data = pattern(offset, size)
        tb.scoreboard.axi_slave_write(address, data)
        tasks.append((address, cocotb.start_soon(tb.axi.write(address, data))))
        if len(tasks) >= 6:
            address, task = tasks.pop(0)
            assert (await task).resp == tl.AXI_OKAY, f"write {address:#x}: bad response"
    for address, task in tasks:
        assert (await task).resp == tl.AXI_OKAY, f"write {address:#x}: bad response"
    await check_writes_landed(tb, start)
    tb.final_check()


@cocotb.test()
async def outbound_write_strobes(dut):
    """Writes with gaps in their strobes: only enabled bytes reach the partner."""
    tb = TlTb(dut, seed=402, budget=400_000)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(3)
    sent = {"aw": [], "w": []}
    masks = []
    aw_send = tb.axi.write_if.aw_channel.send
    w_send = tb.axi.write_if.w_channel.send

    async def aw_hook(aw):
        sent["aw"].append((int(aw.awaddr), int(aw.awsize)))
        await aw_send(aw)

    async def w_hook(w):
        if masks:
            w.wstrb = int(w.wstrb) & masks.pop(0)
        sent["w"].append((int(w.wdata).to_bytes(128, "little"), int(w.wstrb)))
        await w_send(w)
    tb.axi.write_if.aw_channel.send = aw_hook
    tb.axi.write_if.w_channel.send = w_hook

    start = len(tb.partner_log)
    for n in range(60):
        size = rng.choice((8, 16, 64, 128, 200, 256, 512, 1024))
        address = EP_BAR32 + rng.randrange(0, 0x40000) + rng.randrange(128)
        beats = (address % 128 + size + 127) // 128
        kind = n % 4
        for _ in range(beats):
            if kind == 0:
                masks.append(rng.getrandbits(128))
            elif kind == 1:
                hole = rng.randrange(128)
                masks.append(~(((1 << rng.randint(1, 9)) - 1) << hole) & ((1 << 128) - 1))
            elif kind == 2:
                masks.append(int.from_bytes(bytes([0x0F, 0xF0] * 64), "little"))
            else:
                masks.append((1 << 128) - 1)
        first_aw = len(sent["aw"])
        first_w = len(sent["w"])
        result = await tb.axi.write(address, pattern(n + 50, size))
        assert result.resp == tl.AXI_OKAY, f"write {address:#x}: response {result.resp}"
        assert not masks, "strobe masks left over"
        beats_sent = sent["w"][first_w:]

        # the bursts of one write, split by the manager at 4 KiB
        cursor = 0
        for aw_address, size_code in sent["aw"][first_aw:]:
            page_end = (aw_address // 4096 + 1) * 4096
            total = min((page_end - (aw_address & ~127)) // 128, len(beats_sent) - cursor)
            chunk = beats_sent[cursor:cursor + total]
            pairs = axi_write_bytes(aw_address, [b for b, _ in chunk], [m for _, m in chunk], size_code)
            tb.scoreboard.expected_write_bytes.extend(pairs)
            for a, b in pairs:
                tb.scoreboard.mirror[a] = b
            cursor += total
    await check_writes_landed(tb, start)
    tb.final_check()


@cocotb.test()
async def outbound_read_sizes(dut):
    """Reads of every size and offset at MRRS 128, 512 and 4096, one at a time."""
    tb = TlTb(dut, seed=403, budget=900_000)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(5)
    for mrrs_code in (2, 0, 5):
        await tb.set_ctrl(tag10=True, mrrs_code=mrrs_code)
        for offset in range(0, 128, 3 if mrrs_code == 2 else 11):
            size = SIZES[(offset * 5 + mrrs_code) % len(SIZES)]
            base = region_of(rng)
            page = rng.randrange(0, 0xE0) * 0x1000
            if offset % 7 == 0:
                page += 0x1000 - 256
            await read_and_check(tb, base + page + offset, size)
    tb.check_exactly_one_outcome()
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def outbound_reads_concurrent_8bit_tags(dut):
    """Many reads in flight with 8-bit tags, then with 10-bit tags."""
    tb = TlTb(dut, seed=404, budget=600_000)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(9)
    for tag10 in (False, True):
        await tb.set_ctrl(tag10=tag10, mrrs_code=2)
        tasks = []
        for n in range(300):
            size = rng.choice((4, 64, 128, 256, 1000, 2048))
            address = EP_BAR32 + rng.randrange(0, 0xF0000) + rng.randrange(128)
            tasks.append(cocotb.start_soon(read_and_check(tb, address, size, serial=False)))
        for task in tasks:
            await task
        assert not tb.tags.outstanding, f"tags never completed: {sorted(tb.tags.outstanding)[:8]}"
    tb.check_exactly_one_outcome()
    tb.final_check()


@cocotb.test()
async def read_latency(dut):
    """A 3-DW read from the AR handshake to its first DW on the LPHY."""
    tb = TlTb(dut, seed=405, slave_backpressure=False, tx_rate=1.0, axi_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(1)
    worst = 0
    samples = []
    for n in range(8):
        await tb.quiesce()
        await tb.cycles(300)
        first_ar = len(tb.s_ar)
        first_tx = len(tb.tx_tlps)
        await read_and_check(tb, EP_BAR32 + 0x100 * n + 4 * n, 4)
        ar_cycle = tb.s_ar[first_ar][0]
        sent = [cycle for cycle, dw0 in tb.tx_tlps[first_tx:] if tlp_kind(dw0) == (0, 0)]
        assert sent, "the read TLP was not seen on the LPHY"
        samples.append(sent[0] - ar_cycle)
        worst = max(worst, sent[0] - ar_cycle)
    record(tb, "read_to_phy_cycles", worst, "cycles", f"<= {READ_TO_PHY_MAX_CYCLES}")
    tb.log.info("read latency samples %s", samples)
    tb.scoreboard.checks += 1
    tb.final_check()
    assert worst <= READ_TO_PHY_MAX_CYCLES, \
        f"3-DW read took {worst} cycles to the LPHY, target {READ_TO_PHY_MAX_CYCLES}"
