# =============================================================================
# test_np_wait.py : outbound reads held for credits while writes pass them
# =============================================================================

import cocotb

from frp_env.partner import DEFAULT_CREDITS, FC_NP
from frp_env.tb import EP_BAR32
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern
from test_tl_review2 import gate_credits

STAMP_RANGE = 4096
READS = 4
WRITES = 2600
WRITE_BYTES = 64
READ_BASE = EP_BAR32 + 0x1_0000
WRITE_BASE = EP_BAR32 + 0x4_0000


async def np_wait(dut, seed, more_writes):
    credits = dict(DEFAULT_CREDITS)
    credits[FC_NP] = (2, 2)
    tb = TlTb(dut, seed=seed, budget=400_000, slave_backpressure=False, credits=credits)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(seed & 0xFF)
    state = gate_credits(tb.partner, FC_NP)

    # The reads use up the partner's non-posted credits, and the last ones
    # wait at the head of the transmit queue while the writes are sent.
    reads = [READ_BASE + 0x1000 * n for n in range(READS)]
    read_tasks = [cocotb.start_soon(tb.axi.read(address, 64)) for address in reads]
    await tb.cycles(500)
    sent = len(tb.partner_log)

    async def write(n):
        address = WRITE_BASE + WRITE_BYTES * n
        data = pattern(n, WRITE_BYTES)
        tb.scoreboard.axi_slave_write(address, data)
        result = await tb.axi.write(address, data)
        assert result.resp == tl.AXI_OKAY, f"write {address:#x}: response {result.resp}"

    writes = [cocotb.start_soon(write(n)) for n in range(WRITES)]
    for task in writes:
        await task
    await tb.wait_for(lambda: len(tb.partner_log) >= sent + WRITES, 50_000,
                      "the writes at the partner")
    assert WRITES > STAMP_RANGE // 2, "too few writes pass the waiting reads"
    returned = [a for a, task in zip(reads, read_tasks) if task.done()]
    assert len(returned) < READS, "no read waited for non-posted credits"

    state["withhold"] = False
    if more_writes:
        later = [cocotb.start_soon(write(WRITES + n)) for n in range(200)]
    for address, task in zip(reads, read_tasks):
        await tb.wait_for(task.done, 20_000, f"the read of {address:#x} after the credits return")
        result = task.result()
        assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(address, 64), \
            f"read {address:#x}: response {result.resp} or data differs"
    if more_writes:
        for task in later:
            await task
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def np_held_writes_stop(dut):
    """Reads held by withheld NP credits while 2,600 writes are sent, then credits return."""
    await np_wait(dut, 3701, more_writes=False)


@cocotb.test()
async def np_held_writes_continue(dut):
    """The same with writes still being sent after the credits return."""
    await np_wait(dut, 3702, more_writes=True)
