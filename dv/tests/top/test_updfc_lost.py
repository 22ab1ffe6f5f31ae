# =============================================================================
# test_updfc_lost.py : recovery from lost UpdateFCs on the timer
# =============================================================================

import cocotb
from cocotbext.pcie.core.dllp import Dllp

from frp_env.lphy import DLLP
from frp_env.partner import FC_P, UPDATE_TYPES
from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model import vc as vcmod
from frp_model.config import updfc_interval_cycles
from frp_model.dl_transmit import repeat_bound
from test_dllp_order import TWO_VC_REPEAT_MARGIN
from test_tl_env import TlTb, pattern
from test_vc_env import TC_VC1, VcTb

UPDFC_INTERVAL = regmap.BY_NAME["UPDFC_INTERVAL"].offset
WRITE_BASE = 0x30_0000
EXTRA_WRITES = 4
LATE_WRITES = 8
DELIVERY_CYCLES = 5000


class UpdateFcLoss:
    """Every UpdateFC of one VC the partner receives, with its cycle, dropped while ``losing`` is set."""

    def __init__(self, tb, vc):
        self.losing = False
        self.lost = []
        self.passed = []
        partner = tb.partner

        def filtered(packet, _partner):
            if packet.kind != DLLP:
                return [packet]
            dllp = Dllp.unpack(packet.data[:4])
            if dllp.type not in UPDATE_TYPES or dllp.vc != vc:
                return [packet]
            entry = (partner.cycle, UPDATE_TYPES.index(dllp.type))
            if self.losing:
                self.lost.append(entry)
                return []
            self.passed.append(entry)
            return [packet]
        partner.rx_filter = filtered

    def last_lost(self, fc_type):
        cycles = [cycle for cycle, kind in self.lost if kind == fc_type]
        return cycles[-1] if cycles else None

    def first_passed(self, fc_type, after):
        cycles = [cycle for cycle, kind in self.passed if kind == fc_type and cycle > after]
        return cycles[0] if cycles else None


async def wait_gate_full(tb, queue):
    """Wait until the partner's queue keeps its length for 200 cycles, 40 steps at most."""
    previous = None
    for _ in range(40):
        await tb.cycles(200)
        if len(queue) == previous:
            break
        previous = len(queue)


async def lost_updatefc(tb, vc, tc, bound):
    """Held writes drain while every UpdateFC of the VC is lost, and queued writes wait for the timer."""
    partner = tb.partner
    link = partner.vc1 if vc == vcmod.VC1 else partner
    queue = partner.vc1.queue if vc == vcmod.VC1 else partner.tl_queue
    await tb.write_reg(UPDFC_INTERVAL, 0)
    tb.cfg.updfc_interval = 0
    loss = UpdateFcLoss(tb, vc)
    headers = link.tx_limit[FC_P][0]
    sent = 0

    def write(count):
        nonlocal sent
        for _ in range(count):
            partner.send_tlp(tlpmod.mem_write(WRITE_BASE + 0x100 * sent, pattern(sent, 16), tc=tc), vc=vc)
            sent += 1

    # every posted header used behind a held AXI master
    tb.hold_writes(True)
    write(headers + EXTRA_WRITES)
    await wait_gate_full(tb, queue)
    limit, consumed = link.tx_limit[FC_P][0], link.tx_consumed[FC_P][0]
    assert queue and limit == consumed, \
        f"posted header gate at limit {limit}, consumed {consumed}, {len(queue)} writes queued"

    # the returns are lost on the wire
    loss.losing = True
    tb.hold_writes(False)
    await tb.wait_for(lambda: len(tb.m_b) >= sent - len(queue), 20_000, "the held writes on AXI")
    await tb.cycles(500)
    loss.losing = False
    last = loss.last_lost(FC_P)
    assert last is not None, "no UpdateFC-P was lost, the case was not made"
    assert link.tx_limit[FC_P][0] == limit, "an UpdateFC-P got through while they were lost"

    # late writes wait for the next timed UpdateFC-P
    write(LATE_WRITES)
    waiting = len(queue)
    deadline = last + bound
    tb.log.info("VC%d: last UpdateFC-P lost at cycle %d, next due by cycle %d", vc, last, deadline)
    while queue and partner.cycle <= deadline:
        await tb.cycles(100)
    queued = len(queue)
    following = loss.first_passed(FC_P, last)
    assert not queued, (f"VC{vc}: {queued} of {waiting} writes not sent {bound} cycles after the last lost "
                        f"UpdateFC-P, posted header gate at limit {link.tx_limit[FC_P][0]}, "
                        f"consumed {link.tx_consumed[FC_P][0]}, next UpdateFC-P at {following}")
    assert following is not None, "the late writes went with no UpdateFC-P after the lost one"
    gap = following - last
    assert gap <= bound, f"UpdateFC-P {gap} cycles after the lost one, bound {bound}"

    await tb.wait_for(tb.inbound_done, DELIVERY_CYCLES, "the late writes on AXI")
    for n in range(sent):
        address = WRITE_BASE + 0x100 * n
        assert tb.ram.read(address, 16) == pattern(n, 16), f"write {n} at {address:#x}: memory differs"
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def updfc_zero_lost_updatefc(dut):
    """With UPDFC_INTERVAL 0 a lost UpdateFC-P is sent again on the 65,536-cycle timer, so held writes go."""
    tb = TlTb(dut, seed=5201, budget=120_000, tx_rate=1.0)
    await tb.reset()
    await tb.bring_up()
    await lost_updatefc(tb, vcmod.VC0, 0, repeat_bound(0))


@cocotb.test()
async def updfc_zero_lost_updatefc_vc1(dut):
    """The same on VC1, within the two-VC repeat bound of 65,536 + 241 cycles."""
    tb = VcTb(dut, seed=5211, budget=120_000, tx_rate=1.0)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    await lost_updatefc(tb, vcmod.VC1, TC_VC1, updfc_interval_cycles(0) + TWO_VC_REPEAT_MARGIN)
