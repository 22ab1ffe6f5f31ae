# =============================================================================
# test_ctm_late.py : containment bound with a burst taken after T0
# =============================================================================

from dataclasses import dataclass

import cocotb

from frp_env.tb import EP_BAR32
from frp_model import containment
from frp_model import transaction as tl
from test_ctm_stream import (SlaveIds, checked_traffic, containment_bound, containment_span,
                             fatal_error, stream_tb_up)
from test_tl_env import record

SEED = 3621
HELD_READS = 16
READ_BYTES = 128
READ_SIZE = 5                      # four R beats of 32 bytes
BURST_BEATS = 256
BURST_SIZE = 4                     # 16-byte beats, one aligned 4 KiB burst
READ_AREA = 0x8_0000
WRITE_AREA = 0x2_0000
OFFSETS = (-2, -1, 0, 1, 2, 3)     # cycles from the LinkUp drop to the release of the late AW
LINK_HELD = (1 << 30, 1 << 30)


def write_byte(address):
    return (address * 29 + (address >> 7)) & 0xFF


@dataclass
class Round:
    offset: int
    rise: int
    fall: int
    t0: int
    owed: int
    late: int
    deadline: int
    taken: int
    burst_b: list


class LateBurst:
    """Containments in which a 256-beat write meets the first cycles after T0."""

    def __init__(self, tb, ids, capture):
        self.tb = tb
        self.ids = ids
        self.held = []
        self.writes = []
        self.reads = []
        self.events = []
        self.bursts = 0
        write_if = tb.axi.write_if
        self.aw = write_if.aw_channel
        self.w = write_if.w_channel
        for channel in (self.aw, self.w, tb.axi.read_if.ar_channel):
            channel.queue_occupancy_limit = -1
            channel.set_pause_generator(None)
            channel.pause = False

        def take(raw, head):
            if capture.take(raw, head):
                return True
            if head.is_mem and not head.has_data:
                self.held.append(head)
                return True
            return False
        tb.request_filter = take

    def burst(self):
        address = EP_BAR32 + WRITE_AREA + 0x1000 * (self.bursts % 64)
        self.bursts += 1
        data = bytes(write_byte(address + k) for k in range(BURST_BEATS << BURST_SIZE))
        for k, value in enumerate(data):
            self.tb.written[address + k] = value
        event = self.tb.axi.init_write(address, data, size=BURST_SIZE)
        self.writes.append((address, BURST_SIZE))
        self.events.append(event)
        return event

    def handshakes(self, first, last):
        """(cycle, beats, crosses 64 KiB) of the AW and AR handshakes from first to last."""
        out = []
        for taken, requests in ((self.ids.aw, self.writes), (self.ids.ar, self.reads)):
            for (cycle, _, beats), (address, size) in zip(taken, requests):
                if first <= cycle <= last:
                    out.append((cycle, beats, containment.crosses_64k(address, beats, size)))
        return out

    def open_cycle(self):
        dut = self.tb.dut
        return (int(dut.contain_o.value) and int(dut.s_axi_awready.value)
                and int(dut.s_axi_arready.value))

    async def run(self, number, offset):
        tb = self.tb
        ids = self.ids

        # reads held at the partner, a write with its W beats held
        reads = len(ids.ar)
        for n in range(HELD_READS):
            address = EP_BAR32 + READ_AREA + 0x1000 * number + 0x100 * n
            self.events.append(tb.axi.init_read(address, READ_BYTES, size=READ_SIZE))
            self.reads.append((address, READ_SIZE))
        await tb.wait_for(lambda: len(ids.ar) == reads + HELD_READS, 5000, "the reads accepted")
        writes = len(ids.aw)
        self.w.pause = True
        self.burst()
        await tb.wait_for(lambda: len(ids.aw) == writes + 1, 5000, "the write accepted with W held")
        await tb.cycles(50)

        # fatal error with LinkUp held high, W offered from the start of containment
        before = ids.cycle
        await fatal_error(tb)
        await tb.wait_for(lambda: containment_span(ids, before)[0] is not None, 5000, "containment")
        self.w.pause = False
        await tb.wait_for(self.open_cycle, 5000, "an open cycle with LinkUp high")

        # the late burst, its address released around the LinkUp drop
        self.aw.pause = True
        event = self.burst()
        if offset < 0:
            self.aw.pause = False
            await tb.cycles(-offset)
            tb.lphy.drop_link(300)
        else:
            tb.lphy.drop_link(300)
            await tb.cycles(offset)
            self.aw.pause = False
        await tb.wait_for(lambda: containment_span(ids, before)[1] is not None, 10_000, "containment end")
        await tb.wait_for(event.is_set, 2000, "the late burst's response")
        rise, fall = containment_span(ids, before)
        bound = containment_bound(ids, rise, fall)
        assert not bound.ready_low and not bound.w_gaps, \
            f"testbench: ready low in {bound.ready_low[:3]}, WVALID gaps in {bound.w_gaps[:3]} after T0"
        late = containment.late_term(self.handshakes(rise, fall - 1), bound.t0)
        assert late == bound.late, \
            f"late term {late} from the requests sent, {bound.late} from the pin monitor"
        index = len(self.writes) - 1
        taken, ident, _ = ids.aw[index]
        burst_b = [b for b in ids.b if b[1] == ident and b[0] >= taken]
        await tb.bring_up(limit=60_000)
        return Round(offset, rise, fall, bound.t0, bound.owed, late, bound.deadline, taken, burst_b)


