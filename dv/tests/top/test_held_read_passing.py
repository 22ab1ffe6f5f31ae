# =============================================================================
# test_held_read_passing.py : complete reads pass a held read of another ID
# =============================================================================

import cocotb

from frp_env.tb import EP_BAR32
from frp_model import outcomes
from frp_model import tlp as tlpmod
from test_cpl_ring_hold import legal_completions, send_all
from test_tl_env import TlTb
from test_tl_review import held_reads

BUDGET = 40_000
HOLD_CYCLES = 850
PASS_LIMIT = 200

A_ADDRESS = EP_BAR32 + 0x1000
B_ADDRESS = EP_BAR32 + 0x2000
C_ADDRESS = EP_BAR32 + 0x3000


async def answer(tb, held, address):
    """Answer the held read whose first byte is address, on the RCB."""
    await tb.wait_for(lambda: any(tlpmod.requested_bytes(head)[0] == address for _, head in held),
                      2_000, f"the read of {address:#x} at the partner")
    head = next(head for _, head in held if tlpmod.requested_bytes(head)[0] == address)
    send_all(tb, legal_completions(tb, head))


@cocotb.test()
async def held_read_passed_by_other_id(dut):
    """A read of ID 2 returns while an older read of ID 1 waits with a later ID 1 read held behind it."""
    tb = TlTb(dut, seed=1407, budget=BUDGET, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(61)
    held = held_reads(tb)
    want, _ = outcomes.read_response(tlpmod.CPL_SC, False, False)

    start = tb.cycle
    read_a = cocotb.start_soon(tb.axi.read(A_ADDRESS, 256, arid=1))
    await tb.cycles(20)
    read_b = cocotb.start_soon(tb.axi.read(B_ADDRESS, 256, arid=2))
    read_c = cocotb.start_soon(tb.axi.read(C_ADDRESS, 128, arid=1))

    await answer(tb, held, B_ADDRESS)
    await answer(tb, held, C_ADDRESS)
    await tb.wait_for(lambda: read_b.done(), PASS_LIMIT, "the ID 2 read while the ID 1 read waits")
    b_cycle = tb.cycle - start
    assert not read_a.done(), "the ID 1 read returned before its completion"
    assert not read_c.done(), "the later ID 1 read returned ahead of the older one"

    await tb.cycles(HOLD_CYCLES - (tb.cycle - start))
    assert not read_c.done(), "the later ID 1 read returned ahead of the older one"
    await answer(tb, held, A_ADDRESS)
    await tb.wait_for(lambda: read_a.done() and read_c.done(), 2_000, "both ID 1 reads")

    for task, address, length in ((read_a, A_ADDRESS, 256), (read_b, B_ADDRESS, 256),
                                  (read_c, C_ADDRESS, 128)):
        result = task.result()
        assert result.resp == want, f"read of {address:#x} response {int(result.resp)}"
        assert result.data == tb.endpoint_bytes(address, length), f"read of {address:#x} data differs"
        tb.scoreboard.checks += 1
    ids = [rid for _, rid, _ in tb.s_r_last]
    assert ids == [2, 1, 1], f"last R beats in ID order {ids}"
    tb.log.info("ID 2 read returned %d cycles after the first AR", b_cycle)
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()
