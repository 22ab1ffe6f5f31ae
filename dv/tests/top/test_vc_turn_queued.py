# =============================================================================
# test_vc_turn_queued.py : VC turns kept while writes are queued
# =============================================================================

import cocotb

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR64
from frp_model import transaction as tl
from test_tl_env import pattern
from test_vc_env import TC_VC0, TC_VC1, VcTb, is_write, tc_of

WRITES = 10
WRITE_BYTES = 256
INFINITE_POSTED = {FC_P: (0, 0), FC_NP: (32, 32), FC_CPL: (0, 0)}
TURNS = ((1, 4), (4, 1), (6, 1), (1, 5))     # TLPs per turn, VC_ARB weight plus one
BASE = {TC_VC0: EP_BAR64, TC_VC1: EP_BAR64 + 0x8_0000}


def runs(order):
    """(vc, length) of each run of one VC in a list of VCs."""
    found = []
    for vc_index in order:
        if found and found[-1][0] == vc_index:
            found[-1][1] += 1
        else:
            found.append([vc_index, 1])
    return found


def run_errors(order, turns, queued):
    """Runs that break the turn rule while both VCs still have writes queued.

    A run may not exceed its VC's turn while the other VC has a write left,
    and a run that ends with its own VC's writes left must be exactly that
    long. The first run may be the rest of a turn that began
    before the LPHY took beats.
    """
    left = list(queued)
    errors = []
    for number, (vc_index, length) in enumerate(runs(order)):
        turn = turns[vc_index]
        other_left = left[1 - vc_index]
        left[vc_index] -= length
        if other_left and length > turn:
            errors.append(f"run {number} of VC{vc_index}: {length} TLPs, turn {turn}")
        if number and left[vc_index] and other_left and length != turn:
            errors.append(f"run {number} of VC{vc_index}: {length} TLPs with "
                          f"{left[vc_index]} left, turn {turn}")
    return errors


async def held_round(tb, turns, round_number):
    """Writes of both VCs queued behind an LPHY that takes nothing, then released."""
    await tb.set_vc_weights(*turns)
    tb.lphy.tx_rate = 0.0
    await tb.cycles(50)
    first = len(tb.partner_log)
    operations = []
    for n in range(WRITES):
        for axi_id, tc in enumerate((TC_VC0, TC_VC1)):
            address = BASE[tc] + 0x1000 * round_number + WRITE_BYTES * n
            operations.append(tb.axi_write(address, pattern(n + 17 * tc, WRITE_BYTES), tc=tc,
                                           awid=axi_id))
    await tb.wait_for(lambda: all(operation.is_set() for operation in operations), 20_000,
                      "B of every write")
    for operation in operations:
        assert operation.data.resp == tl.AXI_OKAY, f"write response {operation.data.resp}"
    assert len(tb.partner_log) == first, "TLPs reached the partner with the LPHY not ready"

    tb.lphy.tx_rate = 1.0
    await tb.wait_for(lambda: len(tb.partner_tlps(first)) >= 2 * WRITES, 20_000,
                      "every write at the partner")
    order = [0 if tc_of(raw) == TC_VC0 else 1 for _, raw in tb.partner_tlps(first, is_write)]
    text = "".join(str(vc_index) for vc_index in order)
    tb.log.info("turns %d:%d, VC order %s", *turns, text)
    return [f"turns {turns[0]}:{turns[1]}, order {text}: {error}"
            for error in run_errors(order, turns, (WRITES, WRITES))]


@cocotb.test()
async def vc_turn_kept_while_queued(dut):
    """Writes of both VCs held behind the LPHY: each VC sends its full turn while it has writes."""
    tb = VcTb(dut, seed=1741, budget=400_000, slave_backpressure=False, axi_backpressure=False,
              credits=INFINITE_POSTED, vc1_credits=INFINITE_POSTED)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on((1, 2, 3, 4, 5, 6, 7), (0,))
    errors = []
    for number, turns in enumerate(TURNS):
        errors += await held_round(tb, turns, number)
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()
    assert not errors, f"{len(errors)} runs break the turn rule: " + "; ".join(errors[:4])
