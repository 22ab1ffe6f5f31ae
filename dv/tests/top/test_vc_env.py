# =============================================================================
# test_vc_env.py : helpers of the second virtual channel tests
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR32, WatchdogExpired
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model import vc
from test_tl_env import TlTb
from test_tl_inbound import REQUESTER, ReadCapture

VC0, VC1 = vc.VC0, vc.VC1

# TC/VC maps of the tests
VC1_TCS = (3, 5, 6)
VC0_TCS = (0, 1, 2)
UNMAPPED_TCS = (4, 7)
TC_VC1 = 3
TC_VC0 = 0

VC1_NEGOTIATION_CYCLES = 5000
LARGE_CREDITS = {FC_P: (127, 2047), FC_NP: (32, 32), FC_CPL: (0, 0)}


def tc_mask(tcs):
    mask = 0
    for tc in tcs:
        mask |= 1 << tc
    return mask


def with_tc(raw, tc):
    """A TLP with its TC field (byte 1, bits 6:4) set."""
    raw = bytearray(raw)
    raw[1] = (raw[1] & 0x8F) | (tc & 7) << 4
    return bytes(raw)


def tc_of(raw):
    return raw[1] >> 4 & 7


def dw0_tc(dw0):
    """TC of a header DW 0 in datapath byte order."""
    return dw0 >> 12 & 7


def is_write(raw):
    return raw[0] >> 5 & 0b010 and raw[0] & 0x1F == 0


def is_read(raw):
    return not raw[0] >> 5 & 0b010 and raw[0] & 0x1F == 0


# =============================================================================
# Harness
# =============================================================================

