# =============================================================================
# test_vc1_disable_window.py : VC1 disable just after a VC1 TLP is received
# =============================================================================

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge

from frp_env.dl_ports import header_tc
from frp_model import regmap
from frp_model import transaction as tl
from frp_model import vc as vcmod
from test_regs_ctm import RegsTb
from test_tl_closure import CONTAIN
from test_vc_negotiation import VC0_MAP, VC1_MAP, VC1_TC

OFFSETS = range(1, 15)
WRITE_BASE = 0x50_0000
CONTAIN_WAIT = 300
SETTLE = 400


class TimedDisable:
    """Clears VC_CTRL.vc1_en with the APB access phase a set number of cycles after a receive beat.

    The APB pins are driven here, outside the APB master, so that the
    setup phase can start in the cycle in which the partner's TLP is
    placed on the receive port. The beat that ends the next VC1 TLP is
    beat b, and the access phase is sampled at edge b + offset.
    """

    def __init__(self, tb):
        self.tb = tb
        self.offset = None
        self.value = None
        self.seen = 0
        self.end_beat = None
        self.access = None
        self.done = None
        cocotb.start_soon(self._run())

    def arm(self, offset, value):
        self.offset = offset
        self.value = value
        self.seen = len(self.tb.vc_ports.rx)
        self.end_beat = None
        self.access = None
        self.done = None

    def _vc1_end(self):
        for edge, header in self.tb.vc_ports.rx[self.seen:]:
            dw0 = int.from_bytes(header[:4], "little")
            if self.tb.cfg.vc_of(header_tc(dw0)) == vcmod.VC1:
                return edge
        return None

    async def _run(self):
        tb = self.tb
        dut = tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            ready = self.access is not None and tb.cycle >= self.access and int(dut.apb_pready.value)
            await ReadWrite()
            if self.offset is None or self.done is not None:
                continue
            if self.end_beat is None:
                self.end_beat = self._vc1_end()
                if self.end_beat is None:
                    continue
                self.access = self.end_beat + self.offset
            cycle = tb.cycle
            if cycle == self.access - 2:
                dut.apb_paddr.value = vcmod.REG_VC_CTRL
                dut.apb_pwdata.value = self.value
                dut.apb_pstrb.value = 0xF
                dut.apb_pprot.value = 0
                dut.apb_pwrite.value = 1
                dut.apb_psel.value = 1
                dut.apb_penable.value = 0
            elif cycle == self.access - 1:
                dut.apb_penable.value = 1
            elif cycle >= self.access and ready:
                dut.apb_psel.value = 0
                dut.apb_penable.value = 0
                dut.apb_pwrite.value = 0
                self.done = cycle
                self.offset = None


async def negotiate(tb):
    await tb.bring_up_vc1(VC0_MAP, VC1_MAP)


async def restart(tb, tcmap):
    """Take the link down and up again and negotiate VC1 once more on both sides."""
    dut = tb.dut
    tb.partner.disable_vc1()
    if not tb.level(CONTAIN):
        tb.lphy.drop_link(300)
        await tb.wait_for(lambda: tb.level(CONTAIN), 2000, "containment after the LinkUp drop")
    tb.hold_writes(False)
    await tb.wait_for(lambda: not tb.level(CONTAIN), 20_000, "containment end")

    # An AW raised while VC1 was enabled must stay until its handshake, so
    # the harness takes the map without VC1 only once it has gone.
    await tb.wait_for(lambda: not int(dut.m_axi_awvalid.value), 2000, "the held AW")
    tb.cfg.vc_map = tcmap
    await tb.bring_up(40_000)
    await negotiate(tb)


async def timed_disable(tb, timer, offset):
    """A held VC1 write and the timed disable: (containment seen, access cycle - end beat, new map)."""
    tcmap = tb.cfg.tc_map().copy()
    tcmap.vc1_en = False
    tb.hold_writes(True)
    timer.arm(offset, tcmap.ctrl())
    tb.partner_write(WRITE_BASE + 0x100 * offset, bytes(range(offset, offset + 16)), tc=VC1_TC)
    await tb.wait_for(lambda: timer.done is not None, 5000, "the timed VC1 disable")
    tb.vc1_en_log.append((timer.done, False))
    start = tb.cycle
    await tb.wait_for(lambda: tb.level(CONTAIN) or tb.cycle - start >= CONTAIN_WAIT, CONTAIN_WAIT + 10,
                      "the disable outcome")
    return bool(tb.level(CONTAIN)), timer.done - timer.end_beat, tcmap


@cocotb.test()
async def vc1_disable_after_tlp(dut):
    """A VC1 disable in b + 1 to b + 14 after a held VC1 write's last beat b is VC_DISABLE and containment."""
    tb = RegsTb(dut, seed=5401, budget=400_000, link_loss=True)
    tb.follow_bursts()
    await tb.reset()
    await tb.bring_up()
    await negotiate(tb)
    timer = TimedDisable(tb)
    results = []

    # idle disable first
    before = await tb.error_count(vcmod.ERR_VC_DISABLE)
    await tb.disable_vc1()
    await tb.cycles(CONTAIN_WAIT)
    seen = bool(tb.level(CONTAIN))
    counted = await tb.error_count(vcmod.ERR_VC_DISABLE) - before
    status = await tb.vc_status()
    tb.log.info("idle disable: VC_DISABLE %d, containment %d, VC_STATUS %#x", counted, seen, status["value"])
    wrong = []
    if counted or seen:
        wrong.append(f"idle: VC_DISABLE {counted}, containment {int(seen)}")
    tb.partner.disable_vc1()
    await tb.cycles(SETTLE)
    await negotiate(tb)

    for offset in OFFSETS:
        await tb.write_checked(tl.REG_ERR_STATUS, regmap.BY_NAME["ERR_STATUS"].clear)
        before = await tb.error_count(vcmod.ERR_VC_DISABLE)
        seen, measured, tcmap = await timed_disable(tb, timer, offset)
        status = await tb.vc_status()
        errors = await tb.read_checked(tl.REG_ERR_STATUS)
        await restart(tb, tcmap)
        counted = await tb.error_count(vcmod.ERR_VC_DISABLE) - before
        tb.log.info("disable at b + %d: VC_DISABLE %d, containment %d, VC_STATUS %#x, ERR_STATUS %#x",
                    measured, counted, seen, status["value"], errors)
        if measured != offset:
            wrong.append(f"b + {offset}: access phase at b + {measured}")
        elif counted != 1 or not seen:
            wrong.append(f"b + {offset}: VC_DISABLE {counted}, containment {int(seen)}, "
                         f"VC_STATUS {status['value']:#x}, ERR_STATUS {errors:#x}")

    assert not wrong, "VC1 disable with a VC1 TLP received: " + "; ".join(wrong)
    tb.final_check()
