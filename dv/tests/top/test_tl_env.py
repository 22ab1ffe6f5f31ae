# =============================================================================
# test_tl_env.py : monitors and helpers of the transaction layer tests
# =============================================================================

import collections
import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32, EP_BAR64, EP_REGION, FrpTb
from frp_model import tlp as tlpmod
from frp_model import transaction as tl

BEAT_DWS = 32
SLOTS = 4
POS_W = 5


def pattern(seed, size):
    return bytes((seed * 29 + k * 13 + (k >> 7)) & 0xFF for k in range(size))


def pause(rate, seed):
    rng = random.Random(seed)
    while True:
        yield rng.random() < rate


def hold():
    while True:
        yield True


def markers(valid, pos):
    return [(pos >> (POS_W * i)) & 31 for i in range(SLOTS) if valid >> i & 1]


# =============================================================================
# Harness
# =============================================================================

class TlTb(FrpTb):
    """The shared harness with pin monitors and transaction layer helpers."""

    def __init__(self, dut, seed=1, slave_backpressure=True, tx_rate=None, **args):
        super().__init__(dut, seed=seed, **args)
        if tx_rate is not None:
            self.lphy.tx_rate = tx_rate
        if slave_backpressure:
            self.slave_backpressure(0.2)
        self._rx_credit = 0.0
        self._lphy_step = self.lphy.step
        self.lphy.step = self._paced_step
        self.tags = tl.TagModel(self.cfg.tag10)
        self.fence = tl.FenceModel()
        self.rules = []

        # pin logs, one (cycle, ...) entry per handshake or change
        self.m_aw = []
        self.m_awvalid_rise = []
        self._awvalid = 0
        self.m_b = []
        self.m_ar = []
        self.s_ar = []
        self.s_aw = []
        self.s_r_last = []
        self.s_b = []
        self.tx_tlps = []
        self.rx_tlp_ends = []
        self.retrain_pulses = []
        self.disable_high = []
        self.levels = []
        self.partner_log = []
        self.outbound_bytes = 0
        self.pin_stats = collections.Counter()
        self.request_filter = None
        self.read_bursts_before = None
        self._tx_pending = None
        self._rx_open = None
        self._levels = None
        cocotb.start_soon(self._monitor())

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------

    def _paced_step(self, cycle, *args, **kwargs):
        # The model caps its receive credit at one beat before spending it,
        # which delivers one beat in two at 0.684. Carry the fraction here so
        # the receive side runs at the link rate.
        lphy = self.lphy
        credit = min(self._rx_credit + lphy.rx_rate, 1.0 + lphy.rx_rate)
        lphy.credit = 1.0 if credit >= 1.0 else -1.0
        beats = lphy.rx_beats
        self._lphy_step(cycle, *args, **kwargs)
        if lphy.rx_beats > beats:
            credit -= 1.0
        elif credit >= 1.0:
            credit = 1.0
        self._rx_credit = credit if lphy.link_up else 0.0

    def slave_backpressure(self, rate):
        axi = self.axi
        base = self.seed + 20
        axi.write_if.aw_channel.set_pause_generator(pause(rate, base))
        axi.write_if.w_channel.set_pause_generator(pause(rate, base + 1))
        axi.write_if.b_channel.set_pause_generator(pause(rate, base + 2))
        axi.read_if.ar_channel.set_pause_generator(pause(rate, base + 3))
        axi.read_if.r_channel.set_pause_generator(pause(rate, base + 4))

    def hold_b(self, held):
        channel = self.ram.write_if.b_channel
        channel.set_pause_generator(hold() if held else pause(0.2, self.seed + 40))

    def hold_writes(self, held):
        for n, channel in enumerate((self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                                     self.ram.write_if.b_channel)):
            channel.set_pause_generator(hold() if held else pause(0.2, self.seed + 41 + n))

    def fill_endpoint(self, seed=7):
        self.ep_mem32[0:EP_REGION] = pattern(seed, EP_REGION)
        self.ep_mem64[0:EP_REGION] = pattern(seed + 1, EP_REGION)

    def endpoint_bytes(self, address, length):
        if address >= EP_BAR64:
            return bytes(self.ep_mem64[address - EP_BAR64:address - EP_BAR64 + length])
        return bytes(self.ep_mem32[address - EP_BAR32:address - EP_BAR32 + length])

    def _partner_send_tlp(self, tlp, note=None, vc=None):
        head = tlpmod.decode(tlp)
        if head.is_cpl and head.byte_count <= 4 * head.dw_length - (head.lower_address & 3):
            self.tags.retired(head.tag)
        super()._partner_send_tlp(tlp, note, vc=vc)

    def _partner_tlp(self, raw, seq):
        self.partner_log.append((self.cycle, bytes(raw)))
        head = tlpmod.decode(raw)
        if head.is_mem and not head.has_data:
            self.tags.issued(head.tag)
        elif head.is_mem:
            self.outbound_bytes += len(tlpmod.enabled_bytes(head))
        if self.request_filter is not None and self.request_filter(bytes(raw), head):
            self.scoreboard.partner_received(raw)
            return
        super()._partner_tlp(raw, seq)

    async def quiesce(self, limit=50_000):
        """Wait for every expected write byte at the partner, then for an idle partner.

        A posted write gets its B once its TLPs are queued, so the partner
        idling alone does not mean the block has sent them.
        """
        await self.wait_for(lambda: self.outbound_bytes >= len(self.scoreboard.expected_write_bytes),
                            limit, "outbound writes at the partner")
        await super().quiesce(limit)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    async def read_reg(self, address):
        value = await self.apb.read(address)
        if isinstance(value, (bytes, bytearray)):
            value = int.from_bytes(value, "little")
        return value

    async def write_reg(self, address, value):
        await self.apb.write(address, value)

    async def set_firewall(self, window, base, limit, control):
        offset = tl.REG_FW + tl.FW_STRIDE * window
        await self.write_reg(offset + 0x00, base & 0xFFFF_F000)
        await self.write_reg(offset + 0x04, base >> 32)
        await self.write_reg(offset + 0x08, limit | 0xFFF)
        await self.write_reg(offset + 0x0C, limit >> 32)
        await self.write_reg(offset + 0x10, control)

    async def set_msi_window(self, base, limit):
        await self.write_reg(tl.REG_MSI_BASE_LO, base & 0xFFFF_FFFF)
        await self.write_reg(tl.REG_MSI_BASE_HI, base >> 32)
        await self.write_reg(tl.REG_MSI_LIMIT_LO, limit & 0xFFFF_FFFF)
        await self.write_reg(tl.REG_MSI_LIMIT_HI, limit >> 32)
        self.cfg.msi_base = base
        self.cfg.msi_limit = limit

    async def set_ctrl(self, tag10=True, mrrs_code=2, fatal_msg_contain=False):
        value = tl.CTRL_RESET & ~(tl.CTRL_TAG10 | 0x700 | tl.CTRL_FATAL_MSG_CONTAIN)
        value |= (tl.CTRL_TAG10 if tag10 else 0) | (mrrs_code << tl.CTRL_MRRS_SHIFT)
        value |= tl.CTRL_FATAL_MSG_CONTAIN if fatal_msg_contain else 0
        await self.write_reg(tl.REG_CTRL, value)
        self.cfg.tag10 = tag10
        self.cfg.mrrs = 128 << mrrs_code
        self.tags = tl.TagModel(tag10)

    # -------------------------------------------------------------------------
    # Pin monitor
    # -------------------------------------------------------------------------

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset:
                self._tx_pending = None
                self._rx_open = None
                continue
            cycle = self.cycle
            self._watch_master(dut, cycle)
            self._watch_slave(dut, cycle)
            self._watch_tx(dut, cycle)
            self._watch_rx(dut, cycle)
            self._watch_levels(dut, cycle)

    def _watch_master(self, dut, cycle):
        awvalid = int(dut.m_axi_awvalid.value)
        if awvalid and not self._awvalid:
            self.m_awvalid_rise.append(cycle)
        self._awvalid = awvalid
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            address = int(dut.m_axi_awaddr.value)
            length = int(dut.m_axi_awlen.value)
            size = int(dut.m_axi_awsize.value)
            self._rule(tl.check_axi_burst, "AW", address, length, size, int(dut.m_axi_awburst.value))
            self.m_aw.append((cycle, address, length, size))
            self.fence.aw_issued(cycle, address, self.cfg.msi_base <= address <= self.cfg.msi_limit)
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            self.m_b.append(cycle)
            self.fence.b_received()
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            address = int(dut.m_axi_araddr.value)
            length = int(dut.m_axi_arlen.value)
            size = int(dut.m_axi_arsize.value)
            self._rule(tl.check_axi_burst, "AR", address, length, size, int(dut.m_axi_arburst.value))
            self.m_ar.append((cycle, address, length, size))
            if self.read_bursts_before is not None:
                self.fence.ar_issued(cycle, address, self.read_bursts_before(address))

    def _watch_slave(self, dut, cycle):
        stats = self.pin_stats
        wvalid = int(dut.s_axi_wvalid.value)
        wready = int(dut.s_axi_wready.value)
        stats["s_w_beats"] += wvalid and wready
        stats["s_w_stalled"] += wvalid and not wready
        stats["s_w_idle"] += not wvalid
        txvalid = int(dut.lphy_tx_valid_o.value)
        txready = int(dut.lphy_tx_ready_i.value)
        stats["tx_beats"] += txvalid and txready
        stats["tx_ready_unused"] += txready and not txvalid
        if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
            self.s_ar.append((cycle, int(dut.s_axi_araddr.value), int(dut.s_axi_arid.value)))
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            self.s_aw.append((cycle, int(dut.s_axi_awaddr.value)))
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value) and int(dut.s_axi_rlast.value):
            self.s_r_last.append((cycle, int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value)))
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            self.s_b.append((cycle, int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value)))

    def _watch_tx(self, dut, cycle):
        if not int(dut.lphy_tx_valid_o.value) or not int(dut.lphy_tx_ready_i.value):
            return
        sop = int(dut.lphy_tx_sop_o.value)
        if not sop and self._tx_pending is None:
            return
        data = int(dut.lphy_tx_data_o.value)
        if self._tx_pending is not None:
            self.tx_tlps.append((self._tx_pending, data & 0xFFFFFFFF))
            self._tx_pending = None
        dllp = int(dut.lphy_tx_sop_dllp_o.value)
        for slot, pos in enumerate(markers(sop, int(dut.lphy_tx_sop_pos_o.value))):
            if dllp >> slot & 1:
                continue
            if pos == BEAT_DWS - 1:
                self._tx_pending = cycle
            else:
                self.tx_tlps.append((cycle, (data >> (32 * (pos + 1))) & 0xFFFFFFFF))

    def _watch_rx(self, dut, cycle):
        if not int(dut.lphy_rx_valid_i.value):
            return
        sop = int(dut.lphy_rx_sop_i.value)
        eop = int(dut.lphy_rx_eop_i.value)
        if not sop and not eop:
            return
        dllp = int(dut.lphy_rx_sop_dllp_i.value)
        events = [(pos, 0, slot) for slot, pos in enumerate(markers(sop, int(dut.lphy_rx_sop_pos_i.value)))]
        events += [(pos, 1, slot) for slot, pos in enumerate(markers(eop, int(dut.lphy_rx_eop_pos_i.value)))]
        events.sort()
        for pos, is_end, slot in events:
            if is_end:
                if self._rx_open == "tlp":
                    self.rx_tlp_ends.append(cycle)
                self._rx_open = None
            else:
                self._rx_open = "dllp" if dllp >> slot & 1 else "tlp"

    def _watch_levels(self, dut, cycle):
        if int(dut.lphy_retrain_o.value):
            self.retrain_pulses.append(cycle)
        levels = (int(dut.intx_o.value), int(dut.pme_o.value), int(dut.contain_o.value),
                  int(dut.lphy_link_disable_o.value), int(dut.err_cor_o.value),
                  int(dut.err_nonfatal_o.value), int(dut.err_fatal_o.value))
        if levels != self._levels:
            # the containment clear restarts every tag generation at 01
            if self._levels is not None and self._levels[2] and not levels[2]:
                self.tags.restart()
            self.levels.append((cycle, levels))
            self._levels = levels

    def _rule(self, check, *args):
        try:
            check(*args)
        except tl.RuleError as exc:
            self.rules.append(f"cycle {self.cycle}: {exc}")

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def level(self, index):
        return self._levels[index] if self._levels is not None else None

    def level_at(self, cycle, index):
        value = None
        for when, levels in self.levels:
            if when > cycle:
                break
            value = levels[index]
        return value

    def check_exactly_one_outcome(self):
        """Every AXI slave burst got exactly one response."""
        if len(self.s_r_last) != len(self.s_ar):
            self.scoreboard.error(f"{len(self.s_ar)} AR handshakes, {len(self.s_r_last)} last R beats")
        if len(self.s_b) != len(self.s_aw):
            self.scoreboard.error(f"{len(self.s_aw)} AW handshakes, {len(self.s_b)} B responses")
        self.scoreboard.checks += 1

    def final_check(self):
        self.scoreboard.errors.extend(self.rules)
        self.scoreboard.errors.extend(self.tags.errors)
        self.scoreboard.errors.extend(self.fence.errors)
        super().final_check()


def record(tb, name, value, unit, target):
    """Print a measured figure and keep it with the test results."""
    line = f"MEASURED {name} = {value} {unit} (target {target})"
    tb.log.info(line)
    folder = Path(__file__).resolve().parents[3] / "build" / "dv" / "measurements"
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / f"{name}.txt", "w") as handle:
        handle.write(line + "\n")
    return line


def tlp_kind(dw0):
    """Fmt and Type of a header DW in datapath byte order."""
    return (dw0 >> 5) & 0x7, dw0 & 0x1F
