# =============================================================================
# tb.py : top-level testbench harness of the root port
# =============================================================================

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
from frp_model import inbound, linkdown, outbound
from frp_model import tlp as tlpmod
from frp_model.config import CLOCK_PERIOD_PS

from .lphy import LphyModel, read_control, read_data
from .partner import LinkPartner

RAM_SIZE = 1 << 24
EP_BAR32 = 0x8000_0000
EP_BAR64 = 0x0000_0020_0000_0000
EP_REGION = 1 << 20
EP_ID = PcieId(1, 0, 0)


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
            self.outbound = linkdown.OutboundPeriods(self.cfg, tb.partner)
        else:
            self.inbound = inbound.InboundWriteOrder(self.cfg)
        self.outbound_tlps = []
        self.expected_write_bytes = []
        self.mirror = {}
        self.checks = 0

    def error(self, text):
        self.errors.append(f"cycle {self.tb.cycle}: {text}")

    # traffic seen at the partner and on AXI
    def partner_sent(self, tlp):
        self.inbound.link_delivered(tlp)

    def partner_received(self, tlp):
        self.outbound_tlps.append(bytes(tlp))
        if self.link_loss and tlp[0] >> 5 & 0b010 and tlp[0] & 0x1F == 0:
            self.outbound.tlp_received(bytes(tlp))

    def axi_master_write(self, pairs):
        self.inbound.axi_written(pairs)

    def axi_slave_write(self, address, data):
        pairs = [(address + k, b) for k, b in enumerate(data)]
        self.expected_write_bytes.extend(pairs)
        for a, b in pairs:
            self.mirror[a] = b

    # end of test checks
    def check_outbound_writes(self):
        if self.link_loss:
            self.outbound.finish()
            self.errors.extend(f"outbound writes: {text}" for text in self.outbound.errors)
            self.checks += 1
            return
        writes = [raw for raw in self.outbound_tlps if raw[0] >> 5 & 0b010 and raw[0] & 0x1F == 0]
        try:
            outbound.check_mem_write_tlps(self.cfg, self.expected_write_bytes, writes)
            self.checks += 1
        except outbound.OutboundError as exc:
            self.error(f"outbound writes: {exc}")

    def check_inbound_writes(self):
        if self.link_loss:
            self.inbound.finish()
            self.errors.extend(self.inbound.errors)
            self.checks += 1
            return
        self.errors.extend(self.inbound.errors)
        if not self.inbound.complete():
            self.error(f"inbound writes: {len(self.inbound.observed)} bytes on AXI, "
                       f"{len(self.inbound.expected)} sent")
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
        self.lphy = LphyModel(dut, self.partner, seed=seed + 2)
        if link_up_at_reset:
            self.lphy.link_up = True
            self.partner.assume_active()
        self.lphy.idle_inputs()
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

    def _partner_send_tlp(self, tlp, note=None):
        self.partner_send(tlp, note)

    def _partner_tlp(self, raw, seq):
        self.scoreboard.partner_received(raw)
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
            self.aw_queue.append((control(dut.m_axi_awaddr), control(dut.m_axi_awlen),
                                  control(dut.m_axi_awsize)))
        if control(dut.m_axi_wvalid) and control(dut.m_axi_wready):
            data = read_data(dut.m_axi_wdata).to_bytes(128, "little")
            self.w_beats.append((data, control(dut.m_axi_wstrb)))
            if control(dut.m_axi_wlast):
                self.w_bursts.append(self.w_beats)
                self.w_beats = []

        # AXI lets a W burst complete before its AW, so bursts wait for their
        # address and pair with AWs in order.
        while self.aw_queue and self.w_bursts:
            address, length, size = self.aw_queue.pop(0)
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
                self.scoreboard.inbound.axi_strobes(address, size, strobes)
            self.scoreboard.axi_master_write(pairs)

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
        return carried >= len(board.expected_write_bytes)

    def inbound_done(self):
        partner = self.partner
        return (not partner.tl_queue and not partner.replay and not partner.replay_queue
                and self.scoreboard.inbound.complete())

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

    def final_check(self):
        self.scoreboard.final()