class VcTb(TlTb):
    """The transaction layer harness with VC1 set-up and per-VC pin logs."""

    def __init__(self, dut, seed=1, vc1_credits=None, **args):
        super().__init__(dut, seed=seed, **args)
        self.vc1_credits = dict(vc1_credits or LARGE_CREDITS)
        self.map = vc.TcMap()
        self.m_aw_vc = []
        self.m_ar_vc = []
        self.id_faults = []
        cocotb.start_soon(self._watch_ids())

    # -------------------------------------------------------------------------
    # VC1 set-up
    # -------------------------------------------------------------------------

    async def set_maps(self, vc1_tcs=VC1_TCS, vc0_tcs=VC0_TCS, enable=True):
        """Write both maps and the enable in one APB write, and tell the model."""
        self.map = vc.TcMap(tc_mask(vc0_tcs), tc_mask(vc1_tcs), enable)
        self.cfg.vc_map = self.map
        await self.write_reg(vc.REG_VC_CTRL, self.map.ctrl())

    def partner_vc1(self, vc1_tcs=VC1_TCS, vc0_tcs=VC0_TCS):
        """Give the partner the same map and enable VC1 there now."""
        self.partner.enable_vc1(vc.TcMap(tc_mask(vc0_tcs), tc_mask(vc1_tcs), True),
                                credits=self.vc1_credits)
        self.cfg.partner_vc1 = lambda: self.partner.vc1_credits()

    async def vc_status(self):
        return await self.read_reg(vc.REG_VC_STATUS)

    async def wait_vc1_ready(self, limit=VC1_NEGOTIATION_CYCLES, what="VC1"):
        """Wait for VC_STATUS.vc1_ready, then for the partner to have negotiated VC1 too."""
        start = self.cycle
        status = 0
        while self.cycle - start < limit:
            status = await self.vc_status()
            if status & vc.STATUS_READY and self.partner.vc1_negotiated():
                return self.cycle
            await self.cycles(20)
        ctrl = await self.read_reg(vc.REG_VC_CTRL)
        raise AssertionError(f"{what} not negotiated within {limit} cycles: VC_STATUS {status:#x}, "
                             f"VC_CTRL {ctrl:#x}, partner VC1 negotiated "
                             f"{self.partner.vc1_negotiated()}")

    async def enable_vc1(self, vc1_tcs=VC1_TCS, vc0_tcs=VC0_TCS, limit=VC1_NEGOTIATION_CYCLES):
        await self.set_maps(vc1_tcs, vc0_tcs)
        self.partner_vc1(vc1_tcs, vc0_tcs)
        return await self.wait_vc1_ready(limit)

    async def set_weights(self, vc0_weight, vc1_weight):
        await self.write_reg(vc.REG_VC_ARB, vc.vc_arb_value(vc0_weight, vc1_weight))

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------

    def send_write(self, address, data, tc, requester_id=0x0100):
        """A memory write from the partner on the VC of its TC."""
        self.partner.send_tlp(with_tc(tlpmod.mem_write(address, data, requester_id), tc))

    def send_read(self, address, length, tc, tag, requester_id=0x0100):
        self.partner.send_tlp(with_tc(tl.mem_read(address, length, requester_id, tag), tc))

    def vc_of_tc(self, tc):
        return self.map.vc_of(tc)

    def partner_tlps(self, start=0, kind=is_write, tcs=None):
        """(cycle, raw) of the TLPs of a kind the partner received from entry start on."""
        return [(cycle, raw) for cycle, raw in self.partner_log[start:]
                if kind(raw) and (tcs is None or tc_of(raw) in tcs)]

    # -------------------------------------------------------------------------
    # AXI master IDs and user fields
    # -------------------------------------------------------------------------

    async def _watch_ids(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset:
                continue
            for name, log in (("aw", self.m_aw_vc), ("ar", self.m_ar_vc)):
                if int(getattr(dut, f"m_axi_{name}valid").value) and \
                        int(getattr(dut, f"m_axi_{name}ready").value):
                    axi_id = int(getattr(dut, f"m_axi_{name}id").value)
                    tc = int(getattr(dut, f"m_axi_{name}user").value)
                    address = int(getattr(dut, f"m_axi_{name}addr").value)
                    log.append((self.cycle, axi_id, tc, address))
                    want = vc.AXI_ID.get(self.map.vc_of(tc))
                    if want is None or axi_id != want:
                        self.id_faults.append(f"cycle {self.cycle}: {name.upper()} at {address:#x} "
                                              f"with TC{tc} on ID {axi_id}, expected ID {want}")

    def final_check(self):
        self.scoreboard.errors.extend(self.id_faults[:5])
        super().final_check()


# =============================================================================
# Measurements
# =============================================================================

async def read_latency_samples(tb, tc, count=8, base=EP_BAR32, quiet=None):
    """Cycles from each 3-DW read's AR handshake to its first DW on the LPHY, read on TC tc."""
    samples = []
    for n in range(count):
        await (quiet() if quiet else tb.quiesce())
        await tb.cycles(300)
        first_ar = len(tb.s_ar)
        first_tx = len(tb.tx_tlps)
        address = base + 0x100 * n + 4 * n
        result = await tb.axi.read(address, 4, user=tc)
        assert result.resp == tl.AXI_OKAY, f"TC{tc} read at {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 4), f"TC{tc} read at {address:#x}: data"
        sent = [cycle for cycle, dw0 in tb.tx_tlps[first_tx:]
                if (dw0 >> 5 & 7, dw0 & 0x1F) == (0, 0) and dw0_tc(dw0) == tc]
        assert sent, f"the TC{tc} read TLP was not seen on the LPHY"
        samples.append(sent[0] - tb.s_ar[first_ar][0])
    return samples


async def write_latency_samples(tb, tc, count=8, base=0x2_0000):
    """Cycles from an inbound write's last DW on the LPHY to AWVALID, written on TC tc."""
    from test_tl_env import pattern
    samples = []
    for n in range(count):
        await tb.quiesce()
        await tb.cycles(200)
        first_end = len(tb.rx_tlp_ends)
        first_aw = len(tb.m_awvalid_rise)
        tb.send_write(base + 0x100 * n, pattern(n, 64 * (n % 4 + 1)), tc)
        await tb.wait_for(lambda: len(tb.m_awvalid_rise) > first_aw, 2000, "AWVALID")
        assert len(tb.rx_tlp_ends) == first_end + 1, "expected exactly one TLP on the LPHY"
        samples.append(tb.m_awvalid_rise[first_aw] - tb.rx_tlp_ends[first_end])
    return samples


class TcReadCapture(ReadCapture):
    """The partner's own reads on one TC, their completions kept by tag."""

    def __init__(self, tb, tc):
        super().__init__(tb)
        self.tc = tc

    def send(self, address, length, attr=0):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % 256
        raw = with_tc(tl.mem_read(address, length, REQUESTER, tag, attr=attr), self.tc)
        self.requests[tag] = tlpmod.decode(raw)
        self.by_tag.pop(tag, None)
        self.tb.partner.send_tlp(raw)
        return tag


async def wait_all(tb, tasks, limit, what):
    try:
        await tb.wait_for(lambda: all(task.done() for task in tasks), limit, what)
    except WatchdogExpired:
        missing = sum(not task.done() for task in tasks)
        raise WatchdogExpired(f"{what}: {missing} of {len(tasks)} unanswered; {tb.describe()}") from None
    return [task.result() for task in tasks]
