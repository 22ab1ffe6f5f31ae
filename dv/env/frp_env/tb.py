# =============================================================================
# tb.py : top-level testbench harness of the root port
# =============================================================================

import bisect
import collections
import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster, AxiRam
from cocotbext.pcie.core import MemoryEndpoint
from cocotbext.pcie.core.tlp import Tlp
from cocotbext.pcie.core.utils import PcieId

from frp_model import Config
from frp_model import inbound, linkdown, outbound, regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model import vc as vcmod
from frp_model.config import CLOCK_PERIOD_PS, link_tlp_rate

from .dl_ports import VcPortMonitor, header_kind, header_tc
from .lphy import LphyModel, read_control, read_data
from .partner import LinkPartner

RAM_SIZE = 1 << 24
EP_BAR32 = 0x8000_0000
EP_BAR64 = 0x0000_0020_0000_0000
EP_REGION = 1 << 20
EP_ID = PcieId(1, 0, 0)

# inbound reads kept per VC to match the user field of an AR
READS_KEPT = 1024
VC_STATUS_POLL = 16


class WatchdogExpired(AssertionError):
    pass


# =============================================================================
# Scoreboard
# =============================================================================

class Scoreboard:
    """Collects every check against the model and fails on the first miss."""

    def __init__(self, tb, link_loss=False):
        self.tb = tb
        self.cfg = tb.cfg
        self.errors = []
        self.link_loss = link_loss
        if link_loss:
            self.inbound = linkdown.InboundPeriods(self.cfg, tb.partner)
            self.inbound_vc1 = linkdown.InboundPeriods(self.cfg, tb.partner)
            self.outbound = linkdown.OutboundPeriods(self.cfg, tb.partner)
        else:
            self.inbound = inbound.InboundWriteOrder(self.cfg)
            self.inbound_vc1 = inbound.InboundWriteOrder(self.cfg)
        self.outbound_tlps = []
        self.expected_write_bytes = []
        self.expected_tc_bytes = {}
        self.inbound_ends = {vcmod.VC0: [], vcmod.VC1: []}
        self.inbound_tcs = {vcmod.VC0: [], vcmod.VC1: []}
        self.inbound_reads = {vcmod.VC0: [], vcmod.VC1: []}
        self.mirror = {}
        self.checks = 0

    def error(self, text):
        self.errors.append(f"cycle {self.tb.cycle}: {text}")

    # traffic seen at the partner and on AXI
    def inbound_order(self, vc):
        """The inbound write order model of a VC. Each VC keeps its own order on AXI."""
        return self.inbound_vc1 if vc == vcmod.VC1 else self.inbound

    def partner_sent(self, tlp):
        head = tlpmod.decode(tlp)
        vc, _ = vcmod.received_tlp(self.cfg.tc_map(), head)
        if vc is None:
            return
        order = self.inbound_order(vc)
        before = len(order.expected)
        order.link_delivered(tlp)
        if len(order.expected) > before:
            self.inbound_ends[vc].append(len(order.expected))
            self.inbound_tcs[vc].append(head.tc)
        elif head.is_mem and not head.has_data:
            wanted = tlpmod.requested_bytes(head)
            reads = self.inbound_reads[vc]
            reads.append((wanted[0], wanted[-1] + 1, head.tc))
            if len(reads) > READS_KEPT:
                del reads[0]

    def partner_received(self, tlp):
        self.outbound_tlps.append(bytes(tlp))
        if self.link_loss and tlp[0] >> 5 & 0b010 and tlp[0] & 0x1F == 0:
            self.outbound.tlp_received(bytes(tlp))

    def axi_master_write(self, pairs, axi_id=0, user=0):
        vc = vcmod.VC1 if axi_id == vcmod.AXI_ID[vcmod.VC1] else vcmod.VC0
        order = self.inbound_order(vc)
        start = len(order.observed)
        order.axi_written(pairs)
        if pairs and not self.link_loss:
            self._check_write_tc(vc, start, user)

    def _check_write_tc(self, vc, start, user):
        # the TLP whose bytes the burst starts in gives the TC
        index = bisect.bisect_right(self.inbound_ends[vc], start)
        if index < len(self.inbound_tcs[vc]):
            tc = self.inbound_tcs[vc][index]
            if tc != user:
                self.error(f"AXI master write on VC{vc} with user {user} carries a TLP of TC{tc}")

    def axi_master_read(self, address, axi_id, user):
        vc = vcmod.VC1 if axi_id == vcmod.AXI_ID[vcmod.VC1] else vcmod.VC0
        covering = [tc for first, end, tc in self.inbound_reads[vc] if first <= address < end]
        if covering and user not in covering:
            self.error(f"AXI master read at {address:#x} on VC{vc} with user {user}, "
                       f"reads of TC {sorted(set(covering))} cover it")

    def axi_slave_write(self, address, data, tc=0):
        pairs = [(address + k, b) for k, b in enumerate(data)]
        if tc:
            self.expected_tc_bytes.setdefault(tc, []).extend(pairs)
        else:
            self.expected_write_bytes.extend(pairs)
        for a, b in pairs:
            self.mirror[a] = b

    def expected_outbound_bytes(self):
        return len(self.expected_write_bytes) + sum(len(v) for v in self.expected_tc_bytes.values())

    # end of test checks
    def check_outbound_writes(self):
        if self.link_loss:
            board = self.outbound
            board.finish()
            self.tb.log.info("outbound writes %d in %d bursts (%s), %d answered SLVERR, %d lost, %d TLPs checked",
                             len(board.writes), len(board.bursts), "reported" if board.by_burst else "one a write",
                             sum(burst["resp"] == linkdown.AXI_SLVERR for burst in board.bursts),
                             board.lost_bursts, board.checks)
            self.errors.extend(f"outbound writes: {text}" for text in board.errors)
            self.checks += 1
            return
        writes = [raw for raw in self.outbound_tlps if raw[0] >> 5 & 0b010 and raw[0] & 0x1F == 0]
        tcs = {0} | set(self.expected_tc_bytes) | {(raw[1] >> 4) & 0x7 for raw in writes}
        for tc in sorted(tcs):
            expected = self.expected_write_bytes if tc == 0 else self.expected_tc_bytes.get(tc, [])
            carried = [raw for raw in writes if (raw[1] >> 4) & 0x7 == tc]
            try:
                outbound.check_mem_write_tlps(self.cfg, expected, carried, tc)
                self.checks += 1
            except outbound.OutboundError as exc:
                self.error(f"outbound writes of TC{tc}: {exc}")

    def check_inbound_writes(self):
        if self.link_loss:
            for vc in vcmod.VCS:
                order = self.inbound_order(vc)
                order.finish()
                self.errors.extend(f"VC{vc} {text}" if vc else text for text in order.errors)
            self.checks += 1
            return
        for vc in vcmod.VCS:
            order = self.inbound_order(vc)
            prefix = f"VC{vc} " if vc else ""
            self.errors.extend(f"{prefix}{text}" for text in order.errors)
            if not order.complete():
                self.error(f"{prefix}inbound writes: {len(order.observed)} bytes on AXI, "
                           f"{len(order.expected)} sent")
        self.checks += 1

    def check_link(self):
        tb = self.tb
        for text in tb.partner.violations:
            self.errors.append(f"partner: {text}")
        for text in tb.lphy.unpacker.faults:
            self.errors.append(f"LPHY framing: {text}")
        for text in tb.lphy.unknown[:5]:
            self.errors.append(f"unknown value: {text}")
        for text in tb.dl_up_faults:
            self.errors.append(f"DL_Up: {text}")
        self.checks += 1

    def final(self):
        self.check_link()
        if not self.link_loss:
            self.errors.extend(f"inbound strobes: {text}" for text in self.inbound.strobe_errors[:5])
            self.errors.extend(f"VC1 inbound strobes: {text}"
                               for text in self.inbound_vc1.strobe_errors[:5])
        if self.errors:
            raise AssertionError("scoreboard:\n  " + "\n  ".join(self.errors[:20]))
        if not self.checks:
            raise AssertionError("scoreboard ran no check")


