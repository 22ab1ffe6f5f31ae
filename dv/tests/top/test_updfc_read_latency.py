# =============================================================================
# test_updfc_read_latency.py : request latency beside received UpdateFCs
# =============================================================================

import collections

import cocotb
from cocotbext.pcie.core.dllp import Dllp

from frp_env import crc
from frp_env.dl_ports import VcPortMonitor, header_kind, header_tc
from frp_env.partner import FC_NAMES, FC_NP, FC_P, fc_kind
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import READ_TO_PHY_MAX_CYCLES
from test_tl_env import pattern
from test_vc_env import TC_VC0, TC_VC1, VcTb

REG_UPDFC_INTERVAL = 0x030
BLOCK_UPDFC_INTERVAL = 4096

# the partner's own UpdateFC timer, far beyond the sweeps
QUIET_INTERVAL = 1_000_000
RANDOM_INTERVAL = 16
RANDOM_READS = 120

OFFSETS = range(-16, 16)
ATTEMPTS = 4
LEAD = 40
FIRST_LAG = 2

READ_ID = 1
READ_SIZE = 2
WRITE_ID = 2
WRITE_BYTES = 4

READ_KINDS = ((0b000, 0), (0b001, 0))
WRITE_KINDS = ((0b010, 0), (0b011, 0))


# =============================================================================
# Monitor and harness
# =============================================================================

class FcMonitor(VcPortMonitor):
    """Flow control DLLPs the block samples: (edge, kind, FC type, VC, header, data)."""

    def __init__(self):
        super().__init__()
        self.fc = []

    def _ended(self, edge):
        if self.open_dllp:
            frame = b"".join(word.to_bytes(4, "little") for word in self.open)
            if len(frame) == 8 and crc.dllp_ok(frame):
                try:
                    dllp = Dllp.unpack(frame[:4])
                except ValueError:
                    dllp = None
                kind, fc_type = fc_kind(dllp) if dllp is not None else (None, None)
                if kind is not None:
                    self.fc.append((edge, kind, fc_type, dllp.vc, dllp.hdr_fc, dllp.data_fc))
        super()._ended(edge)

    def updates(self, fc_type, vc, first=0):
        return [entry for entry in self.fc[first:]
                if entry[1] == "UpdateFC" and entry[2] == fc_type and entry[3] == vc]


class Trial:
    __slots__ = ("wanted", "offset", "latency", "handshake", "ends")

    def __init__(self, wanted):
        self.wanted = wanted
        self.offset = None
        self.latency = None
        self.handshake = None
        self.ends = None


