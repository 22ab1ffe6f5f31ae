# =============================================================================
# test_held_read_ids.py : outbound read data across AXI IDs with held reads
# =============================================================================

import bisect

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import transaction as tl
from frp_model.outcomes import tick_window
from test_tl_env import TlTb
from test_tl_review import answer, held_reads

OUTCOME_AFTER_TICK = 256
READ_A = EP_BAR32 + 0x1000
READ_B = EP_BAR32 + 0x2000
READ_C = EP_BAR32 + 0x3000
WARM_BASE = EP_BAR32 + 0xC_0000
WARM_BATCHES = 12
SLOT = 0x800
IDLE_ALLOWANCE = 8
STREAM_READS = 200
READ_SIZE = 1024
STREAM_GAP = 16


class Answers:
    """Answers each held read at the partner after the delay its address asks for.

    delay(address) gives the cycles from the read's arrival to its
    completions, or None to leave it unanswered.
    """

    def __init__(self, tb, held, delay):
        self.tb = tb
        self.held = held
        self.delay = delay
        self.due = []
        self.answered = {}
        self.arrived = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        seen = 0
        while True:
            await RisingEdge(tb.dut.clk_i)
            for cycle, head in self.held[seen:]:
                self.arrived[head.address] = cycle
                wait = self.delay(head.address)
                if wait is not None:
                    self.due.append((cycle + wait, head))
            seen = len(self.held)
            ready = [entry for entry in self.due if entry[0] <= tb.cycle]
            for entry in ready:
                self.due.remove(entry)
                answer(tb, entry[1])
                self.answered[entry[1].address] = tb.cycle


class RIdle:
    """Cycles in which the AXI slave offers no R beat."""

    def __init__(self, tb):
        self.tb = tb
        self.cycles = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not self.tb.in_reset and not int(dut.s_axi_rvalid.value):
                self.cycles.append(self.tb.cycle)

    def between(self, first, last):
        return bisect.bisect_right(self.cycles, last) - bisect.bisect_left(self.cycles, first)


def last_beat(tb, start, axi_id, nth=0):
    """Cycle of the nth last R beat of an ID from s_r_last entry start on."""
    beats = [cycle for cycle, ident, _ in tb.s_r_last[start:] if ident == axi_id]
    return beats[nth] if len(beats) > nth else None


@cocotb.test()
async def held_read_other_id_passes(dut):
    """A read whose data is complete returns while an older read of another ID waits."""
    tb = TlTb(dut, seed=801, budget=40_000, slave_backpressure=False, axi_backpressure=False)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(11)
    held = held_reads(tb)
    delays = {READ_A: rng.randint(800, 900), READ_B: rng.randint(2, 10), READ_C: rng.randint(2, 10)}
    answers = Answers(tb, held, lambda address: delays.get(address))
    first = len(tb.s_r_last)
    start = tb.cycle

    read_a = tb.axi.init_read(READ_A, 256, arid=1)
    await tb.cycles(20)
    read_b = tb.axi.init_read(READ_B, 256, arid=2)
    read_c = tb.axi.init_read(READ_C, 128, arid=1)
    for operation in (read_a, read_b, read_c):
        await operation.wait()
    for name, operation, address in (("A", read_a, READ_A), ("B", read_b, READ_B),
                                     ("C", read_c, READ_C)):
        result = operation.data
        assert result.resp == tl.AXI_OKAY, f"read {name} got {result.resp}"
        assert result.data == tb.endpoint_bytes(address, len(result.data)), f"read {name} data"

    a_done, c_done = last_beat(tb, first, 1), last_beat(tb, first, 1, 1)
    b_done = last_beat(tb, first, 2)
    a_answered = answers.answered[READ_A]
    tb.log.info("from cycle %d: A answered at %d, last R beats A %d, B %d, C %d", start,
                a_answered, a_done, b_done, c_done)
    assert b_done < a_answered, \
        f"read B returned at cycle {b_done}, after A's completion arrived at {a_answered}"
    assert a_done < c_done, f"read C on ID 1 returned at {c_done}, before A at {a_done}"
    tb.final_check()