# =============================================================================
# Harness
# =============================================================================

class FrpTb:
    def __init__(self, dut, seed=1, budget=200_000, credits=None, link_up_at_reset=False,
                 axi_backpressure=True, link_loss=False, **partner_args):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.budget = budget
        self.cfg = Config()
        self.cycle = 0
        self.log = dut._log

        self.partner = LinkPartner(seed=seed + 1, credits=credits, **partner_args)
        self.cfg.partner = lambda: self.partner.credits
        self.cfg.partner_vc1 = lambda: self.partner.vc1_credits
        self.cfg.vc_map = vcmod.TcMap()
        self.lphy = LphyModel(dut, self.partner, seed=seed + 2)
        if link_up_at_reset:
            self.lphy.link_up = True
            self.partner.assume_active()
        self.lphy.idle_inputs()
        self.vc_ports = VcPortMonitor()
        self.lphy.monitors.append(self.vc_ports)
        self.partner.flush_on_link_down = link_loss
        self.scoreboard = Scoreboard(self, link_loss)
        self.cover = collections.Counter()

        self.partner.on_tlp = self._partner_tlp
        self.partner_send = self.partner.send_tlp
        self.partner.send_tlp = self._partner_send_tlp

        # Reset falls before the first clock edge. It starts high so that the
        # fall is an edge, because the simulator only applies an asynchronous
        # reset on the edge and the flops start from random values.
        dut.rst_ni.value = Immediate(1)
        cocotb.start_soon(self._power_on_reset())
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))

        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk_i, dut.rst_ni,
                             reset_active_level=False)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                          reset_active_level=False, size=RAM_SIZE)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk_i)
        if axi_backpressure:
            self._backpressure()

        self.endpoint = self._endpoint()

        self.dl_up = 0
        self.dl_up_events = []
        self.dl_up_faults = []
        self.dl_up_fall = []
        self.link_fell_at = None
        self.aw_queue = []
        self.w_beats = []
        self.w_bursts = []
        self.master_faults = []
        self.vc_log = {"s_aw": [], "s_ar": [], "s_b": [], "s_r": [], "m_aw": [], "m_ar": [],
                       "m_awvalid": [], "out_tlps": []}
        self._m_awvalid = 0
        self.b_order = None
        self.r_order = None
        self.bursts_owed = None
        self.vc1_en_log = [(0, False)]
        self.vc_totals = {"out": {vc: 0 for vc in vcmod.VCS}, "in": {vc: 0 for vc in vcmod.VCS}}
        self.in_reset = True
        cocotb.start_soon(self._run())
        cocotb.start_soon(self._write_covers())

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------

    async def _power_on_reset(self):
        await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
        self.dut.rst_ni.value = 0

    def _backpressure(self):
        def pause(rate, seed):
            rng = random.Random(seed)
            while True:
                yield rng.random() < rate
        ram = self.ram
        ram.write_if.aw_channel.set_pause_generator(pause(0.2, self.seed + 10))
        ram.write_if.w_channel.set_pause_generator(pause(0.2, self.seed + 11))
        ram.write_if.b_channel.set_pause_generator(pause(0.2, self.seed + 12))
        ram.read_if.ar_channel.set_pause_generator(pause(0.2, self.seed + 13))
        ram.read_if.r_channel.set_pause_generator(pause(0.2, self.seed + 14))

    def _endpoint(self):
        endpoint = MemoryEndpoint()
        endpoint.pcie_id = EP_ID
        endpoint.pcie_cap.max_payload_size = 2
        endpoint.pcie_cap.extended_tag_field_enable = True
        bar32 = endpoint.bar_ptr
        self.ep_mem32 = endpoint.add_mem_region(EP_REGION)
        bar64 = endpoint.bar_ptr
        self.ep_mem64 = endpoint.add_prefetchable_mem_region(EP_REGION)
        endpoint.bar[bar32] = EP_BAR32
        endpoint.bar[bar64] = (EP_BAR64 & 0xFFFF_FFF0) | 0xC
        endpoint.bar[bar64 + 1] = EP_BAR64 >> 32
        endpoint.memory_space_enable = True
        endpoint.bus_master_enable = True

        async def upstream(tlp):
            self.partner.send_tlp(tlp.pack())
        endpoint.upstream_tx_handler = upstream
        return endpoint

    def _partner_send_tlp(self, tlp, note=None, vc=None):
        self.partner_send(tlp, note, vc=vc)

    def _partner_tlp(self, raw, seq):
        self.scoreboard.partner_received(raw)
        tc, kind = (raw[1] >> 4) & 0x7, header_kind(raw[0])
        self.vc_log["out_tlps"].append((self.cycle, tc, kind))
        if kind in ((0b010, 0), (0b011, 0)):
            self.vc_totals["out"][self.cfg.vc_of(tc) or vcmod.VC0] += 1
        if (raw[0] & 0x18) == 0x10:
            return
        tlp = Tlp.unpack(bytes(raw))
        cocotb.start_soon(self.endpoint.upstream_recv(tlp))

    # -------------------------------------------------------------------------
    # Cover points
    # -------------------------------------------------------------------------

    def covers(self):
        counts = {}
        for prefix, table in (("partner", self.partner.cover), ("lphy", self.lphy.cover),
                              ("test", self.cover)):
            for name, count in table.items():
                counts[f"{prefix}.{name}"] = count
        return dict(sorted(counts.items()))

    async def _write_covers(self):
        # The test's tasks are cancelled when it ends, so the file is written
        # on the way out whether the test passed or not.
        results = os.environ.get("COCOTB_RESULTS_FILE")
        try:
            await Event().wait()
        finally:
            if results:
                path = Path(results)
                path.with_name(path.stem + ".cover.json").write_text(
                    json.dumps(self.covers(), indent=1) + "\n")

    # -------------------------------------------------------------------------
    # Clock loop
    # -------------------------------------------------------------------------

    async def _run(self):
        dut = self.dut
        partner = self.partner
        transmit_new = partner._transmit_new

        def sent_new(item):
            packet = transmit_new(item)
            if not packet.err:
                self.scoreboard.partner_sent(item[1])
            return packet
        partner._transmit_new = sent_new

        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle > self.budget:
                raise WatchdogExpired(f"cycle budget of {self.budget} spent")
            self.lphy.step(self.cycle, self.in_reset)
            if self.in_reset:
                self.dl_up = 0
                continue
            self._watch_dl_up()
            self._watch_axi_master()
            self._watch_vc_pins()

    def _watch_dl_up(self):
        # Reads after an edge show the values from before it. LinkUp driven
        # after edge c is first sampled at edge c + 1, so a DL_Up read low at
        # cycle n fell n - c - 1 edges after the block saw LinkUp low.
        dl_up = read_control(self.dut.dl_up_o, self.lphy.unknown, f"cycle {self.cycle}")
        if self.lphy.last_fall == self.cycle and self.dl_up:
            self.link_fell_at = self.cycle
        if dl_up != self.dl_up:
            self.dl_up_events.append((self.cycle, dl_up))
            # A rise read at cycle n was decided from the LinkUp driven at
            # cycle n - 2, so a drop made at cycle n - 1 or n came after it.
            dropped_after = self.lphy.last_fall is not None and self.lphy.last_fall >= self.cycle - 1
            if dl_up and not self.lphy.link_up and not dropped_after:
                self.dl_up_faults.append(f"rose at cycle {self.cycle} with LinkUp low")
            if dl_up and self.partner.fi2_trigger_sent is None and not dropped_after:
                self.dl_up_faults.append(f"rose at cycle {self.cycle} before the partner sent InitFC2")
            if not dl_up and self.link_fell_at is not None:
                self.dl_up_fall.append(self.cycle - self.link_fell_at - 1)
                self.link_fell_at = None
            self.dl_up = dl_up
        if self.link_fell_at is not None and self.lphy.link_up:
            self.dl_up_faults.append(f"stayed high through the LinkUp drop at cycle {self.link_fell_at}")
            self.link_fell_at = None

    def _watch_axi_master(self):
        dut = self.dut
        unknown = self.lphy.unknown
        where = f"cycle {self.cycle}"

        def control(handle):
            return read_control(handle, unknown, where)

        if control(dut.m_axi_awvalid) and control(dut.m_axi_awready):
            awid, awuser = control(dut.m_axi_awid), control(dut.m_axi_awuser)
            address = control(dut.m_axi_awaddr)
            self._master_fields(awid, awuser, "AW", address)
            self.aw_queue.append((address, control(dut.m_axi_awlen), control(dut.m_axi_awsize),
                                  awid, awuser))
        if control(dut.m_axi_arvalid) and control(dut.m_axi_arready):
            arid, aruser = control(dut.m_axi_arid), control(dut.m_axi_aruser)
            address = control(dut.m_axi_araddr)
            self._master_fields(arid, aruser, "AR", address)
            self.vc_log["m_ar"].append((self.cycle, arid, aruser, address))
            if not self.scoreboard.link_loss:
                self.scoreboard.axi_master_read(address, arid, aruser)
        if control(dut.m_axi_wvalid) and control(dut.m_axi_wready):
            data = read_data(dut.m_axi_wdata).to_bytes(128, "little")
            self.w_beats.append((data, control(dut.m_axi_wstrb)))
            if control(dut.m_axi_wlast):
                self.w_bursts.append(self.w_beats)
                self.w_beats = []

        # AXI lets a W burst complete before its AW, so bursts wait for their
        # address and pair with AWs in order.
        while self.aw_queue and self.w_bursts:
            address, length, size, awid, awuser = self.aw_queue.pop(0)
            burst = self.w_bursts.pop(0)
            if length + 1 != len(burst):
                self.scoreboard.error(f"AW len {length} with {len(burst)} W beats")
            beats = [b for b, _ in burst]
            strobes = [s for _, s in burst]
            pairs = outbound.axi_write_bytes(address, beats, strobes, size)
            if not pairs and self.scoreboard.link_loss:
                self.scoreboard.error(f"AXI master write burst at {address:#x} of {length + 1} beats "
                                      f"with no byte strobed")
            if not self.scoreboard.link_loss:
                vc = vcmod.VC1 if awid == vcmod.AXI_ID[vcmod.VC1] else vcmod.VC0
                self.scoreboard.inbound_order(vc).axi_strobes(address, size, strobes)
            self.scoreboard.axi_master_write(pairs, awid, awuser)

    def _master_fields(self, axi_id, user, kind, address):
        problem = vcmod.check_master_fields(self.cfg.tc_map(), axi_id, user, kind)
        if problem is not None:
            self.scoreboard.error(f"AXI master {problem}, address {address:#x}")

    def _watch_vc_pins(self):
        dut = self.dut
        cycle = self.cycle
        log = self.vc_log
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            log["s_aw"].append((cycle, int(dut.s_axi_awid.value), int(dut.s_axi_awuser.value),
                                int(dut.s_axi_awaddr.value)))
            if self.bursts_owed is not None:
                self._burst_started(dut)
        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            log["s_ar"].append((cycle, int(dut.s_axi_arid.value), int(dut.s_axi_aruser.value),
                                int(dut.s_axi_araddr.value)))
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            bid, bresp = int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value)
            log["s_b"].append((cycle, bid, bresp))
            if self.b_order is not None:
                self.b_order.response(cycle, bid, bresp)
            if self.bursts_owed is not None:
                self._burst_answered(bid, bresp)
        if (int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value)
                and int(dut.s_axi_rlast.value)):
            rid, rresp = int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value)
            log["s_r"].append((cycle, rid, rresp))
            if self.r_order is not None:
                self.r_order.response(cycle, rid, rresp)
        awvalid = int(dut.m_axi_awvalid.value)
        if awvalid and not self._m_awvalid:
            log["m_awvalid"].append((cycle, int(dut.m_axi_awid.value)))
        self._m_awvalid = awvalid
        if awvalid and int(dut.m_axi_awready.value):
            awid = int(dut.m_axi_awid.value)
            log["m_aw"].append((cycle, awid, int(dut.m_axi_awuser.value),
                                int(dut.m_axi_awaddr.value)))
            self.vc_totals["in"][vcmod.vc_of_id(awid)] += 1

    # -------------------------------------------------------------------------
    # AXI slave bursts for the link loss scoreboard
    # -------------------------------------------------------------------------

    def follow_bursts(self):
        """Report every AXI slave AW and B handshake to the link loss scoreboard.

        The block answers each AXI burst on its own, so a write that the AXI
        master splits is judged burst by burst. Call this before the first
        outbound write.
        """
        if not self.scoreboard.link_loss:
            raise ValueError("bursts are followed only by the link loss scoreboard")
        self.scoreboard.outbound.follow_bursts()
        self.bursts_owed = {}

    def _burst_started(self, dut):
        burst = self.scoreboard.outbound.burst_started(
            int(dut.s_axi_awaddr.value), int(dut.s_axi_awlen.value) + 1, 1 << int(dut.s_axi_awsize.value))
        self.bursts_owed.setdefault(int(dut.s_axi_awid.value), []).append(burst)

    def _burst_answered(self, bid, bresp):
        # B responses of one ID come in the order of its AWs
        owed = self.bursts_owed.get(bid)
        if not owed:
            self.scoreboard.error(f"AXI slave B on ID {bid} with no burst owed on it")
            return
        self.scoreboard.outbound.burst_response(owed.pop(0), bresp)

    # -------------------------------------------------------------------------
    # Steps for tests
    # -------------------------------------------------------------------------

    async def reset(self, cycles=10):
        self.in_reset = True
        self.dut.rst_ni.value = 0
        await self.cycles(cycles)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.aw_queue = []
        self.w_beats = []
        self.w_bursts = []

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def wait_for(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return self.cycle
            await RisingEdge(self.dut.clk_i)
        if predicate():
            return self.cycle
        raise WatchdogExpired(f"{what} not seen within {limit} cycles; {self.describe()}")

    def describe(self):
        partner = self.partner
        stats = ", ".join(f"{k}={v}" for k, v in sorted(partner.stats.items()))
        return (f"cycle {self.cycle}, LinkUp {int(self.lphy.link_up)}, DL_Up {self.dl_up}, "
                f"partner {partner.state}, events {partner.events[-8:]}, "
                f"link events {self.lphy.link_events[-6:]}, stats {stats}, "
                f"violations {partner.violations[:3]}")

    def outbound_done(self):
        board = self.scoreboard
        writes = [raw for raw in board.outbound_tlps if raw[0] >> 5 & 0b010 and raw[0] & 0x1F == 0]
        carried = sum(len(tlpmod.enabled_bytes(tlpmod.decode(raw))) for raw in writes)
        return carried >= board.expected_outbound_bytes()

    def inbound_done(self):
        partner = self.partner
        return (not partner.tl_queue and not partner.vc1.queue and not partner.replay
                and not partner.replay_queue and self.scoreboard.inbound.complete()
                and self.scoreboard.inbound_vc1.complete())

    async def bring_up(self, limit=20_000):
        if not self.lphy.link_up and self.lphy.up_at is None:
            self.lphy.start_link(20)
        await self.wait_for(lambda: self.dl_up and self.partner.state == "DL_Active",
                            limit, "DL_Up")
        return self.cycle

    async def quiesce(self, limit=50_000):
        """Wait until the partner has nothing queued and every TLP is acknowledged."""
        await self.wait_for(lambda: self.partner.idle() and not self.partner.replay,
                            limit, "partner idle")

    def track_responses(self):
        """Check every later B and last R beat on the AXI slave against expect_response().

        Each request issued from then on must be announced, in its ID's
        order, before its response can arrive.
        """
        self.b_order = vcmod.ResponseOrder("B")
        self.r_order = vcmod.ResponseOrder("R")

    def expect_response(self, kind, axi_id, allowed=None, note=""):
        """The next request of an ID on "B" or "R" may get one of allowed (AXI codes), None for any."""
        order = self.b_order if kind == "B" else self.r_order
        order.request(axi_id, allowed, note)

    def final_check(self):
        for order in (self.b_order, self.r_order):
            if order is None:
                continue
            self.scoreboard.errors.extend(order.errors)
            if order.owed():
                self.scoreboard.error(f"{order.owed()} {order.kind} responses never came")
            self.scoreboard.checks += 1
        self.scoreboard.final()

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    async def read_reg(self, offset):
        value = await self.apb.read(offset)
        if isinstance(value, (bytes, bytearray)):
            value = int.from_bytes(value, "little")
        return value

    async def write_reg(self, offset, value, error_expected=False):
        """APB write. error_expected states that the write must get PSLVERR."""
        await self.apb.write(offset, value, error_expected=error_expected)

    async def error_count(self, error):
        return await self.read_reg(tl.REG_ERR_COUNT + 4 * error)

    async def error_counts(self):
        """ERR_COUNT of every error, 0 to 24."""
        return [await self.error_count(e) for e in range(regmap.ERRORS)]

    # -------------------------------------------------------------------------
    # Virtual channels
    # -------------------------------------------------------------------------

    async def set_vc_maps(self, vc0_map, vc1_map):
        """Write both TC/VC maps (bit t for TC t) with VC1 left disabled.

        TC0 is always VC0 whatever the bits say. The model map follows.
        """
        tcmap = vcmod.TcMap(vc0_map, vc1_map, False)
        await self.write_reg(vcmod.REG_VC_CTRL, tcmap.ctrl())
        self.cfg.vc_map = tcmap

    async def enable_vc1(self, vc0_map=None, vc1_map=None, one_write=True):
        """Set the maps, when given, and VC_CTRL.vc1_en.

        With one_write the maps and the enable go in one APB write, else the
        maps are written first and the enable after them. The maps must not
        change while VC1 is enabled, so call this with VC1 disabled.
        """
        tcmap = self.cfg.tc_map().copy()
        if vc0_map is not None:
            tcmap.vc0 = (vc0_map | 0x01) & 0xFF
        if vc1_map is not None:
            tcmap.vc1 = vc1_map & 0xFE
        tcmap.vc1_en = False
        if not one_write:
            await self.write_reg(vcmod.REG_VC_CTRL, tcmap.ctrl())
        tcmap.vc1_en = True
        await self.write_reg(vcmod.REG_VC_CTRL, tcmap.ctrl())
        self.cfg.vc_map = tcmap
        self.vc1_en_log.append((self.cycle, True))

    async def disable_vc1(self):
        """Clear vc1_en with the maps kept. VC1 TCs are unmapped from then on."""
        tcmap = self.cfg.tc_map().copy()
        tcmap.vc1_en = False
        await self.write_reg(vcmod.REG_VC_CTRL, tcmap.ctrl())
        self.cfg.vc_map = tcmap
        self.vc1_en_log.append((self.cycle, False))

    async def set_vc_weights(self, vc0_weight, vc1_weight):
        """VC_ARB for weights of 1 to 64 TLPs per round."""
        await self.write_reg(vcmod.REG_VC_ARB, vcmod.vc_arb_value(vc0_weight, vc1_weight))

    async def set_vc1_share(self, entries, beats):
        await self.write_reg(vcmod.REG_VC1_SHARE, vcmod.vc1_share_value(entries, beats))

    async def vc_status(self):
        """VC_STATUS as a dict of its fields."""
        value = await self.read_reg(vcmod.REG_VC_STATUS)
        return {"ready": bool(value & vcmod.STATUS_READY),
                "pending": bool(value & vcmod.STATUS_PENDING),
                "state": (value & vcmod.STATUS_STATE_MASK) >> vcmod.STATUS_STATE_SHIFT,
                "idle": bool(value & vcmod.STATUS_IDLE),
                "value": value}

    async def vc_discard(self):
        return await self.read_reg(vcmod.REG_VC_DISCARD)

    async def clear_vc_discard(self, strobe=0xF):
        """Clear VC_DISCARD, which any write with a byte strobe set does."""
        await self.apb.write(vcmod.REG_VC_DISCARD, 0, strb=strobe)

    def vc1_enabled_at(self, cycle):
        enabled = False
        for when, level in self.vc1_en_log:
            if when > cycle:
                break
            enabled = level
        return enabled

    def expected_vc_discard(self, first=0, last=None):
        """VC_DISCARD events of the flow control DLLPs the block sampled in [first, last].

        A DLLP with a good CRC counts when its VC ID is 2 to 7, or 1 while
        vc1_en was clear, as the enable writes of this harness record it.
        The count is exact only when no such DLLP arrives within a few
        cycles of an enable write, which the ports cannot time.
        """
        counter = vcmod.VcDiscardCounter()
        for edge, _, vc_id in self.vc_ports.rx_fc:
            if edge >= first and (last is None or edge <= last):
                counter.received(vc_id, self.vc1_enabled_at(edge))
        return counter.count

    def partner_enable_vc1(self, at=None, vc0_map=None, vc1_map=None):
        """Enable VC1 at the partner now or at cycle at, with its own maps when given.

        The partner starts its VC1 FC_INIT1 once it is DL_Active. Give the
        partner the same maps as this side unless a test wants them to differ.
        """
        self.partner.set_vc_map(vc0_map, vc1_map)
        self.partner.enable_vc1(at=at)

    async def wait_vc1_negotiated(self, limit=20_000, poll=VC_STATUS_POLL):
        """Poll VC_STATUS until vc1_ready, and return the cycle it was read set.

        The partner must also have finished its VC1 FC_INIT2 by then.
        """
        start = self.cycle
        while self.cycle - start < limit:
            status = await self.vc_status()
            if status["ready"]:
                await self.wait_for(self.partner.vc1_ready, limit, "partner VC1 negotiated")
                return self.cycle
            await self.cycles(poll)
        raise WatchdogExpired(f"VC1 not negotiated within {limit} cycles; {self.describe()}")

    async def bring_up_vc1(self, vc0_map=0x01, vc1_map=0xFE, limit=20_000):
        """Enable VC1 at both sides with the same maps and wait until it is negotiated."""
        await self.enable_vc1(vc0_map, vc1_map)
        self.partner_enable_vc1(vc0_map=vc0_map, vc1_map=vc1_map)
        return await self.wait_vc1_negotiated(limit)

    # -------------------------------------------------------------------------
    # Traffic on a chosen TC
    # -------------------------------------------------------------------------

    def axi_write(self, address, data, tc=0, awid=None):
        """Outbound AXI slave write with its TC in awuser, expected by the scoreboard.

        Returns the cocotbext-axi write operation. A write that must get
        DECERR (unmapped TC) must not go through here, because its bytes
        never reach the link.
        """
        self.scoreboard.axi_slave_write(address, data, tc)
        return self.axi.init_write(address, data, awid=awid, user=tc)

    def axi_write_unchecked(self, address, data, tc=0, awid=None):
        """Outbound AXI slave write that the scoreboard does not expect on the link."""
        return self.axi.init_write(address, data, awid=awid, user=tc)

    def axi_read(self, address, length, tc=0, arid=None):
        """Outbound AXI slave read with its TC in aruser. Returns the read operation."""
        return self.axi.init_read(address, length, arid=arid, user=tc)

    def partner_write(self, address, data, tc=0, vc=None, **fields):
        """Inbound memory write from the partner on a TC, on the partner's VC for it."""
        self.partner.send_tlp(tlpmod.mem_write(address, data, tc=tc, **fields), vc=vc)

    def partner_read(self, address, length, tag, tc=0, vc=None, **fields):
        """Inbound memory read from the partner on a TC."""
        self.partner.send_tlp(tl.mem_read(address, length, tag=tag, tc=tc, **fields), vc=vc)

    # -------------------------------------------------------------------------
    # Measurements per VC
    # -------------------------------------------------------------------------

    def vc_counts(self):
        """TLPs moved so far: outbound memory writes at the partner and inbound AWs, per VC."""
        return {direction: dict(counts) for direction, counts in self.vc_totals.items()}

    async def measure_vc_rates(self, tlps, flows, top_up=None, limit_per_tlp=60):
        """TLP rates per cycle of the given flows over the next tlps TLPs of the slowest.

        flows lists ("out" or "in", VC) pairs. top_up, when given, is called
        every 100 cycles to keep the queues full. Returns {flow: rate} and
        the window in cycles. Inbound counts AWs on the AXI master, so each
        TLP must take one burst, as in the release 1.0 throughput test.
        """
        def moved():
            now = self.vc_counts()
            return {flow: now[flow[0]][flow[1]] - first[flow[0]][flow[1]] for flow in flows}
        first = self.vc_counts()
        start = self.cycle
        while min(moved().values()) < tlps:
            if self.cycle - start > limit_per_tlp * tlps:
                raise WatchdogExpired(f"rate window of {tlps} TLPs not done; {moved()}")
            if top_up is not None:
                top_up()
            await self.cycles(100)
        cycles = self.cycle - start
        return {flow: count / cycles for flow, count in moved().items()}, cycles

    @staticmethod
    def link_share(rate, payload, header_dws):
        """A TLP rate as a share of the link TLP rate for that TLP size."""
        return rate / link_tlp_rate(payload, header_dws)

    async def measure_read_latency(self, address, length=4, tc=0, arid=0, limit=2000):
        """Cycles from the AR handshake of an outbound read to its first DW on the LPHY.

        As the release 1.0 read latency test does, the read must be the only
        request in flight. Returns (latency, read operation); the caller
        checks the read data.
        """
        first_ar = len(self.vc_log["s_ar"])
        first_tx = len(self.vc_ports.tx)
        operation = self.axi_read(address, length, tc=tc, arid=arid)
        await self.wait_for(lambda: len(self.vc_log["s_ar"]) > first_ar, limit, "AR handshake")
        ar_cycle = self.vc_log["s_ar"][first_ar][0]

        def sent():
            return [edge for edge, dw0 in self.vc_ports.tx[first_tx:]
                    if header_kind(dw0) in ((0b000, 0), (0b001, 0)) and header_tc(dw0) == tc
                    and edge >= ar_cycle]
        await self.wait_for(lambda: sent(), limit, f"read TLP of TC{tc} on the LPHY")
        return sent()[0] - ar_cycle, operation

    async def measure_write_latency(self, address, data, tc=0, limit=2000):
        """Cycles from the last DW of an inbound write on the LPHY to AWVALID on its VC's ID.

        As the release 1.0 inbound write latency test does, the write must
        be the only TLP in flight.
        """
        vc = self.cfg.vc_of(tc)
        if vc is None:
            raise ValueError(f"TC{tc} is unmapped, so no AW follows")
        axi_id = vcmod.AXI_ID[vc]
        first_rx = len(self.vc_ports.rx)
        first_aw = len(self.vc_log["m_awvalid"])
        self.partner_write(address, data, tc=tc)

        def rises():
            return [cycle for cycle, ident in self.vc_log["m_awvalid"][first_aw:] if ident == axi_id]
        await self.wait_for(lambda: rises(), limit, f"AWVALID on ID {axi_id}")
        ends = [edge for edge, header in self.vc_ports.rx[first_rx:]
                if (header[1] >> 4) & 0x7 == tc and header[0] >> 5 & 0b010]
        if len(ends) != 1:
            raise AssertionError(f"expected exactly one write TLP on the LPHY, saw {len(ends)}")
        return rises()[0] - ends[0]