class LatencyTb(VcTb):
    """The VC harness with timed UpdateFCs from the partner and one request at a time."""

    def __init__(self, dut, seed, updfc_interval=QUIET_INTERVAL, budget=120_000):
        super().__init__(dut, seed=seed, budget=budget, slave_backpressure=False,
                         axi_backpressure=False, tx_rate=1.0, updfc_interval=updfc_interval)
        self.fc_monitor = FcMonitor()
        self.lphy.monitors.append(self.fc_monitor)
        self.timed_fc = []
        self.lag = {"R": FIRST_LAG, "W": FIRST_LAG}
        self.requests = 0
        tick = self.partner.tick

        # The partner ticks just before the LPHY packs the next receive beat,
        # so a DLLP queued here goes out in the beat the block samples next.
        def timed_tick(cycle):
            tick(cycle)
            due = [item for item in self.timed_fc if item[0] <= cycle]
            if due:
                self.timed_fc = [item for item in self.timed_fc if item[0] > cycle]
                for _, vc, fc_type, hdr, data in due:
                    self.partner.send_fc_dllp("UpdateFC", fc_type, vc, hdr, data)
        self.partner.tick = timed_tick

    async def start(self, vc1=False):
        await self.reset()
        await self.write_reg(REG_UPDFC_INTERVAL, BLOCK_UPDFC_INTERVAL)
        await self.bring_up()
        if vc1:
            await self.vc1_on()
        self.fill_endpoint(9)
        self.track_responses()

    # -------------------------------------------------------------------------
    # Partner limits
    # -------------------------------------------------------------------------

    def allocated(self, vc, fc_type):
        link = self.partner.vc1 if vc else self.partner
        return tuple(link.rx_allocated[fc_type])

    def last_limit(self, vc, fc_type):
        """The limit of a type that the partner last gave the block, from the port."""
        updates = self.fc_monitor.updates(fc_type, vc)
        if not updates:
            raise AssertionError(f"no VC{vc} UpdateFC-{FC_NAMES[fc_type]} seen at the port")
        return updates[-1][4], updates[-1][5]

    async def settle(self):
        """Idle link: every TLP acknowledged both ways and no UpdateFC owed by the partner."""
        await self.quiesce()
        await self.wait_for(lambda: not self.partner.updfc_pending
                            and not self.partner.vc1.updfc_pending, 2000, "partner UpdateFCs sent")
        await self.cycles(24)

    # -------------------------------------------------------------------------
    # One request
    # -------------------------------------------------------------------------

    async def at(self, cycle):
        await self.wait_for(lambda: self.cycle >= cycle, max(cycle - self.cycle, 0) + 10,
                            f"cycle {cycle}")

    async def request(self, kind, offset, address, tc, update=None):
        """One read ("R") or write ("W") whose handshake follows an UpdateFC's end by offset.

        update is (VC, FC type) of a directed UpdateFC that repeats the limit
        last given, or None for the same request timing without it. Returns
        the trial with the offset seen at the ports.
        """
        await self.settle()
        self.requests += 1
        trial = Trial(offset)
        handshake = self.cycle + LEAD + self.lag[kind]
        send_at = handshake - offset - 1
        first_fc = len(self.fc_monitor.fc)
        if update is not None:
            vc, fc_type = update
            limit = self.last_limit(vc, fc_type)
            allocated = self.allocated(vc, fc_type)
            if limit != allocated:
                raise AssertionError(f"VC{vc} {FC_NAMES[fc_type]} limit {limit} at the port, "
                                     f"{allocated} at the partner")
            self.timed_fc.append((send_at, vc, fc_type, *limit))

        log = self.vc_log["s_ar" if kind == "R" else "s_aw"]
        first = len(log)
        first_tx = len(self.vc_ports.tx)
        first_partner = len(self.partner_log)
        await self.at(handshake - self.lag[kind])
        issued = self.cycle
        if kind == "R":
            self.expect_response("R", READ_ID, {tl.AXI_OKAY}, f"read at {address:#x}")
            event = self.axi.init_read(address, 4, arid=READ_ID, size=READ_SIZE, user=tc)
        else:
            data = pattern(address & 0xFFFF, WRITE_BYTES)
            self.expect_response("B", WRITE_ID, {tl.AXI_OKAY}, f"write at {address:#x}")
            event = self.axi_write(address, data, tc=tc, awid=WRITE_ID)
        await self.wait_for(lambda: len(log) > first, 500, f"{kind} handshake")
        trial.handshake = log[first][0]
        self.lag[kind] = trial.handshake - issued

        kinds = READ_KINDS if kind == "R" else WRITE_KINDS

        def sent():
            return [edge for edge, dw0 in self.vc_ports.tx[first_tx:]
                    if header_kind(dw0) in kinds and header_tc(dw0) == tc
                    and edge >= trial.handshake]
        await self.wait_for(sent, 2000, f"{kind} TLP of TC{tc} on the LPHY")
        trial.latency = sent()[0] - trial.handshake

        await event.wait()
        await self.check_outcome(kind, event.data, address, tc, first_partner)
        if update is not None:
            await self.wait_for(lambda: self.cycle > send_at + 4, 100, "the directed UpdateFC")
            ends = [entry[0] for entry in self.fc_monitor.updates(update[1], update[0], first_fc)
                    if entry[0] > send_at]
            if not ends:
                raise AssertionError(f"the directed UpdateFC due at cycle {send_at} never reached the block")
            trial.ends = ends[0]
            trial.offset = trial.handshake - trial.ends
        return trial

    async def check_outcome(self, kind, result, address, tc, first_partner):
        if kind == "W":
            if result.resp != tl.AXI_OKAY:
                self.scoreboard.error(f"write at {address:#x}: response {result.resp}")
            return
        if result.resp != tl.AXI_OKAY:
            self.scoreboard.error(f"read at {address:#x}: response {result.resp}")
        if bytes(result.data) != self.endpoint_bytes(address, 4):
            self.scoreboard.error(f"read at {address:#x}: data differs from the endpoint memory")
        heads = [tlpmod.decode(raw) for _, raw in self.partner_log[first_partner:]
                 if tlpmod.decode(raw).is_mem and not tlpmod.decode(raw).has_data]
        if len(heads) != 1:
            self.scoreboard.error(f"read at {address:#x}: {len(heads)} read TLPs at the partner")
        for head in heads:
            self._rule(tl.check_read_tlp, self.cfg, head, None, tc)
            if tlpmod.requested_bytes(head) != list(range(address, address + 4)):
                self.scoreboard.error(f"read at {address:#x}: TLP asks for other bytes")
        self.scoreboard.checks += 1

    async def aimed(self, kind, offset, address, tc, update):
        """A request at an offset, repeated until the ports show that offset."""
        trials = []
        for _ in range(ATTEMPTS):
            trial = await self.request(kind, offset, address, tc, update)
            trials.append(trial)
            if trial.offset == offset:
                return trial, trials
        raise AssertionError(f"offset {offset} not reached in {ATTEMPTS} attempts, "
                             f"seen {[t.offset for t in trials]}")

    async def finish(self):
        await self.settle()
        self.scoreboard.check_outbound_writes()
        self.check_exactly_one_outcome()
        self.final_check()


