# =============================================================================
# test_reduced_cpl_burst.py : completion burst at the reduced header queue
# =============================================================================

import cocotb

from frp_env.sizes import reduced_sizes
from frp_env.tb import EP_BAR32
from frp_model.config import advertisement
from test_cpl_ring_hold import (answer_from, check_quiet, check_reads, log_errors, start_reads,
                                straddle_address, wait_steady)
from test_tl_env import TlTb
from test_tl_review import held_reads

SIZES = reduced_sizes()
OWED_R_BEATS = 448
ADVERTISED = advertisement(SIZES["PQ_HDRS"], SIZES["PQ_BYTES"], SIZES["NPQ_HDRS"])
READS = 256
READ_BYTES = 8


@cocotb.test()
async def reduced_completion_burst(dut):
    """256 straddling reads held, then answered back to back with two one-DW completions each."""
    tb = TlTb(dut, seed=4411, budget=60_000, slave_backpressure=False)
    tb.cfg.advertised = dict(ADVERTISED)
    tb.partner.expected_block_credits = dict(ADVERTISED)
    await tb.reset()
    await tb.bring_up()
    assert tb.partner.block_fc == ADVERTISED, f"InitFC {tb.partner.block_fc}, model {ADVERTISED}"
    tb.fill_endpoint(4413)

    held = held_reads(tb)
    before = await tb.error_counts()
    spans = [(straddle_address(EP_BAR32, n), READ_BYTES) for n in range(READS)]
    reads = start_reads(tb, spans, 0, size=2)
    issued = await wait_steady(tb, lambda: len(held), 300, 20_000, "reads at the partner")

    # The held reads must be as many as the owed R beats admit (Interface
    # Specification, section 5.4), the largest burst of one-DW completions
    # that legal traffic can send
    tb.log.info("%d reads held, %d completions in the first burst from cycle %d, %d completion headers",
                issued, 2 * issued, tb.cycle, SIZES["CPLQ_HDRS"])
    assert 2 * issued == OWED_R_BEATS, f"only {issued} reads issued before the burst"

    # every held read answered at once, the rest on arrival
    counts = []
    answerer = cocotb.start_soon(answer_from(tb, held, 0, counts))
    try:
        await check_reads(tb, reads, 20_000, "straddling reads at the reduced size")
    except AssertionError:
        await log_errors(tb, before)
        raise
    answerer.cancel()
    assert counts == [2] * READS, f"{sum(counts)} completions for {len(counts)} reads"
    tb.log.info("all %d reads returned by cycle %d", READS, tb.cycle)

    await check_quiet(tb, before)
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()
