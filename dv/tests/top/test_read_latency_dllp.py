# =============================================================================
# test_read_latency_dllp.py : 3-DW read latency beside flow control DLLPs
# =============================================================================

import collections

import cocotb

from frp_env.tb import EP_BAR32
from frp_model import transaction as tl
from frp_model.config import READ_TO_PHY_MAX_CYCLES
from test_tl_env import tlp_kind
from test_vc_env import VcTb

REG_UPDFC_INTERVAL = 0x030
UPDFC_INTERVAL = 24
READS = 120


async def latency_at_random_phases(dut, seed, vc1):
    tb = VcTb(dut, seed=seed, budget=200_000, slave_backpressure=False, axi_backpressure=False,
              tx_rate=1.0)
    rng = tb.rng
    await tb.reset()
    await tb.write_reg(REG_UPDFC_INTERVAL, UPDFC_INTERVAL)
    await tb.bring_up()
    if vc1:
        await tb.vc1_on()
    tb.fill_endpoint(3)

    # Each read starts once the partner holds the Ack of the previous
    # completion, at a random phase of the UpdateFC timer.
    samples = []
    for n in range(READS):
        await tb.quiesce()
        await tb.cycles(rng.randrange(2 * UPDFC_INTERVAL))
        first_ar = len(tb.s_ar)
        first_tx = len(tb.tx_tlps)
        address = EP_BAR32 + 0x100 * (n % 64) + 4 * rng.randrange(32)
        result = await tb.axi.read(address, 4)
        assert result.resp == tl.AXI_OKAY, f"read {n} at {address:#x} got {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 4), f"read {n} at {address:#x}: data"
        sent = [cycle for cycle, dw0 in tb.tx_tlps[first_tx:] if tlp_kind(dw0) == (0, 0)]
        assert sent, f"read {n}: the read TLP was not seen on the LPHY"
        samples.append(sent[0] - tb.s_ar[first_ar][0])

    histogram = dict(sorted(collections.Counter(samples).items()))
    slow = sum(1 for cycles in samples if cycles > READ_TO_PHY_MAX_CYCLES)
    tb.log.info("read latency with VC1 %s: %s cycles (count)", "enabled" if vc1 else "disabled",
                histogram)
    if slow:
        tb.scoreboard.error(f"{slow} of {READS} 3-DW reads took more than "
                            f"{READ_TO_PHY_MAX_CYCLES} cycles to the LPHY, worst {max(samples)}")
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def read_latency_updatefc_vc0(dut):
    """A 3-DW read reaches the LPHY within 10 cycles of its AR at any UpdateFC phase, VC1 disabled."""
    await latency_at_random_phases(dut, 811, vc1=False)


@cocotb.test()
async def read_latency_updatefc_vc1(dut):
    """The same with VC1 negotiated, so both VCs send UpdateFCs."""
    await latency_at_random_phases(dut, 812, vc1=True)