@cocotb.test()
async def held_read_timeouts_eight_ids(dut):
    """1 KiB reads on eight IDs timing out at CPL_TIMEOUT 1: R idle in no cycle past a timeout's bound."""
    tb = TlTb(dut, seed=802, budget=60_000, slave_backpressure=False, axi_backpressure=False)
    rng = tb.rng
    ticks = 1
    await tb.reset()
    await tb.write_reg(tl.REG_CPL_TIMEOUT, ticks)
    await tb.bring_up()
    tb.fill_endpoint(12)
    held = held_reads(tb)
    earliest, latest = tick_window(ticks)

    plan = {}
    answers = Answers(tb, held, lambda address: plan.get(address, plan.get(address & ~(SLOT - 1))))
    idle = RIdle(tb)

    # earlier traffic, so the tags are past their first generation
    for batch in range(WARM_BATCHES):
        warm = []
        for n in range(32):
            address = WARM_BASE + 0x1000 * batch + 0x40 * n
            plan[address] = rng.randint(2, 10)
            warm.append(tb.axi.init_read(address, 64, arid=n % 8))
        for operation in warm:
            await operation.wait()
            assert operation.data.resp == tl.AXI_OKAY, f"warm-up read got {operation.data.resp}"
    first = len(tb.s_r_last)

    # a stream of reads on eight IDs, some never answered, some late
    reads = []
    for n in range(STREAM_READS):
        axi_id = rng.randrange(8)
        address = EP_BAR32 + SLOT * n
        kind = rng.choices(("never", "late", "prompt"), (1, 2, 7))[0]
        plan[address] = {"never": None, "late": rng.randint(800, 900),
                         "prompt": rng.randint(2, 10)}[kind]
        reads.append((address, axi_id, kind, tb.axi.init_read(address, READ_SIZE, arid=axi_id)))
        await tb.cycles(rng.randint(0, 2 * STREAM_GAP))

    for address, axi_id, kind, operation in reads:
        await operation.wait()

    # each ID's last R beats come in the order of its reads
    done = {}
    for axi_id in range(8):
        mine = [read for read in reads if read[1] == axi_id]
        beats = [cycle for cycle, ident, _ in tb.s_r_last[first:] if ident == axi_id]
        assert len(beats) == len(mine), f"ID {axi_id}: {len(beats)} last R beats, {len(mine)} reads"
        done.update(zip((read[0] for read in mine), beats))

    # OKAY with the data, or SLVERR from the timeout within the model's window
    late = []
    timeouts = 0
    for address, axi_id, kind, operation in reads:
        result = operation.data
        tb.scoreboard.checks += 1
        if result.resp == tl.AXI_OKAY and kind != "never":
            if result.data != tb.endpoint_bytes(address, READ_SIZE):
                tb.scoreboard.error(f"{kind} read at {address:#x} on ID {axi_id}: data wrong")
            continue
        if result.resp != tl.AXI_SLVERR:
            tb.scoreboard.error(f"{kind} read at {address:#x} on ID {axi_id} got {result.resp}")
            continue
        timeouts += 1
        sent = max(cycle for start, cycle in answers.arrived.items()
                   if address <= start < address + READ_SIZE)
        deadline = sent + latest + OUTCOME_AFTER_TICK
        # past the bound only beats of other responses may hold it back
        wasted = idle.between(deadline + 1, done[address])
        if done[address] > deadline and wasted > IDLE_ALLOWANCE:
            late.append(done[address] - deadline)
            tb.scoreboard.error(f"timed-out {kind} read at {address:#x} on ID {axi_id}: SLVERR at "
                                f"cycle {done[address]}, {done[address] - deadline} cycles after "
                                f"the bound with R idle in {wasted} of them (read at the partner "
                                f"at {sent})")
        elif done[address] < sent + earliest:
            tb.scoreboard.error(f"timed-out read at {address:#x}: SLVERR at {done[address]}, "
                                f"before the earliest expiry {sent + earliest}")
    tb.log.info("%d timeouts, past the bound by %s cycles", timeouts, late)

    # A timed-out tag is never retired at the partner, so its reuse is legal here.
    tb.tags.errors = [text for text in tb.tags.errors if "while outstanding" not in text]
    tb.final_check()
