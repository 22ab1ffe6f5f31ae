# =============================================================================
# test_ctm_read_held.py : containment bound with inbound R data held
# =============================================================================

import cocotb

from frp_model import containment
from test_ctm_stream import (SlaveIds, check_bound, checked_traffic, containment_bound,
                             containment_span, stream_tb_up)
from test_tl_env import hold, pattern

SEED = 3631
READ_ADDRESS = 0x20_0000
READ_BYTES = 512
HOLD_CYCLES = (3000, 4000, 5000)   # m_axi R held this long after the inbound AR
QUIET_CYCLES = 2000                # wait for a stray completion after the restart


async def held_read_round(tb, ids, capture, hold_cycles):
    """One inbound read, LinkUp lost after its AR, its R beats held into containment."""
    ram = tb.ram
    ram.write(READ_ADDRESS, pattern(hold_cycles, READ_BYTES))
    r_channel = ram.read_if.r_channel
    r_channel.set_pause_generator(hold())

    # the read issued, then a surprise LinkUp loss in DL_Active
    issued = len(tb.m_ar)
    first_tx = len(tb.tx_tlps)
    before = ids.cycle
    tag = capture.send(READ_ADDRESS, READ_BYTES)
    await tb.wait_for(lambda: len(tb.m_ar) > issued, 5000, "the inbound AR")
    assert tb.dl_up and tb.partner.state == "DL_Active", "link not in DL_Active at the inbound AR"
    ar_cycle = ids.cycle
    tb.lphy.drop_link(300)
    await tb.wait_for(lambda: containment_span(ids, before)[0] is not None, 5000, "containment")

    # R offered again only after the hold, all at once
    await tb.cycles(hold_cycles)
    released = ids.cycle
    r_channel.set_pause_generator(None)
    r_channel.pause = False
    await tb.wait_for(lambda: containment_span(ids, before)[1] is not None, 20_000, "containment end")
    rise, fall = containment_span(ids, before)
    beats = sum(length + 1 for _, _, length, _ in tb.m_ar[issued:])
    reads = len(tb.m_ar) - issued

    bound = containment_bound(ids, rise, fall)
    early = [c for c in ids.m_r if ar_cycle <= c < released]
    taken = [c for c in ids.m_r if ar_cycle <= c]
    assert not early, f"R beats taken at {early[:4]} while the fabric held them"
    assert len(taken) == beats, f"{len(taken)} R beats taken on the AXI master, {beats} owed"
    assert taken[-1] < fall, f"last R beat at {taken[-1]}, containment ended at {fall}"
    assert rise <= bound.link_low < bound.last_r == bound.t0, \
        f"T0 {bound.t0} not set by the last R beat {bound.last_r} (LinkUp low {bound.link_low})"
    assert bound.t0 - bound.link_low > containment.END_MAX_CYCLES, \
        f"last R beat only {bound.t0 - bound.link_low} cycles after LinkUp low"
    assert bound.owed == 0 and bound.late == 0, f"W {bound.owed} and L {bound.late}, no slave traffic sent"
    check_bound(tb, bound, f"containment_end_read_held_{hold_cycles}")

    # restart, then no completion of the discarded data on the link
    await tb.bring_up(limit=60_000)
    await tb.cycles(QUIET_CYCLES)
    assert tag not in capture.by_tag, f"completion for the discarded read reached the partner: tag {tag}"
    sent = tb.tx_tlps[first_tx:]
    assert not sent, f"{len(sent)} TLPs sent on the link after the inbound read, first at {sent[0][0]}"
    tb.log.info("R held %d cycles: AR %d, containment %d to %d, LinkUp low %d, %d R beats of %d reads "
                "taken %d to %d, T0 %d, end %d cycles after T0, bound %d, %d after LinkUp low",
                hold_cycles, ar_cycle, rise, fall, bound.link_low, beats, reads, taken[0], taken[-1],
                bound.t0, bound.fall - bound.t0, bound.deadline - bound.t0, fall - bound.link_low)


@cocotb.test()
async def ctm_read_held_r(dut):
    """Inbound R data held 3,000 to 5,000 cycles into containment: the bound from its last beat."""
    tb, _, capture = await stream_tb_up(dut, SEED)
    ids = SlaveIds(tb)
    for hold_cycles in HOLD_CYCLES:
        await held_read_round(tb, ids, capture, hold_cycles)
    await checked_traffic(tb, capture, SEED)
    tb.final_check()
