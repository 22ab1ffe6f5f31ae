# =============================================================================
# test_cpl_ring_hold.py : a split read held while the completion ring laps
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32, WatchdogExpired
from frp_model import outcomes
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb
from test_tl_review import EP_ID, held_reads

CONTAIN = 2
BUDGET = 60_000

STRADDLE_OFFSET = 60
STRADDLE_BYTES = 8
FIRST_READS = 256
LARGE_READS = 5
LARGE_BYTES = 4096
LATER_READS = 128

FIRST_BASE = EP_BAR32
LARGE_BASE = EP_BAR32 + 0x1_0000
LATER_BASE = EP_BAR32 + 0x2_0000

QUIET_ERRORS = (tl.ERR_RX_OVERFLOW, tl.ERR_MALFORMED, tl.ERR_CPL_TIMEOUT, tl.ERR_UNEXP_CPL)


# =============================================================================
# Partner side
# =============================================================================

def straddle_address(base, n):
    """The nth 64-byte block end, skipping every eighth so that no read crosses an MRRS boundary."""
    return base + 0x40 * (n + n // 7) + STRADDLE_OFFSET


def legal_completions(tb, head, chunk=64):
    """Completions of a memory read on the RCB, each checked against the model's rules."""
    completions = tl.completions_for_read(head, tb.endpoint_bytes, EP_ID, chunk=chunk)
    wanted = tlpmod.requested_bytes(head)
    remaining, next_byte = len(wanted), wanted[0]
    for raw in completions:
        completion = tlpmod.decode(raw)
        reason = outcomes.completion_rule_break(completion, "mem_read", remaining, next_byte)
        assert reason is None, f"stimulus breaks the completion rules ({reason})"
        carried = min(remaining, 4 * completion.dw_length - (completion.lower_address & 3))
        remaining -= carried
        next_byte += carried
    assert remaining == 0, "the completions do not cover the read"
    return completions


def send_all(tb, completions):
    for raw in completions:
        tb.partner.send_tlp(raw)


async def answer_from(tb, held, start, counts):
    """Answer every held read from index start on as it reaches the partner."""
    index = start
    while True:
        while index < len(held):
            completions = legal_completions(tb, held[index][1])
            send_all(tb, completions)
            counts.append(len(completions))
            index += 1
        await RisingEdge(tb.dut.clk_i)


async def wait_steady(tb, value, quiet, limit, what):
    """Wait until value() has not changed for quiet cycles."""
    last, since = value(), tb.cycle
    for _ in range(limit):
        await RisingEdge(tb.dut.clk_i)
        now = value()
        if now != last:
            last, since = now, tb.cycle
        elif tb.cycle - since >= quiet:
            return now
    raise WatchdogExpired(f"{what} still changing after {limit} cycles")


# =============================================================================
# AXI side
# =============================================================================

def start_reads(tb, spans, first_id, size=None):
    return [(address, length, cocotb.start_soon(tb.axi.read(address, length, arid=first_id + n,
                                                            size=size)))
            for n, (address, length) in enumerate(spans)]


async def check_reads(tb, reads, limit, what, progress=None):
    """Every read returns the model's response for a successful completion, with the endpoint's data."""
    try:
        await tb.wait_for(lambda: all(task.done() for _, _, task in reads), limit, what)
    except WatchdogExpired:
        missing = [f"{address:#x}" for address, _, task in reads if not task.done()]
        raise WatchdogExpired(f"{what}: {len(missing)} of {len(reads)} reads unanswered at cycle "
                              f"{tb.cycle}, first {missing[:4]}; {len(tb.s_ar)} AR and "
                              f"{len(tb.s_r_last)} last R handshakes in all{progress() if progress else ''}; "
                              f"{tb.describe()}") from None
    want, _ = outcomes.read_response(tlpmod.CPL_SC, False, False)
    wrong = []
    for address, length, task in reads:
        result = task.result()
        if result.resp != want:
            wrong.append(f"{address:#x} response {int(result.resp)}")
        elif result.data != tb.endpoint_bytes(address, length):
            wrong.append(f"{address:#x} data differs")
    assert not wrong, f"{what}: {len(wrong)} of {len(reads)} reads wrong (expected response {want}), " \
                      f"first {wrong[:4]}"


async def log_errors(tb, before):
    """Error counts that moved since before, to go with a failure."""
    now = await tb.error_counts()
    moved = {error: now[error] - before[error] for error in range(len(before)) if now[error] != before[error]}
    contained = [cycle for cycle, levels in tb.levels if levels[CONTAIN]]
    tb.log.info("errors counted since the first read: %s, containment first high at cycle %s",
                moved, contained[0] if contained else None)


async def check_quiet(tb, before):
    """No quiet error counted since before, no containment and DL_Up still high."""
    after = await tb.error_counts()
    for error in QUIET_ERRORS:
        assert after[error] == before[error], f"error {error} counted {after[error] - before[error]} times"
    contained = [cycle for cycle, levels in tb.levels if levels[CONTAIN]]
    assert not contained, f"containment from cycle {contained[0]} under legal completions"
    assert tb.dl_up, "DL_Up fell under legal completions"


# =============================================================================
# Split read held behind the rest of the ring
# =============================================================================

@cocotb.test()
async def split_read_held_while_ring_laps(dut):
    """R255 keeps its second completion while 255 reads, five 4 KiB reads and 128 more pass it and return."""
    tb = TlTb(dut, seed=1301, budget=BUDGET, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(53)

    # The completion timeout stays at its reset value, far beyond the budget,
    # so a read that is never answered ends at the watchdog, not in SLVERR.
    ticks = await tb.read_reg(tl.REG_CPL_TIMEOUT)
    assert outcomes.tick_window(ticks)[0] > BUDGET, f"CPL_TIMEOUT of {ticks} ticks within the budget"

    held = held_reads(tb)
    before = await tb.error_counts()

    # R0..R255, each two DWs across a 64-byte boundary
    spans = [(straddle_address(FIRST_BASE, n), STRADDLE_BYTES) for n in range(FIRST_READS)]
    first = start_reads(tb, spans, 0, size=2)
    issued = await wait_steady(tb, lambda: len(held), 300, 20_000, "reads at the partner")

    # Two R beats a read against the 448 owed R beats leave the last reads
    # unissued, so the oldest are answered in full until R255 is issued.
    index = {tlpmod.requested_bytes(head)[0]: head for _, head in held}
    assert set(index) <= {address for address, _ in spans}, "a read was not issued as one MRd"
    early = FIRST_READS - issued
    tb.log.info("%d reads issued before the R beat limit, %d answered early", issued, early)
    for n in range(early):
        send_all(tb, legal_completions(tb, index[spans[n][0]]))
    await tb.wait_for(lambda: len(held) == FIRST_READS, 20_000, "R255 at the partner")
    index = {tlpmod.requested_bytes(head)[0]: head for _, head in held}
    heads = [index[address] for address, _ in spans]

    # R255's first completion, then the rest, holding R255's second
    last = legal_completions(tb, heads[-1])
    assert len(last) == 2, f"R255 answered by {len(last)} completions"
    tb.partner.send_tlp(last[0])
    for head in heads[early:-1]:
        completions = legal_completions(tb, head)
        assert len(completions) == 2, f"read at {head.address:#x} answered by {len(completions)}"
        send_all(tb, completions)
    await check_reads(tb, first[:-1], 20_000, "R0..R254")
    assert not first[-1][2].done(), "R255 returned before its second completion"
    tb.log.info("R0..R254 returned by cycle %d", tb.cycle)

    # five 4 KiB reads and 128 straddling reads, answered on arrival
    counts = []
    answerer = cocotb.start_soon(answer_from(tb, held, FIRST_READS, counts))
    large = [(LARGE_BASE + LARGE_BYTES * k, LARGE_BYTES) for k in range(LARGE_READS)]
    later = [(straddle_address(LATER_BASE, n), STRADDLE_BYTES) for n in range(LATER_READS)]
    third = start_reads(tb, large, 0) + start_reads(tb, later, LARGE_READS, size=2)
    owed = LARGE_READS * LARGE_BYTES // 64 + 2 * LATER_READS
    await tb.wait_for(lambda: sum(counts) == owed and tb.partner.idle() and not tb.partner.replay,
                      20_000, "completions of the reads behind R255 sent and acknowledged")
    await tb.cycles(500)
    answerer.cancel()
    assert sum(counts) == owed, f"{sum(counts)} completions sent, {owed} expected"
    tb.log.info("%d completions of %d reads behind R255 delivered by cycle %d",
                owed, len(third), tb.cycle)

    # The reads behind R255 are on other ARIDs and have all their data, so
    # they return while R255 still waits for its second completion.
    try:
        await check_reads(tb, third, 10_000, "the reads behind R255 while it waits")
    except AssertionError:
        await log_errors(tb, before)
        raise
    assert not first[-1][2].done(), "R255 returned before its second completion"
    tb.log.info("the reads behind R255 returned by cycle %d", tb.cycle)

    # R255's second completion
    tb.partner.send_tlp(last[1])
    try:
        await check_reads(tb, first[-1:], 10_000, "R255")
    except AssertionError:
        await log_errors(tb, before)
        raise
    tb.log.info("R255 returned by cycle %d", tb.cycle)

    await check_quiet(tb, before)
    held_id = FIRST_READS - 1
    answers = [entry for entry in tb.s_r_last if entry[1] == held_id]
    assert len(answers) == 1, f"R255 answered {len(answers)} times"
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.quiesce()
    tb.final_check()
