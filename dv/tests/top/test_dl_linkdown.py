# =============================================================================
# test_dl_linkdown.py : LinkUp loss, block reset and first-cycle access
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32, FrpTb
from frp_model.config import DL_UP_FALL_MAX_CYCLES
from frp_model import tlp as tlpmod

AXI_OKAY = 0
AXI_SLVERR = 2


async def write_and_check(tb, address, size):
    data = bytes((address * 3 + k) & 0xFF for k in range(size))
    tb.scoreboard.axi_slave_write(address, data)
    write = await tb.axi.write(address, data)
    assert write.resp == AXI_OKAY, f"write response {write.resp}"
    read = await tb.axi.read(address, size)
    assert read.resp == AXI_OKAY and read.data == data, "read back differs"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def dl_up_fall_latency(dut):
    """DL_Up must fall within 4 cycles of LinkUp dropping, at any cycle."""
    tb = FrpTb(dut, seed=201, budget=400_000)
    await tb.reset()
    for round_index in range(6):
        await tb.bring_up(limit=30_000)
        if round_index % 2:
            for n in range(8):
                tb.partner.send_tlp(tlpmod.mem_write(0x10000 + 256 * n, bytes(256)))
        await tb.cycles(tb.rng.randint(1, 300))
        tb.lphy.drop_link(tb.rng.randint(50, 400))
        await tb.wait_for(lambda: not tb.dl_up, 50, "DL_Up falling")
        await tb.cycles(2)
    worst = max(tb.dl_up_fall)
    tb.log.info("DL_Up fall after LinkUp drop: %s cycles, worst %d (limit %d)",
                tb.dl_up_fall, worst, DL_UP_FALL_MAX_CYCLES)
    assert len(tb.dl_up_fall) == 6
    assert worst <= DL_UP_FALL_MAX_CYCLES, f"DL_Up fell {worst} cycles after LinkUp"
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def block_reset_mid_traffic(dut):
    """Reset of the block alone with LinkUp held: link disable, then both restart."""
    tb = FrpTb(dut, seed=202, budget=300_000)
    await tb.reset()
    await tb.bring_up()
    await write_and_check(tb, EP_BAR32 + 0x100, 256)

    for n in range(32):
        tb.partner.send_tlp(tlpmod.mem_write(0x20000 + 256 * n, bytes([n]) * 256))
    traffic = [cocotb.start_soon(tb.axi.write(EP_BAR32 + 0x8000 + 512 * n, bytes([n]) * 512))
               for n in range(4)]
    await tb.cycles(60)
    events_before = len(tb.lphy.link_events)
    assert tb.lphy.link_up
    await tb.reset(cycles=20)
    for task in traffic:
        task.cancel()
    assert tb.lphy.link_up, "the LPHY model dropped LinkUp by itself"
    await tb.wait_for(lambda: any(e == "disable" for _, e in tb.lphy.link_events[events_before:]),
                      2000, "link disable after the block reset")
    await tb.wait_for(lambda: not tb.lphy.link_up, 400, "LinkUp low")
    await tb.bring_up(limit=30_000)
    tb.log.info("link came back at cycle %d", tb.cycle)

    # fresh traffic both ways after the restart
    await write_and_check(tb, EP_BAR32 + 0x200, 512)
    data = bytes(range(256))
    tb.partner.send_tlp(tlpmod.mem_write(0x40000, data))
    await tb.wait_for(lambda: tb.ram.read(0x40000, 256) == data, 5000, "inbound write after restart")
    tb.final_check()


@cocotb.test()
async def access_first_cycle_after_reset(dut):
    """AXI and APB accesses in the first cycle after reset, LinkUp low."""
    tb = FrpTb(dut, seed=203)
    tb.dut.rst_ni.value = 0
    await tb.cycles(10)
    tb.dut.rst_ni.value = 1
    tb.in_reset = False
    read_task = cocotb.start_soon(tb.axi.read(EP_BAR32, 4))
    write_task = cocotb.start_soon(tb.axi.write(EP_BAR32 + 64, bytes(4)))
    apb_task = cocotb.start_soon(tb.apb.read(0x000))
    start = tb.cycle
    await tb.wait_for(lambda: read_task.done() and write_task.done(), 200,
                      "AXI responses with DL_Up low")
    read = read_task.result()
    write = write_task.result()
    tb.log.info("responses after %d cycles: read %d, write %d", tb.cycle - start, read.resp, write.resp)
    assert read.resp == AXI_SLVERR, f"read answered {read.resp} with DL_Up low, expected SLVERR"
    assert write.resp == AXI_SLVERR, f"write answered {write.resp} with DL_Up low, expected SLVERR"
    await tb.wait_for(lambda: apb_task.done(), 100, "APB read")
    assert tb.partner.stats["rx_tlp"] == 0, "a TLP left the block before the link was up"

    # the block still comes up normally afterwards
    await tb.bring_up()
    await write_and_check(tb, EP_BAR32 + 0x300, 128)
    tb.final_check()


@cocotb.test()
async def link_up_at_reset_release(dut):
    """LinkUp already high as reset ends: the block must take the link down."""
    tb = FrpTb(dut, seed=204, link_up_at_reset=True)
    await tb.reset()
    await tb.wait_for(lambda: any(e == "disable" for _, e in tb.lphy.link_events), 2000,
                      "link disable with LinkUp high at reset")
    await tb.wait_for(lambda: not tb.lphy.link_up, 400, "LinkUp low")
    await tb.bring_up(limit=30_000)
    await write_and_check(tb, EP_BAR32 + 0x400, 256)
    tb.final_check()


@cocotb.test()
async def first_cycle_tlp_after_reset(dut):
    """A TLP beat arriving in the first cycle after reset is not delivered."""
    tb = FrpTb(dut, seed=205, link_up_at_reset=True)
    tb.dut.rst_ni.value = 0
    await tb.cycles(10)
    stray = tlpmod.mem_write(0x60000, bytes([0x5A] * 128))
    tb.dut.rst_ni.value = 1
    tb.in_reset = False
    tb.partner.send_raw_tlp(tb.partner.next_transmit_seq, stray)
    await RisingEdge(dut.clk_i)
    await tb.wait_for(lambda: any(e == "disable" for _, e in tb.lphy.link_events), 2000,
                      "link disable with LinkUp high at reset")
    await tb.bring_up(limit=30_000)
    await tb.cycles(200)
    assert tb.ram.read(0x60000, 128) != bytes([0x5A] * 128), "stray TLP reached memory"
    tb.final_check()
