# =============================================================================
# test_vc_env.py : helpers of the second virtual channel tests
# =============================================================================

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
    """The transaction layer harness on the VC1 helpers of the shared harness."""

    def __init__(self, dut, seed=1, vc1_credits=None, **args):
        super().__init__(dut, seed=seed, vc1_credits=dict(vc1_credits or LARGE_CREDITS), **args)

    @property
    def map(self):
        return self.cfg.tc_map()

    @property
    def m_aw_vc(self):
        return self.vc_log["m_aw"]

    @property
    def m_ar_vc(self):
        return self.vc_log["m_ar"]

    def partner_drained(self):
        """The partner has sent every TLP queued on either VC and has them acknowledged."""
        partner = self.partner
        return (not partner.tl_queue and not partner.vc1.queue and not partner.replay
                and not partner.replay_queue)

    async def quiesce(self, limit=50_000):
        """Wait for every expected write byte of every TC at the partner, then for an idle partner."""
        await self.wait_for(lambda: self.outbound_bytes >= self.scoreboard.expected_outbound_bytes(),
                            limit, "outbound writes at the partner")
        await self.wait_for(lambda: self.partner.idle() and not self.partner.replay
                            and not self.partner.vc1.queue, limit, "partner idle")

    # -------------------------------------------------------------------------
    # VC1 set-up
    # -------------------------------------------------------------------------

    async def vc1_on(self, vc1_tcs=VC1_TCS, vc0_tcs=VC0_TCS, limit=VC1_NEGOTIATION_CYCLES):
        """Both sides enable VC1 with the same maps, and VC1 is negotiated."""
        await self.maps_on(vc1_tcs, vc0_tcs)
        self.partner_on(vc1_tcs, vc0_tcs)
        return await self.wait_vc1_negotiated(limit)

    async def maps_on(self, vc1_tcs=VC1_TCS, vc0_tcs=VC0_TCS):
        """This side alone: the maps and the enable in one APB write."""
        await self.enable_vc1(tc_mask(vc0_tcs), tc_mask(vc1_tcs))

    def partner_on(self, vc1_tcs=VC1_TCS, vc0_tcs=VC0_TCS):
        self.partner_enable_vc1(vc0_map=tc_mask(vc0_tcs), vc1_map=tc_mask(vc1_tcs))

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------

    def send_write(self, address, data, tc, vc=None):
        """A memory write from the partner on TC tc, on the partner's VC for it unless vc is given."""
        self.partner.send_tlp(tlpmod.mem_write(address, data, tc=tc), vc=vc)

    def partner_tlps(self, start=0, kind=is_write, tcs=None):
        """(cycle, raw) of the TLPs of a kind the partner received from entry start on."""
        return [(cycle, raw) for cycle, raw in self.partner_log[start:]
                if kind(raw) and (tcs is None or tc_of(raw) in tcs)]


# =============================================================================
# Measurements
# =============================================================================

async def read_latency_samples(tb, tc, count=8, base=EP_BAR32, quiet=None, arid=None):
    """Cycles from each 3-DW read's AR handshake to its first DW on the LPHY, read on TC tc."""
    samples = []
    for n in range(count):
        await (quiet() if quiet else tb.quiesce())
        await tb.cycles(300)
        first_ar = len(tb.s_ar)
        first_tx = len(tb.tx_tlps)
        address = base + 0x100 * n + 4 * n
        result = await tb.axi.read(address, 4, arid=arid, user=tc)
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
        raw = tl.mem_read(address, length, REQUESTER, tag, attr=attr, tc=self.tc)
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
