# =============================================================================
# test_ctm_completion_held.py : containment with inbound completions held off
# =============================================================================

import cocotb

from frp_env.lphy import LINK_RATE
from test_ctm_stream import (SlaveIds, checked_traffic, containment_span, fatal_error,
                             stream_tb_up, surprise_down)
from test_tl_env import pattern

READS = 8
READ_BYTES = 4096
READ_ADDRESS = 0x30_0000
HELD_CYCLES = 3                    # m_axi_rvalid high with m_axi_rready low before the trigger
QUIET_CYCLES = 2000                # wait for a stray completion after the restart


async def rready_held(tb, cycles, limit):
    """Wait until m_axi_rready has been low with m_axi_rvalid high for some cycles."""
    dut = tb.dut
    held = 0
    for _ in range(limit):
        await tb.cycles(1)
        if int(dut.m_axi_rvalid.value) and not int(dut.m_axi_rready.value):
            held += 1
            if held >= cycles:
                return
        else:
            held = 0
    raise AssertionError(f"m_axi_rready not held low against m_axi_rvalid for {cycles} cycles "
                         f"within {limit} cycles")


async def held_completion_containment(dut, seed, trigger):
    """Reads answered at once behind an LPHY that takes nothing, then containment."""
    tb, _, capture = await stream_tb_up(dut, seed)
    ids = SlaveIds(tb)
    tb.ram.read_if.r_channel.set_pause_generator(None)
    tb.ram.write(READ_ADDRESS, pattern(seed, READS * READ_BYTES))
    tb.lphy.tx_rate = 0.0
    await tb.cycles(50)
    first_ar = len(tb.m_ar)
    first_r = len(ids.m_r)
    first_tx = len(tb.tx_tlps)
    tags = [capture.send(READ_ADDRESS + READ_BYTES * n, READ_BYTES) for n in range(READS)]
    await rready_held(tb, HELD_CYCLES, 20_000)
    assert len(tb.tx_tlps) == first_tx, "TLPs sent with the LPHY not ready"

    before = ids.cycle
    await trigger(tb)
    await tb.wait_for(lambda: containment_span(ids, before)[0] is not None, 5000, "containment")
    tb.lphy.tx_rate = LINK_RATE
    await tb.wait_for(lambda: containment_span(ids, before)[1] is not None, 30_000, "containment end")
    rise, fall = containment_span(ids, before)

    # every R beat of the issued reads taken before the end, none sent on
    owed = sum(length + 1 for _, _, length, _ in tb.m_ar[first_ar:])
    taken = [cycle for cycle in ids.m_r[first_r:] if cycle < fall]
    assert owed, "no inbound read issued on the AXI master"
    assert len(taken) == owed, f"{len(taken)} R beats taken before the containment end, {owed} owed"

    await tb.bring_up(limit=60_000)
    await tb.cycles(QUIET_CYCLES)
    sent = [tag for tag in tags if capture.by_tag.get(tag)]
    assert not sent, f"completions of discarded reads reached the partner: tags {sent}"
    tb.log.info("%d R beats of %d reads taken, containment %d to %d", owed,
                len(tb.m_ar) - first_ar, rise, fall)
    await checked_traffic(tb, capture, seed)
    tb.final_check()


@cocotb.test()
async def ctm_completion_held_link_down(dut):
    """LinkUp lost while the bridge holds a completion beat the transmit queue cannot take."""
    await held_completion_containment(dut, 3661, surprise_down)


@cocotb.test()
async def ctm_completion_held_malformed(dut):
    """A Malformed TLP with LinkUp high while a completion beat is held off."""
    await held_completion_containment(dut, 3662, fatal_error)
