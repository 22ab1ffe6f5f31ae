# =============================================================================
# test_vc1_disable_in_flight.py : VC1 disable with a received TLP in flight
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_model import tlp as tlpmod
from frp_model import vc as vcmod
from test_tl_env import pattern
from test_vc_modes import start_negotiated
from test_vc_negotiation import INBOUND_VC0, INBOUND_VC1, VC0_TC, VC1_TC, settle

SLOTS = 4
POS_W = 5


def fields(signal, width):
    value = int(signal.value)
    return [(value >> (width * n)) & ((1 << width) - 1) for n in range(SLOTS)]


async def tlp_end_cycle(tb):
    """Cycle of the receive beat at the LPHY ports in which the next TLP ends."""
    dut = tb.dut
    start = None
    while True:
        await RisingEdge(dut.clk_i)
        if not int(dut.lphy_rx_valid_i.value):
            continue
        eops = fields(dut.lphy_rx_eop_i, 1)
        eop_pos = fields(dut.lphy_rx_eop_pos_i, POS_W)
        if start is None:
            sops = fields(dut.lphy_rx_sop_i, 1)
            sop_pos = fields(dut.lphy_rx_sop_pos_i, POS_W)
            dllps = fields(dut.lphy_rx_sop_dllp_i, 1)
            for n in range(SLOTS):
                if sops[n] and not dllps[n]:
                    start = sop_pos[n]
                    break
            if start is None:
                continue
            if any(eops[n] and eop_pos[n] > start for n in range(SLOTS)):
                return tb.cycle
        elif any(eops):
            return tb.cycle


async def write_cycle(tb):
    """Cycle of the next APB write access phase."""
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk_i)
        if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pwrite.value):
            return tb.cycle


async def disable_after_tlp(dut, seed, offset, tc, address):
    """Send one 16-byte write on a TC and clear vc1_en with its access phase offset cycles after its end beat."""
    tb, channel = await start_negotiated(dut, seed)
    await settle(tb)
    await tb.clear_errors()
    tb.hold_writes(True)

    # cycles from a register write call to its access phase
    ctrl = tb.cfg.tc_map().ctrl()
    access = cocotb.start_soon(write_cycle(tb))
    called = tb.cycle
    await tb.write_reg(vcmod.REG_VC_CTRL, ctrl)
    lead = await access - called

    # cycles from a send call to the end beat, with a VC0 write
    ended = cocotb.start_soon(tlp_end_cycle(tb))
    sent = tb.cycle
    tb.partner.send_tlp(tlpmod.mem_write(INBOUND_VC0 + 0x800, pattern(seed + 1, 16), tc=VC0_TC))
    latency = await ended - sent
    await tb.cycles(200)

    # the write under test, and the disable placed from both figures
    ended = cocotb.start_soon(tlp_end_cycle(tb))
    sent = tb.cycle
    tb.partner.send_tlp(tlpmod.mem_write(address, pattern(seed, 16), tc=tc))
    while tb.cycle < sent + latency + offset - lead:
        await RisingEdge(dut.clk_i)
    access = cocotb.start_soon(write_cycle(tb))
    await tb.disable_vc1()
    written = await access
    beat = await ended
    tb.log.info("TLP ends in cycle %d, VC_CTRL access phase in cycle %d (b + %d)",
                beat, written, written - beat)
    assert written - beat == offset, f"access phase at b + {written - beat}, wanted b + {offset}"
    return tb, channel


@cocotb.test()
async def vc1_disable_in_flight_early(dut):
    """A VC1 disable one cycle after a VC1 TLP's end beat gives VC_DISABLE and containment."""
    tb, _ = await disable_after_tlp(dut, 8301, 1, VC1_TC, INBOUND_VC1 + 0x100)
    await tb.wait_for(lambda: int(dut.contain_o.value), 200, "containment after the VC1 disable")


@cocotb.test()
async def vc1_disable_in_flight_checker(dut):
    """A VC1 disable eight cycles after a VC1 TLP's end beat gives VC_DISABLE and containment."""
    tb, _ = await disable_after_tlp(dut, 8302, 8, VC1_TC, INBOUND_VC1 + 0x200)
    await tb.wait_for(lambda: int(dut.contain_o.value), 200, "containment after the VC1 disable")


@cocotb.test()
async def vc1_disable_in_flight_queued(dut):
    """A VC1 disable thirteen cycles after a VC1 TLP's end beat gives VC_DISABLE and containment."""
    tb, _ = await disable_after_tlp(dut, 8303, 13, VC1_TC, INBOUND_VC1 + 0x300)
    await tb.wait_for(lambda: int(dut.contain_o.value), 200, "containment after the VC1 disable")


@cocotb.test()
async def vc1_disable_vc0_in_flight(dut):
    """A VC1 disable while only a VC0 TLP is in flight is an idle disable."""
    tb, _ = await disable_after_tlp(dut, 8304, 6, VC0_TC, INBOUND_VC0 + 0x400)
    await tb.cycles(300)
    assert not int(dut.contain_o.value), "a VC1 disable with only VC0 traffic started containment"
    disabled = await tb.error_count(vcmod.ERR_VC_DISABLE)
    assert disabled == 0, f"VC_DISABLE counted {disabled} times with no VC1 TLP received"
    status = await tb.vc_status()
    assert not status["ready"], f"VC_STATUS {status['value']:#x} after an idle disable"
