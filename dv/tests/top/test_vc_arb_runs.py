# =============================================================================
# test_vc_arb_runs.py : run lengths of the transmit VC arbiter
# =============================================================================

import cocotb

from frp_env.lphy import LINK_RATE
from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR64
from frp_model import transaction as tl
from frp_model import vc
from test_tl_env import pattern
from test_vc_env import TC_VC0, TC_VC1, VC0, VC1, VcTb, wait_all

INFINITE_POSTED = {FC_P: (0, 0), FC_NP: (32, 32), FC_CPL: (0, 0)}
WRITES = 10
WRITE_BYTES = 256
VC1_BASE = EP_BAR64 + 0x8_0000

# VC_ARB field values (vc0_weight, vc1_weight)
ARB_FIELDS = ((2, 2), (0, 3), (3, 0), (5, 0), (0, 4))
WRITE_KINDS = ((0b010, 0), (0b011, 0))
SETTLING_RUNS = 2


def run_errors(order, tlps, what):
    """Breaks of the weighted round robin in an order of VCs sent.

    While the other VC has a write queued, a VC's run is exactly its
    TLPs per round, or shorter only when its own queue empties. The
    first two runs are only held to the bound, because the arbiter may
    choose them while the writes are still arriving.
    """
    errors = []
    left = {VC0: WRITES, VC1: WRITES}
    runs = []
    for channel in order:
        if runs and runs[-1][0] == channel:
            runs[-1][1] += 1
        else:
            runs.append([channel, 1])
    for index, (channel, length) in enumerate(runs):
        other = 1 - channel
        before = left[channel]
        left[channel] -= length
        if not left[other] and index >= SETTLING_RUNS:
            continue
        if length > tlps[channel]:
            errors.append(f"{what}: run {index} of {length} on VC{channel}, "
                          f"at most {tlps[channel]} per round")
        elif index >= SETTLING_RUNS and left[channel] and length != tlps[channel]:
            errors.append(f"{what}: run {index} of {length} on VC{channel} with {before} queued "
                          f"and VC{other} waiting, expected {tlps[channel]}")
    return errors


@cocotb.test()
async def vc_arb_full_runs(dut):
    """With both VCs loaded and unblocked, each VC sends exactly its VC_ARB weight + 1 TLPs a turn."""
    tb = VcTb(dut, seed=791, budget=400_000, slave_backpressure=False, axi_backpressure=False,
              credits=INFINITE_POSTED, vc1_credits=INFINITE_POSTED)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()

    for number, (vc0_field, vc1_field) in enumerate(ARB_FIELDS):
        arb = vc0_field << vc.VC_ARB_VC0_SHIFT | vc1_field << vc.VC_ARB_VC1_SHIFT
        tlps = dict(zip((VC0, VC1), vc.weights(arb)))
        what = f"VC_ARB {vc0_field}:{vc1_field}"
        await tb.quiesce()
        await tb.write_reg(vc.REG_VC_ARB, arb)

        # both queues loaded behind a stopped transmit side
        tb.lphy.tx_rate = 0.0
        await tb.cycles(4)
        first = len(tb.vc_log["out_tlps"])
        writes = []
        for n in range(WRITES):
            for channel, tc, base in ((VC0, TC_VC0, EP_BAR64), (VC1, TC_VC1, VC1_BASE)):
                address = base + 0x1000 * number + WRITE_BYTES * n
                data = pattern(7 * number + n + 40 * channel, WRITE_BYTES)
                writes.append(tb.axi_write(address, data, tc=tc, awid=vc.AXI_ID[channel]))
        tasks = [cocotb.start_soon(operation.wait()) for operation in writes]
        await wait_all(tb, tasks, 20_000, f"{what}: B of the queued writes")
        for operation in writes:
            assert operation.data.resp == tl.AXI_OKAY, f"{what}: write got {operation.data.resp}"
        assert len(tb.vc_log["out_tlps"]) == first, f"{what}: a TLP left with the transmit side stopped"

        tb.lphy.tx_rate = LINK_RATE
        await tb.wait_for(lambda: sum(1 for _, _, kind in tb.vc_log["out_tlps"][first:]
                                      if kind in WRITE_KINDS) >= 2 * WRITES, 20_000,
                          f"{what}: writes at the partner")
        order = [tb.cfg.vc_of(tc) for _, tc, kind in tb.vc_log["out_tlps"][first:]
                 if kind in WRITE_KINDS][:2 * WRITES]
        tb.log.info("%s: VC order %s", what, "".join(str(channel) for channel in order))
        tb.scoreboard.errors.extend(run_errors(order, tlps, what))
        tb.scoreboard.checks += 1

    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()
