# =============================================================================
# test_replay_timing.py : Naks timed against the newest stored TLP
# =============================================================================

import itertools

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.lphy import DLLP, TLP, read_data
from frp_env.partner import SEQ_MOD, seq_after
from frp_env.tb import EP_BAR32, FrpTb
from frp_model.transaction import AXI_OKAY
from test_tl_env import pattern

ACK = 0x00
NAK = 0x10
DELAYS = range(21)
WINDOW = 400
STALL = 4000
SIZES = (16, 64, 128, 256, 512)


def frame_seq(frame):
    return ((frame[0] & 0xF) << 8) | frame[1]


# =============================================================================
# Partner side of the trials
# =============================================================================

class NakTrials:
    """Acks and Naks placed by the test, and every copy of every TLP checked.

    The partner's own Acks and Naks are held back. Each new TLP from the
    block is acknowledged at once up to the one that lies outstanding
    TLPs behind it. A trial sends a Nak at a chosen delay after the end of
    a TLP, and the replay that follows is checked against the TLPs seen.
    """

    def __init__(self, tb, outstanding, names):
        self.tb = tb
        self.partner = tb.partner
        self.outstanding = outstanding
        self.cases = list(itertools.product(names, DELAYS))
        self.done = []
        self.errors = []
        self.first = {}
        self.arrival = {}
        self.high = None
        self.acked = SEQ_MOD - 1
        self.trial = None
        self.wait = outstanding
        self.draining = False
        self.partner.rx_filter = self._seen
        self.partner.tx_filter = self._hold_acknaks
        partner_tick = self.partner.tick

        def tick(cycle):
            partner_tick(cycle)
            self._tick(cycle)
        self.partner.tick = tick

    def error(self, text):
        self.errors.append(f"cycle {self.tb.cycle}: {text}")

    def _hold_acknaks(self, packet, partner):
        if packet.kind == DLLP and packet.data[0] in (ACK, NAK):
            return []
        return [packet]

    def _send(self, kind, seq):
        self.partner.send_acknak_at(self.tb.cycle, kind, seq)
        if seq_after(seq, self.acked):
            self.acked = seq

    # every TLP from the block, at the cycle of its end
    def _seen(self, packet, partner):
        if packet.kind != TLP or len(packet.data) < 16:
            return [packet]
        seq = frame_seq(packet.data)
        if seq not in self.first:
            self.first[seq] = packet.data
        elif packet.data != self.first[seq]:
            self.error(f"copy of TLP {seq} differs from the first one sent")
        if self.high is None or seq_after(seq, self.high):
            self.arrival[seq] = self.tb.cycle
            self.high = seq
            self._new(seq)
        else:
            self._resent(seq)
        return [packet]

    def _new(self, seq):
        trial = self.trial
        if trial is not None:
            if not trial["resent"]:
                return
            self._close()
        if self.draining:
            self._send("ack", seq)
            return
        if self.wait:
            self.wait -= 1
        elif self.cases:
            self._open(seq)
            return
        behind = (seq - self.outstanding) % SEQ_MOD
        if seq_after(behind, self.acked):
            self._send("ack", behind)

    def _open(self, seq):
        name, delay = self.cases.pop(0)
        named = {"newest": seq, "before": seq - 1, "oldest": self.acked}[name] % SEQ_MOD
        cycle = self.tb.cycle + delay
        self.partner.send_acknak_at(cycle, "nak", named)
        self.trial = {"name": name, "delay": delay, "nak": named, "cycle": cycle, "trigger": seq,
                      "resent": [], "high_at_nak": None, "high_at_replay": None}
        if seq_after(named, self.acked):
            self.acked = named

    def _resent(self, seq):
        trial = self.trial
        if trial is None:
            self.error(f"TLP {seq} resent with no Nak owed to it")
            return
        expected = (trial["nak"] + 1 + len(trial["resent"])) % SEQ_MOD
        if self.tb.cycle <= trial["cycle"]:
            self.error(f"TLP {seq} resent before the Nak of the trial was sent")
        elif seq != expected:
            self.error(f"{self.describe(trial)}: TLP {seq} resent where TLP {expected} was due, "
                       f"resent before it {trial['resent']}")
        if not trial["resent"]:
            trial["high_at_replay"] = self.high
        trial["resent"].append(seq)

    def describe(self, trial):
        return (f"Nak {trial['nak']} ({trial['name']}, {trial['delay']} cycles after the end of "
                f"TLP {trial['trigger']})")

    def _close(self):
        trial = self.trial
        self.trial = None
        if trial["resent"]:
            newest = trial["high_at_replay"]
            want = [(trial["nak"] + 1 + k) % SEQ_MOD for k in range((newest - trial["nak"]) % SEQ_MOD)]
            if trial["resent"] != want:
                self.error(f"{self.describe(trial)}: resent {trial['resent']}, expected {want}")
        elif seq_after(trial["high_at_nak"], trial["nak"]):
            self.error(f"{self.describe(trial)}: no replay within {WINDOW} cycles, "
                       f"newest TLP seen at the Nak {trial['high_at_nak']}")
        self.done.append(trial)
        self.wait = self.outstanding
        if self.draining:
            self._send("ack", self.high)

    # Runs in the partner's tick, after the Acks and Naks due in this cycle
    # have been queued, so a TLP seen in this cycle was seen before the Nak.
    def _tick(self, cycle):
        trial = self.trial
        if trial is None:
            return
        if trial["high_at_nak"] is None and cycle >= trial["cycle"]:
            trial["high_at_nak"] = self.high
        if cycle >= trial["cycle"] + WINDOW:
            self._close()

    def drain(self):
        """No more trials. Acknowledge everything seen and every TLP that follows."""
        self.draining = True
        self.cases = []
        if self.high is not None and self.trial is None:
            self._send("ack", self.high)


