# =============================================================================
# test_reduced_size.py : the top at the reduced receive buffer sizes
# =============================================================================

import cocotb

from frp_env.partner import FC_P
from frp_env.sizes import FULL_SIZES, reduced_sizes
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import Config, advertisement
from test_tl_closure import CONTAIN
from test_tl_env import TlTb, pattern
from test_tl_gaps import wait_queue_steady
from test_tl_mixed import both_ways

SIZES = reduced_sizes()
ADVERTISED = advertisement(SIZES["PQ_HDRS"], SIZES["PQ_BYTES"], SIZES["NPQ_HDRS"])


async def posted_limit(tb):
    """Posted writes behind a held AXI master stop at the reduced header credits."""
    partner = tb.partner
    headers = ADVERTISED[FC_P][0]
    count = headers + 24
    tb.hold_writes(True)
    for n in range(count):
        partner.send_tlp(tlpmod.mem_write(0x40_0000 + 0x100 * n, pattern(n, 4)))
    await wait_queue_steady(tb)
    sent = count - len(partner.tl_queue)
    tb.log.info("posted writes sent behind the held master: %d, header credits %d", sent, headers)
    assert partner.tl_queue, "every write was sent, the credits never stopped the partner"
    assert headers <= sent < FULL_SIZES["PQ_HDRS"], \
        f"{sent} writes sent for {headers} posted header credits"
    overflow = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_RX_OVERFLOW)
    assert overflow == 0, f"RX_OVERFLOW counted {overflow} within the credits"
    tb.hold_writes(False)
    await tb.wait_for(tb.inbound_done, 20_000, "the held writes on AXI")
    tb.scoreboard.check_inbound_writes()


async def completion_ring(tb):
    """Reads of three times the reduced completion ring at once, checked against the endpoint."""
    tb.fill_endpoint(4403)
    size = 2048
    addresses = [EP_BAR32 + 0x1_0000 + size * n for n in range(3 * SIZES["CPL_RING_BYTES"] // size)]
    reads = [cocotb.start_soon(tb.axi.read(address, size)) for address in addresses]
    for address, task in zip(addresses, reads):
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, size), f"read {address:#x}: data differs"


async def surprise_down(tb):
    """LinkUp drop: containment, then the link and the advertisement come back."""
    await tb.quiesce()
    tb.lphy.drop_link(300)
    await tb.wait_for(lambda: tb.level(CONTAIN), 2000, "containment after the LinkUp drop")
    await tb.wait_for(lambda: not tb.level(CONTAIN), 20_000, "containment end")
    await tb.bring_up(limit=60_000)


@cocotb.test()
async def reduced_size_traffic(dut):
    """Bring-up, posted limit, completion ring, traffic both ways with Naks, containment, traffic."""
    assert advertisement(FULL_SIZES["PQ_HDRS"], FULL_SIZES["PQ_BYTES"],
                         FULL_SIZES["NPQ_HDRS"]) == Config().advertised
    tb = TlTb(dut, seed=4401, budget=600_000)
    tb.cfg.advertised = dict(ADVERTISED)
    tb.partner.expected_block_credits = dict(ADVERTISED)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    assert partner.block_fc == ADVERTISED, f"InitFC {partner.block_fc}, model {ADVERTISED}"

    await posted_limit(tb)
    await completion_ring(tb)

    # a bad LCRC each way
    partner.corrupt_next_tlps = 1
    partner.rx_tlp_error_rate = 0.02
    await both_ways(tb, 60, 4401)
    partner.rx_tlp_error_rate = 0.0
    assert partner.stats["rx_nak"] >= 1, "the block did not Nak the bad TLP"
    assert partner.stats["tx_NAK"] >= 1, "the partner did not Nak a TLP of the block"

    first = tb.cycle
    await surprise_down(tb)
    assert partner.block_fc == ADVERTISED, f"InitFC after containment {partner.block_fc}"
    await both_ways(tb, 30, 4402)
    tb.log.info("traffic before containment to cycle %d, end at cycle %d, partner %s",
                first, tb.cycle, dict(partner.stats))
    tb.final_check()
