# =============================================================================
# test_tl_messages.py : INTx, error and PME messages from the partner
# =============================================================================

import cocotb

from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern

INTX, PME, CONTAIN = 0, 1, 2


async def send_and_wait(tb, raw, predicate, what, limit=5000):
    tb.partner.send_tlp(raw)
    await tb.wait_for(predicate, limit, what)


@cocotb.test()
async def intx_messages(dut):
    """Assert and Deassert_INTx per pin, after the B of every earlier posted write."""
    tb = TlTb(dut, seed=601, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    expected = 0
    for pin in range(4):
        # an earlier write whose B is held
        tb.hold_b(True)
        first_b = len(tb.m_b)
        first_aw = len(tb.m_aw)
        tb.partner.send_tlp(tlpmod.mem_write(0x3_0000 + 0x1000 * pin, pattern(pin, 256)))
        tb.partner.send_tlp(tl.message(tl.MSG_ASSERT_INTA + pin, tl.MSG_ROUTE_LOCAL))
        await tb.wait_for(lambda: len(tb.m_aw) > first_aw and not tb.partner.tl_queue, 5000, "write on AXI")
        await tb.cycles(400)
        assert int(dut.intx_o.value) == expected, "INTx changed before the earlier write had its B"
        tb.hold_b(False)
        expected |= 1 << pin
        await tb.wait_for(lambda: tb.level(INTX) == expected, 5000, f"INT{'ABCD'[pin]} asserted")
        rise = [c for c, levels in tb.levels if levels[INTX] == expected][0]
        assert len(tb.m_b) > first_b and tb.m_b[first_b] <= rise, "INTx rose before the write's B"
        assert await tb.read_reg(tl.REG_INTX_STATUS) == expected
    for pin in (2, 0, 3, 1):
        expected &= ~(1 << pin)
        await send_and_wait(tb, tl.message(tl.MSG_DEASSERT_INTA + pin, tl.MSG_ROUTE_LOCAL),
                            lambda: int(dut.intx_o.value) == expected, f"INT{'ABCD'[pin]} deasserted")
        assert await tb.read_reg(tl.REG_INTX_STATUS) == expected

    # the levels clear when DL_Up falls
    await send_and_wait(tb, tl.message(tl.MSG_ASSERT_INTA + 2, tl.MSG_ROUTE_LOCAL),
                        lambda: int(dut.intx_o.value) == 4, "INTC asserted")
    tb.lphy.drop_link(300)
    await tb.wait_for(lambda: not tb.dl_up, 50, "DL_Up falling")
    await tb.cycles(4)
    assert int(dut.intx_o.value) == 0, "INTx stayed asserted after DL_Up fell"
    await tb.bring_up(limit=40_000)
    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def error_messages(dut):
    """ERR_COR, ERR_NONFATAL and ERR_FATAL set root status and the error outputs."""
    tb = TlTb(dut, seed=602, budget=100_000)
    await tb.reset()
    await tb.bring_up()
    cases = ((tl.MSG_ERR_COR, 0, tl.ERR_MSG_COR, "err_cor_o"),
             (tl.MSG_ERR_NONFATAL, 1, tl.ERR_MSG_NONFATAL, "err_nonfatal_o"),
             (tl.MSG_ERR_FATAL, 2, tl.ERR_MSG_FATAL, "err_fatal_o"))
    for code, bit, error, output in cases:
        await send_and_wait(tb, tl.message(code, tl.MSG_ROUTE_RC),
                            lambda: int(getattr(dut, output).value) == 1, output)
        root = await tb.read_reg(tl.REG_ROOT_STATUS)
        assert root & (1 << bit), f"ROOT_STATUS {root:#x} misses bit {bit}"
        status = await tb.read_reg(tl.REG_ERR_STATUS)
        assert status & (1 << error), f"ERR_STATUS {status:#x} misses error {error}"
        assert await tb.read_reg(tl.REG_ERR_COUNT + 4 * error) == 1
    assert int(dut.contain_o.value) == 0, "ERR_FATAL started containment while not enabled"
    assert tb.dl_up, "DL_Up fell on an error message"

    # write-1-to-clear
    await tb.write_reg(tl.REG_ROOT_STATUS, 0x7)
    await tb.write_reg(tl.REG_ERR_STATUS, (1 << tl.ERR_MSG_COR) | (1 << tl.ERR_MSG_NONFATAL)
                       | (1 << tl.ERR_MSG_FATAL))
    await tb.cycles(2)
    assert await tb.read_reg(tl.REG_ROOT_STATUS) == 0
    assert not int(dut.err_cor_o.value) and not int(dut.err_nonfatal_o.value) \
        and not int(dut.err_fatal_o.value), "error outputs stayed high after the clear"

    # with containment enabled, ERR_FATAL starts it
    await tb.set_ctrl(fatal_msg_contain=True)
    tb.partner.send_tlp(tl.message(tl.MSG_ERR_FATAL, tl.MSG_ROUTE_RC))
    await tb.wait_for(lambda: int(dut.contain_o.value), 5000, "containment on ERR_FATAL")
    await tb.wait_for(lambda: not tb.dl_up, 10, "DL_Up falling in containment")
    await tb.bring_up(limit=60_000)
    tb.scoreboard.checks += 1
    tb.final_check()


@cocotb.test()
async def pme_message(dut):
    """PM_PME sets PME status and pme_o until software clears it."""
    tb = TlTb(dut, seed=603, budget=100_000)
    await tb.reset()
    await tb.bring_up()
    assert int(dut.pme_o.value) == 0
    await send_and_wait(tb, tl.message(tl.MSG_PM_PME, tl.MSG_ROUTE_RC),
                        lambda: int(dut.pme_o.value) == 1, "pme_o")
    assert await tb.read_reg(tl.REG_PME_STATUS) == 1
    await tb.write_reg(tl.REG_PME_STATUS, 1)
    await tb.cycles(3)
    assert int(dut.pme_o.value) == 0, "pme_o stayed high after the clear"
    assert await tb.read_reg(tl.REG_PME_STATUS) == 0
    tb.scoreboard.checks += 1
    tb.final_check()