def address_of(n):
    return EP_BAR32 + 0x100 * (n % 256) + 4 * (n % 61)


# =============================================================================
# Read sweeps
# =============================================================================

async def read_sweep(tb, vc, tc):
    """One read at each offset from an UpdateFC-NP that repeats the limit."""
    latencies = {}
    for n, offset in enumerate(OFFSETS):
        trial, trials = await tb.aimed("R", offset, address_of(n), tc, (vc, FC_NP))
        latencies[offset] = trial.latency
        for extra in trials[:-1]:
            if extra.latency > READ_TO_PHY_MAX_CYCLES:
                tb.scoreboard.error(f"VC{vc} read at offset {extra.offset}: {extra.latency} cycles")
    tb.log.info("VC%d read latency by offset of the AR from the UpdateFC-NP end: %s", vc, latencies)
    tb.log.info("%d reads for %d offsets", tb.requests, len(OFFSETS))
    slow = {offset: cycles for offset, cycles in latencies.items() if cycles > READ_TO_PHY_MAX_CYCLES}
    if slow:
        tb.scoreboard.error(f"VC{vc} 3-DW reads above {READ_TO_PHY_MAX_CYCLES} cycles at offsets "
                            f"(offset: cycles) {slow}")
    tb.scoreboard.checks += 1


@cocotb.test()
async def updfc_np_offset_sweep(dut):
    """A VC0 3-DW read reaches the LPHY within 10 cycles at every offset from a repeated UpdateFC-NP."""
    tb = LatencyTb(dut, seed=9101)
    await tb.start()
    await read_sweep(tb, 0, TC_VC0)
    await tb.finish()


@cocotb.test()
async def updfc_np_offset_sweep_vc1(dut):
    """The same sweep for a TC3 read on a negotiated VC1 beside a repeated VC1 UpdateFC-NP."""
    tb = LatencyTb(dut, seed=9102)
    await tb.start(vc1=True)
    await read_sweep(tb, 1, TC_VC1)
    await tb.finish()