# =============================================================================
# Index read one cycle after its write
# =============================================================================

class IndexPorts:
    """Counts replay index reads of the entry written in the cycle before."""

    def __init__(self, dut):
        self.index = dut.u_replay.u_index
        self.next_cycle = 0
        self.same_cycle = 0
        self.reads = 0

    async def run(self):
        index = self.index
        previous = None
        while True:
            await RisingEdge(index.clk_i)
            write = read_data(index.waddr_i) if read_data(index.we_i) else None
            if read_data(index.re_i):
                address = read_data(index.raddr_i)
                self.reads += 1
                self.next_cycle += address == previous
                self.same_cycle += address == write
            previous = write


# =============================================================================
# Shared body
# =============================================================================

async def run_trials(dut, seed, outstanding, names, tx_rate, sizes, paces, in_flight=8):
    tb = FrpTb(dut, seed=seed, budget=120_000)
    tb.lphy.tx_rate = tx_rate
    tb.lphy.rx_rate = 1.0
    trials = NakTrials(tb, outstanding, names)
    ports = IndexPorts(dut)
    await tb.reset()
    await tb.bring_up()
    cocotb.start_soon(ports.run())

    # outbound writes at a cycling pace until every case has run
    events = []
    count = 0
    while trials.cases or trials.trial is not None:
        size = sizes[count % len(sizes)]
        address = EP_BAR32 + 0x200 * (count % 64)
        data = pattern(seed + count, size)
        tb.scoreboard.axi_slave_write(address, data)
        events.append(tb.axi.init_write(address, data))
        await tb.cycles(paces[count % len(paces)])
        count += 1
        while sum(not event.is_set() for event in events) >= in_flight and not trials.errors:
            await RisingEdge(dut.clk_i)
            if tb.cycle - trials.arrival.get(trials.high, tb.cycle) > STALL:
                trials.error(f"no new TLP for {STALL} cycles with {in_flight} writes in flight, "
                             f"newest TLP {trials.high}")
        # a failed trial ends the test at once, ahead of the hang that can follow it
        assert not trials.errors, f"{len(trials.errors)} replay faults: " + "; ".join(trials.errors[:3])
        assert tb.cycle < tb.budget - 20_000, f"{len(trials.cases)} cases left; {tb.describe()}"
    for event in events:
        await event.wait()
        assert event.data.resp == AXI_OKAY, f"write response {event.data.resp}"
    trials.drain()

    await tb.wait_for(tb.outbound_done, 20_000, "outbound writes at the partner")
    await tb.wait_for(lambda: trials.trial is None, 2 * WINDOW, "the last trial")
    trials.drain()
    await tb.quiesce(20_000)
    await tb.cycles(2 * tb.cfg.replay_timeout)

    delivered = tb.partner.stats["rx_tlp_accepted"]
    sent = len(trials.first)
    tb.log.info("%d cycles, %d writes, %d TLPs, %d trials, %d TLPs resent, index reads %d, of the entry "
                "written the cycle before %d, in the same cycle %d, partner stats %s",
                tb.cycle, count, sent, len(trials.done), sum(len(t["resent"]) for t in trials.done),
                ports.reads, ports.next_cycle, ports.same_cycle, dict(tb.partner.stats))
    tb.scoreboard.errors.extend(trials.errors)
    if delivered != sent or tb.partner.next_rcv_seq != sent % SEQ_MOD:
        tb.scoreboard.error(f"{sent} TLPs sent by the block, {delivered} delivered at the partner")
    if tb.lphy.retrain_requests:
        tb.scoreboard.error(f"retrain requested at cycles {tb.lphy.retrain_requests[:4]}")
    tb.scoreboard.check_outbound_writes()
    for address, value in tb.scoreboard.mirror.items():
        if tb.ep_mem32[address - EP_BAR32] != value:
            tb.scoreboard.error(f"endpoint memory at {address:#x} differs from the writes")
            break
    tb.final_check()
    assert len(trials.done) == len(names) * len(DELAYS), f"{len(trials.done)} trials run"
    assert sum(len(t["resent"]) for t in trials.done), "no trial led to a replay"
    assert ports.next_cycle, "no replay index read of the entry written in the cycle before"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def replay_timing_one_outstanding(dut):
    """One TLP outstanding: a Nak 0 to 20 cycles after a TLP, naming it or the one before."""
    await run_trials(dut, seed=7601, outstanding=1, names=("newest", "before"), tx_rate=1.0,
                     sizes=(16,), paces=tuple(range(6, 40, 5)))


@cocotb.test()
async def replay_timing_few_outstanding(dut):
    """Four TLPs outstanding: the Nak names the newest, the one before or the last acknowledged."""
    await run_trials(dut, seed=7602, outstanding=4, names=("newest", "before", "oldest"), tx_rate=1.0,
                     sizes=SIZES, paces=tuple(range(2, 30, 3)))


@cocotb.test()
async def replay_timing_backpressure(dut):
    """The same with two outstanding under LPHY back-pressure (ready on 0.684 of the cycles)."""
    await run_trials(dut, seed=7603, outstanding=2, names=("newest", "before", "oldest"), tx_rate=0.684,
                     sizes=SIZES, paces=tuple(range(2, 30, 3)))
