# =============================================================================
# test_ecam_top.py : ECAM window at the top of the address space
# =============================================================================

import cocotb

from test_window_edges import MIB, TOP, Burst, WindowTb, expect, finish, run_group, short

ECAM_TOP_BASE = TOP - MIB

# address, expected window, note
TOP_ADDRESSES = (
    (ECAM_TOP_BASE,           "cfg", "device 0 function 0 register 0x000"),
    (ECAM_TOP_BASE + 0x8A10C, "cfg", "device 17 function 2 register 0x10C"),
    (TOP - 4,                 "cfg", "device 31 function 7 register 0xFFC, last DW below 2^64"),
    (ECAM_TOP_BASE - 4,       None,  "last DW below the ECAM base"),
)


@cocotb.test()
async def ecam_window_at_top(dut):
    """One-bus ECAM window whose end is exactly 2^64, secondary bus 0.

    Single-DW reads and writes at its base, inside it and at its last DW
    must be Type 0 configuration requests answered by their completions,
    and a DW just below the base must get DECERR.
    """
    tb = WindowTb(dut, seed=1311, budget=400_000, axi_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    await tb.program(ecam_base=ECAM_TOP_BASE, ecam_buses=1, secondary_bus=0)

    # Traffic starts well after the last register write, because the Register
    # Map (section 1) owes no outcome to a request next to a write of its window.
    await tb.cycles(16)

    # bursts and the model's outcome
    bursts = []
    for write in (False, True):
        for address, window, note in TOP_ADDRESSES:
            burst = expect(tb.cfg, Burst(write, address, 1, 2, note=note))
            kinds = {request.kind for request in burst.requests}
            wanted = set() if window is None else {"CfgWr0" if write else "CfgRd0"}
            if burst.window != window or kinds != wanted:
                raise AssertionError(f"the model decodes {burst.describe()} to {burst.window} "
                                     f"with {sorted(kinds)}, the test expects {window}")
            bursts.append(burst)

    # each alone, then all at once
    errors = []
    for burst in bursts:
        tb.log.info("%s: expected response %d, %s", burst.describe(), burst.response,
                    [short(r) for r in burst.requests])
        await run_group(tb, [burst], errors)
    again = [expect(tb.cfg, Burst(b.write, b.address, 1, 2, note=b.note + ", in a group"))
             for b in bursts]
    await run_group(tb, again, errors)
    tb.cover["ecam_top_requests"] += sum(len(b.requests) for b in bursts + again)
    finish(tb, errors)
