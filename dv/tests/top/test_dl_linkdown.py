# =============================================================================
# test_dl_linkdown.py : LinkUp loss, block reset and first-cycle access
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32, FrpTb
from frp_model.config import DL_UP_FALL_MAX_CYCLES
from frp_model import link_control, tlp as tlpmod

AXI_OKAY = 0
AXI_SLVERR = 2

# Leaving reset with LinkUp high
RELEASE_EDGES = 2                  # rst_ni rising to the synchronized release
DISABLE_EDGES = 1                  # first cycle out of reset to link-disable loaded


async def write_and_check(tb, address, size):
    data = bytes((address * 3 + k) & 0xFF for k in range(size))
    tb.scoreboard.axi_slave_write(address, data)
    write = await tb.axi.write(address, data)
    assert write.resp == AXI_OKAY, f"write response {write.resp}"
    read = await tb.axi.read(address, size)
    assert read.resp == AXI_OKAY and read.data == data, "read back differs"


def check_disable_at_release(tb, what):
    """Link-disable rises at once after the last reset release.

    R is the first cycle in which the LPHY model sampled rst_ni high. The
    release takes effect two edges after rst_ni rises, at edge R + 1
    (Interface Specification, section 1). Leaving reset with LinkUp high
    then raises link-disable at once (section 3.3), so it is loaded at edge
    R + 2 and read high after edge R + 3 at the latest. A level read at R
    still comes from the reset.
    """
    released = tb.lphy.releases[-1]
    bound = released - 1 + RELEASE_EDGES + DISABLE_EDGES + link_control.READ_EDGES
    rises = [cycle for cycle, event in tb.lphy.link_events
             if event == "disable" and cycle >= released]
    tb.log.info("%s: rst_ni sampled high at cycle %d, link-disable rises %s, bound %d",
                what, released, rises, bound)
    assert rises, f"{what}: no link-disable after the release at cycle {released}"
    assert released < rises[0] <= bound, \
        f"{what}: link-disable read high at cycle {rises[0]}, expected from {released + 1} to {bound}"
    tb.scoreboard.checks += 1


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
    check_disable_at_release(tb, "LinkUp high at reset")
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
    check_disable_at_release(tb, "TLP in the first cycle")
    await tb.bring_up(limit=30_000)
    await tb.cycles(200)
    assert tb.ram.read(0x60000, 128) != bytes([0x5A] * 128), "stray TLP reached memory"
    tb.final_check()