@cocotb.test()
async def updfc_np_random_phase(dut):
    """120 VC0 reads at random phases of the partner's UpdateFC timer, each within 10 cycles."""
    tb = LatencyTb(dut, seed=9103, updfc_interval=RANDOM_INTERVAL)
    await tb.start()
    rng = tb.rng
    samples = []
    phases = collections.Counter()
    slow_phases = collections.Counter()
    for n in range(RANDOM_READS):
        await tb.settle()
        await tb.cycles(rng.randrange(2 * RANDOM_INTERVAL))
        log = tb.vc_log["s_ar"]
        first = len(log)
        first_tx = len(tb.vc_ports.tx)
        first_partner = len(tb.partner_log)
        address = address_of(n)
        tb.expect_response("R", READ_ID, {tl.AXI_OKAY}, f"read at {address:#x}")
        event = tb.axi.init_read(address, 4, arid=READ_ID, size=READ_SIZE, user=TC_VC0)
        await tb.wait_for(lambda: len(log) > first, 500, "AR handshake")
        handshake = log[first][0]

        def sent():
            return [edge for edge, dw0 in tb.vc_ports.tx[first_tx:]
                    if header_kind(dw0) in READ_KINDS and edge >= handshake]
        await tb.wait_for(sent, 2000, "read TLP on the LPHY")
        latency = sent()[0] - handshake
        samples.append(latency)
        await event.wait()
        await tb.check_outcome("R", event.data, address, TC_VC0, first_partner)
        ends = [entry[0] for entry in tb.fc_monitor.updates(FC_NP, 0) if entry[0] <= handshake]
        phase = handshake - ends[-1] if ends else -1
        phases[phase] += 1
        if latency > READ_TO_PHY_MAX_CYCLES:
            slow_phases[phase] += 1

    histogram = dict(sorted(collections.Counter(samples).items()))
    tb.log.info("read latency at random phases: %s cycles (count)", histogram)
    tb.log.info("AR handshakes by cycles after the last UpdateFC-NP end: %s", dict(sorted(phases.items())))
    missed = [phase for phase in range(RANDOM_INTERVAL) if not phases[phase]]
    if missed:
        tb.scoreboard.error(f"no read had its AR handshake {missed} cycles after an UpdateFC-NP end")
    slow = [cycles for cycles in samples if cycles > READ_TO_PHY_MAX_CYCLES]
    if slow:
        tb.scoreboard.error(f"{len(slow)} of {RANDOM_READS} 3-DW reads took more than "
                            f"{READ_TO_PHY_MAX_CYCLES} cycles to the LPHY, worst {max(slow)}, "
                            f"by cycles after the last UpdateFC-NP end {dict(slow_phases)}")
    tb.scoreboard.checks += 1
    await tb.finish()


# =============================================================================
# Posted write
# =============================================================================

@cocotb.test()
async def updfc_p_offset_sweep(dut):
    """A posted write leaves as early beside a repeated UpdateFC-P as without it, at every offset.

    The documents give no latency figure for an outbound write, so each
    offset is run twice in the same run, once with a directed UpdateFC-P
    that repeats the posted limit the partner last gave and once with the
    same request timing and no UpdateFC, and the two latencies from the AW
    handshake to the write TLP's first DW on the LPHY must be equal. A
    valid UpdateFC that changes no limit must not delay a TLP whose credits
    suffice under both limits, because the credit gate is checked against
    the limits the partner advertised (PCI Express Base Specification,
    Flow Control).
    """
    tb = LatencyTb(dut, seed=9104)
    await tb.start()
    pairs = {}
    for n, offset in enumerate(OFFSETS):
        trial, _ = await tb.aimed("W", offset, address_of(2 * n), TC_VC0, (0, FC_P))
        plain = await tb.request("W", offset, address_of(2 * n + 1), TC_VC0)
        pairs[offset] = (trial.latency, plain.latency)
    tb.log.info("write latency by offset of the AW from the UpdateFC-P end (with, without): %s", pairs)
    tb.log.info("%d writes for %d offsets", tb.requests, len(OFFSETS))
    later = {offset: pair for offset, pair in pairs.items() if pair[0] != pair[1]}
    if later:
        tb.scoreboard.error(f"a repeated UpdateFC-P changed the write latency at offsets "
                            f"(offset: with, without) {later}")
    tb.scoreboard.checks += 1
    await tb.finish()
