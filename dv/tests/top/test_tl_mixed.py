# =============================================================================
# test_tl_mixed.py : both directions at once, tiny credits, reset in traffic
# =============================================================================

import cocotb

from frp_env.partner import FC_CPL, FC_NP, FC_P, TINY_CREDITS
from frp_env.tb import EP_BAR32, EP_BAR64, Scoreboard
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern
from test_tl_inbound import ReadCapture

TINY_CPL = {FC_P: (1, 32), FC_NP: (1, 1), FC_CPL: (1, 32)}


async def outbound(tb, count, seed, sizes=(1, 4, 60, 128, 256, 700, 1024, 3000)):
    rng = tb.rng
    for n in range(count):
        size = rng.choice(sizes)
        address = (EP_BAR64 if n % 3 == 0 else EP_BAR32) + rng.randrange(0, 0xF0000) + rng.randrange(128)
        data = pattern(seed + n, size)
        tb.scoreboard.axi_slave_write(address, data)
        result = await tb.axi.write(address, data)
        if result.resp != tl.AXI_OKAY:
            await fail(tb, f"write {address:#x}+{size}: response {result.resp}")
        if n % 3 == 1:
            result = await tb.axi.read(address, size)
            want = bytes(tb.scoreboard.mirror[address + k] for k in range(size))
            if result.resp != tl.AXI_OKAY or result.data != want:
                await fail(tb, f"read {address:#x}+{size}: response {result.resp}, "
                           f"data {'equal' if result.data == want else 'differs'}")


async def fail(tb, text):
    status = await tb.read_reg(tl.REG_ERR_STATUS)
    link = await tb.read_reg(tl.REG_LINK_STATUS)
    log = [await tb.read_reg(0x120 + 4 * k) for k in range(4)]
    raise AssertionError(f"{text}; ERR_STATUS {status:#x}, LINK_STATUS {link:#x}, "
                         f"header log {' '.join(f'{dw:08x}' for dw in log)}")


async def inbound(tb, capture, count, seed):
    rng = tb.rng
    tags = []
    for n in range(count):
        size = rng.choice((4, 64, 256, 512))
        address = 0x20_0000 + 0x1000 * (n % 128) + rng.randrange(0, 4096 - size)
        if size == 512:
            address &= ~3
        tb.partner.send_tlp(tlpmod.mem_write(address, pattern(seed + n, size)))
        if n % 4 == 0:
            tags.append(capture.send(0x30_0000 + 0x200 * n, rng.choice((4, 100, 512))))
        await tb.cycles(rng.randint(0, 30))
    for tag in tags:
        await tb.wait_for(lambda: capture.done(tag), 20_000, "DMA read completions")
        capture.check(tag)


async def both_ways(tb, count, seed, **args):
    tb.fill_endpoint(seed)
    tb.ram.write(0x30_0000, pattern(seed + 1, 0x10_0000))
    capture = ReadCapture(tb)
    task = cocotb.start_soon(inbound(tb, capture, count, seed))
    await outbound(tb, count, seed + 5000, **args)
    await task
    await tb.wait_for(tb.inbound_done, 100_000, "inbound writes on AXI")
    await tb.quiesce()
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.check_exactly_one_outcome()


@cocotb.test()
async def both_directions_backpressure(dut):
    """Writes and reads both ways at once with backpressure on every port."""
    tb = TlTb(dut, seed=1001, budget=600_000)
    await tb.reset()
    await tb.bring_up()
    await both_ways(tb, 150, 1001)
    tb.final_check()


async def tiny_credits(dut, seed, credits=TINY_CREDITS):
    tb = TlTb(dut, seed=seed, budget=200_000, credits=credits, credit_return_delay=60)
    await tb.reset()
    await tb.bring_up()
    await both_ways(tb, 60, seed)
    tb.final_check()


@cocotb.test()
async def tiny_credits_both_ways(dut):
    """The partner advertises the legal minimum PH 1, PD 32, NPH 1, NPD 1 and returns credits late."""
    await tiny_credits(dut, 1002)


@cocotb.test()
async def tiny_credits_both_ways_seed2(dut):
    """The same on a second seed."""
    await tiny_credits(dut, 1012)


@cocotb.test()
async def tiny_credits_both_ways_seed3(dut):
    """The same on a third seed."""
    await tiny_credits(dut, 1022)


@cocotb.test()
async def tiny_credits_with_completions(dut):
    """The legal minimum for completions too (1 CplH, 32 CplD), both ways at once."""
    await tiny_credits(dut, 1032, TINY_CPL)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-traffic, an access in the first cycle after it, then traffic again."""
    tb = TlTb(dut, seed=1003, budget=600_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(3)
    capture = ReadCapture(tb)
    busy = [cocotb.start_soon(outbound(tb, 40, 1)), cocotb.start_soon(inbound(tb, capture, 40, 2))]
    await tb.cycles(700)
    tb.in_reset = True
    dut.rst_ni.value = 0
    for task in busy:
        task.cancel()
    await tb.cycles(12)
    dut.rst_ni.value = 1
    tb.in_reset = False
    tb.aw_queue = []
    tb.w_beats = []
    tb.w_bursts = []

    # an access in the first cycle after reset: DL_Up is low, so errors
    read = cocotb.start_soon(tb.axi.read(EP_BAR32, 64))
    write = cocotb.start_soon(tb.axi.write(EP_BAR32 + 0x80, bytes(64)))
    status = cocotb.start_soon(tb.read_reg(tl.REG_LINK_STATUS))
    await tb.wait_for(lambda: read.done() and write.done() and status.done(), 300,
                      "responses after reset")
    assert read.result().resp == tl.AXI_SLVERR, f"read after reset: {read.result().resp}"
    assert write.result().resp == tl.AXI_SLVERR, f"write after reset: {write.result().resp}"
    assert status.result() & 0x4 == 0, "DL_Up set in the first cycles after reset"

    # the link restarts through link disable, then traffic runs again
    tb.scoreboard = Scoreboard(tb)
    tb.outbound_bytes = 0
    tb.tags = tl.TagModel(tb.cfg.tag10)
    tb.partner.tl_queue.clear()
    await tb.wait_for(lambda: not tb.lphy.link_up, 5000, "LinkUp low after the reset")
    await tb.bring_up(limit=60_000)
    tb.s_ar, tb.s_r_last, tb.s_aw, tb.s_b = [], [], [], []
    await both_ways(tb, 40, 1003)
    tb.final_check()