@cocotb.test()
async def ctm_late_burst_after_t0(dut):
    """A 256-beat write taken in an open cycle in or after T0: the bound with its term, one SLVERR."""
    tb, fill, capture = await stream_tb_up(dut, SEED)
    tb.lphy.down_delay = LINK_HELD
    ids = SlaveIds(tb)
    test = LateBurst(tb, ids, capture)
    rounds = []
    for number, offset in enumerate(OFFSETS):
        rounds.append(await test.run(number, offset))

    # the bound of every containment, and the burst's one response after its last W beat
    last_w = ids.last_w()
    errors = []
    for n, run in enumerate(rounds):
        index = 2 * n + 1
        where = "in or after T0" if run.taken >= run.t0 else "before T0"
        if run.taken >= run.fall:
            where = "after containment"
        tb.log.info("offset %d: containment %d to %d, T0 %d, burst taken %d (%s), W owed %d, L %d, "
                    "end %d cycles after T0, bound %d", run.offset, run.rise, run.fall, run.t0, run.taken,
                    where, run.owed, run.late, run.fall - run.t0, run.deadline - run.t0)
        if run.fall > run.deadline:
            errors.append(f"offset {run.offset}: containment ended {run.fall - run.t0} cycles after T0, "
                          f"bound {run.deadline - run.t0} (W {run.owed}, L {run.late})")
        if len(run.burst_b) != 1 or run.burst_b[0][2] != tl.AXI_SLVERR:
            errors.append(f"offset {run.offset}: late burst responses {run.burst_b}, expected one SLVERR")
        elif run.burst_b[0][0] <= last_w[index]:
            errors.append(f"offset {run.offset}: B at cycle {run.burst_b[0][0]}, last W beat at "
                          f"{last_w[index]}")
    in_window = [run for run in rounds if run.t0 <= run.taken < run.fall]
    for run in in_window:
        record(tb, f"containment_end_late_burst_offset_{run.offset}", run.fall - run.t0, "cycles",
               f"<= {run.deadline - run.t0}")

    # a write taken in the last open cycle O: W from O + 3, B in O + B + 6, end in O + B + 8
    for n, run in enumerate(rounds):
        if run not in in_window:
            continue
        index = 2 * n + 1
        first = ids.w[sum(beats for _, _, beats in ids.aw[:index])]
        times = (first - run.taken, run.burst_b[0][0] - run.taken if run.burst_b else None,
                 run.fall - run.taken)
        expected = (containment.OPEN_FIRST_W, BURST_BEATS + containment.OPEN_WRITE_B,
                    BURST_BEATS + containment.OPEN_WRITE_END)
        tb.log.info("offset %d: first W beat, B and end at O + %s, specified O + %s", run.offset, times, expected)
        if times != expected:
            errors.append(f"offset {run.offset}: first W beat, B and end at O + {times}, "
                          f"specified O + {expected}")

    # exactly one response each, all SLVERR
    await tb.wait_for(lambda: all(event.is_set() for event in test.events), 5000,
                      "a response to every request")
    for what, requests, responses in (("write", ids.aw, ids.b), ("read", ids.ar, ids.r)):
        for n, (cycle, _, answered, resp) in enumerate(ids.pairs(requests, responses, what, errors)):
            if resp != tl.AXI_SLVERR:
                errors.append(f"{what} {n} taken at cycle {cycle}: response {resp}, expected SLVERR")
    assert not errors, f"{len(errors)} faults: " + "; ".join(errors[:6])
    assert in_window, "no late burst was taken in or after T0 during containment, at offsets " \
        f"{[(run.offset, run.taken - run.t0, run.fall - run.t0) for run in rounds]}"

    tb.request_filter = capture.take
    await checked_traffic(tb, capture, SEED)
    tb.final_check()
