# =============================================================================
# test_rx_refused.py : completions refused behind a posted overflow
# =============================================================================

import cocotb

from frp_env.partner import FC_P
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_closure import CONTAIN, clear_counters
from test_tl_env import TlTb, pattern
from test_tl_gaps import ERR_RX_OVERFLOW, PostedCreditWatch, count_of, non_fatal, wait_queue_steady
from test_tl_review import EP_ID, held_reads

TIMEOUT_TICKS = 4
WRITE_BASE = 0x20_0000
READ_BASE = EP_BAR32 + 0x1000
GAPS = (1, 2, 3, 1, 4, 2)


class CommitLog:
    """The notes of the TLPs that end in each receive beat, in position order."""

    def __init__(self, tb):
        self.beats = []
        packer = tb.lphy.packer
        next_beat = packer.next_beat
        pending = []

        def beat(pull):
            taken = []

            def pulled():
                packet = pull()
                if packet is not None:
                    taken.append(packet.note)
                return packet
            carried = bool(pending)
            result = next_beat(pulled)
            ended = []
            if carried and (packer.rest is None or taken):
                ended.append(pending.pop())
            if packer.rest is not None and taken:
                pending.append(taken.pop())
            ended += taken
            if any(note is not None for note in ended):
                self.beats.append(ended)
            return result
        packer.next_beat = beat


# =============================================================================
# Completion behind a posted overflow in one beat
# =============================================================================

@cocotb.test()
async def refused_completion_behind_overflow(dut):
    """Valid completions behind posted writes past the credits, in one beat, are refused."""
    tb = TlTb(dut, seed=1341, budget=300_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(53)
    await non_fatal(tb, ERR_RX_OVERFLOW)
    await clear_counters(tb)
    commits = CommitLog(tb)
    header = tb.cfg.advertised[FC_P][0]
    notes = {}
    watch = PostedCreditWatch(tb, notes)
    overflowed = watch.overflowed
    fitted = watch.fitted

    # fill the posted buffer behind a held AXI master
    tb.hold_writes(True)
    written = 0

    def write():
        nonlocal written
        address = WRITE_BASE + 0x100 * written
        notes[address] = f"write {written}"
        partner.send_tlp(tlpmod.mem_write(address, pattern(written, 4)), note=f"write {written}")
        written += 1

    for _ in range(header + 8):
        write()
    await wait_queue_steady(tb)
    await tb.cycles(2000)
    assert partner.tl_queue, "every write fitted in the advertised credits"
    assert not overflowed, "the partner overflowed the block while it kept to the credits"

    # reads held at the partner, with a short completion timeout
    await tb.write_reg(tl.REG_CPL_TIMEOUT, TIMEOUT_TICKS)
    held = held_reads(tb)
    reads = []
    for n in range(len(GAPS)):
        address = READ_BASE + 0x40 * n
        reads.append((address, cocotb.start_soon(tb.axi.read(address, 4, size=2))))
    await tb.wait_for(lambda: len(held) >= len(GAPS), 5000, "the reads at the partner")
    before = await tb.error_counts()
    assert before[ERR_RX_OVERFLOW] == 0, "RX_OVERFLOW counted before any TLP passed the credits"

    # each completion queued behind a few more writes past the credits
    completion_of = {}
    for n, (gap, (_, head)) in enumerate(zip(GAPS, held)):
        for _ in range(gap):
            write()
        answers = tl.completions_for_read(head, tb.endpoint_bytes, EP_ID, chunk=64)
        assert len(answers) == 1, f"read {n}: {len(answers)} completions for one DW"
        completion_of[head.address] = f"completion {n}"
        partner.send_tlp(answers[0], note=f"completion {n}")
    for _ in range(2):
        write()
    watch.bypass = True
    partner.tx_limit[FC_P] = [None, None]
    await tb.wait_for(lambda: not partner.tl_queue, 10_000, "queued TLPs sent")
    await tb.cycles(300)

    # a TLP is refused when a posted TLP ahead of it in its beat overflowed
    refused = set()
    for beat in commits.beats:
        stopped = False
        for note in beat:
            if note is None:
                continue
            if stopped:
                refused.add(note)
            if note in overflowed:
                stopped = True
    refused_completions = {note for note in refused if note.startswith("completion")}
    tb.log.info("%d writes past the credits, %d TLPs behind them, completions refused: %s",
                len(overflowed), len(refused), sorted(refused_completions))
    assert refused_completions, "no completion shared a beat behind a write past the credits"

    # R data waits for the B of every earlier inbound write, so the AXI master is let go first
    tb.hold_writes(False)

    # every read ends, refused ones at the completion timeout
    for address, task in reads:
        result = await task
        note = completion_of[address]
        if note in refused_completions:
            assert result.resp == tl.AXI_SLVERR, f"{note} refused, read answered {result.resp}"
        else:
            assert result.resp == tl.AXI_OKAY, f"{note} taken, read answered {result.resp}"
            assert result.data == tb.endpoint_bytes(address, 4), f"{note}: read data differs"
    await tb.cycles(600)
    after = await tb.error_counts()
    want = len(set(overflowed) | refused)
    count = after[ERR_RX_OVERFLOW] - before[ERR_RX_OVERFLOW]
    tb.log.info("RX_OVERFLOW %d, model %d", count, want)
    assert count == want, f"RX_OVERFLOW counted {count}, model {want}"
    timeouts = after[tl.ERR_CPL_TIMEOUT] - before[tl.ERR_CPL_TIMEOUT]
    assert timeouts == len(refused_completions), \
        f"{timeouts} completion timeouts for {len(refused_completions)} refused completions"
    assert after[tl.ERR_UNEXP_CPL] == before[tl.ERR_UNEXP_CPL], "a completion counted unexpected"
    assert not tb.level(CONTAIN) and tb.dl_up, "a non-fatal overflow started containment"

    # writes that fitted and were not refused land, the others never do
    landed = [address for address, fits in fitted.items() if fits and notes[address] not in refused]
    await tb.wait_for(lambda: len(tb.m_b) == len(tb.m_aw) and len(tb.m_aw) >= len(landed),
                      20_000, "the held writes on AXI")
    await tb.cycles(500)
    for n in range(written):
        address = WRITE_BASE + 0x100 * n
        want_bytes = pattern(n, 4) if address in landed else bytes(4)
        assert tb.ram.read(address, 4) == want_bytes, f"write {n} at {address:#x}: memory differs"

    await tb.write_reg(tl.REG_CPL_TIMEOUT, 0)
    tb.request_filter = None
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    tb.final_check()
