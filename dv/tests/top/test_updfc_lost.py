# =============================================================================
# test_updfc_lost.py : recovery from lost UpdateFCs on the timer
# =============================================================================

import cocotb
from cocotbext.pcie.core.dllp import Dllp

from frp_env.lphy import DLLP
from frp_env.partner import FC_P, UPDATE_TYPES
from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model.dl_transmit import repeat_bound
from test_tl_env import TlTb, pattern
from test_tl_gaps import wait_queue_steady

UPDFC_INTERVAL = regmap.BY_NAME["UPDFC_INTERVAL"].offset
WRITE_BASE = 0x30_0000
EXTRA_WRITES = 4
LATE_WRITES = 8
DELIVERY_CYCLES = 5000


class UpdateFcLoss:
    """Every VC0 UpdateFC the partner receives, with its cycle, dropped while ``losing`` is set."""

    def __init__(self, tb):
        self.losing = False
        self.lost = []
        self.passed = []
        partner = tb.partner

        def filtered(packet, _partner):
            if packet.kind != DLLP:
                return [packet]
            dllp = Dllp.unpack(packet.data[:4])
            if dllp.type not in UPDATE_TYPES or dllp.vc != 0:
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


@cocotb.test()
async def updfc_zero_lost_updatefc(dut):
    """With UPDFC_INTERVAL 0 a lost UpdateFC-P is sent again on the 65,536-cycle timer, so held writes go."""
    tb = TlTb(dut, seed=5201, budget=120_000, tx_rate=1.0)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    await tb.write_reg(UPDFC_INTERVAL, 0)
    tb.cfg.updfc_interval = 0
    loss = UpdateFcLoss(tb)
    headers = tb.cfg.advertised[FC_P][0]
    sent = 0

    def write(count):
        nonlocal sent
        for _ in range(count):
            partner.send_tlp(tlpmod.mem_write(WRITE_BASE + 0x100 * sent, pattern(sent, 16)))
            sent += 1

    # every posted header used behind a held AXI master
    tb.hold_writes(True)
    write(headers + EXTRA_WRITES)
    await wait_queue_steady(tb)
    limit, consumed = partner.tx_limit[FC_P][0], partner.tx_consumed[FC_P][0]
    assert partner.tl_queue and limit == consumed, \
        f"posted header gate at limit {limit}, consumed {consumed}, {len(partner.tl_queue)} writes queued"

    # the returns are lost on the wire
    loss.losing = True
    tb.hold_writes(False)
    await tb.wait_for(lambda: len(tb.m_b) >= sent - len(partner.tl_queue), 20_000, "the held writes on AXI")
    await tb.cycles(500)
    loss.losing = False
    last = loss.last_lost(FC_P)
    assert last is not None, "no UpdateFC-P was lost, the case was not made"
    assert partner.tx_limit[FC_P][0] == limit, "an UpdateFC-P got through while they were lost"

    # late writes wait for the next timed UpdateFC-P
    write(LATE_WRITES)
    waiting = len(partner.tl_queue)
    bound = repeat_bound(tb.cfg.updfc_interval)
    deadline = last + bound
    tb.log.info("last UpdateFC-P lost at cycle %d, next due by cycle %d", last, deadline)
    while partner.tl_queue and partner.cycle <= deadline:
        await tb.cycles(100)
    queued = len(partner.tl_queue)
    following = loss.first_passed(FC_P, last)
    assert not queued, (f"{queued} of {waiting} writes not sent {bound} cycles after the last lost "
                        f"UpdateFC-P, posted header gate at limit {partner.tx_limit[FC_P][0]}, "
                        f"consumed {partner.tx_consumed[FC_P][0]}, next UpdateFC-P at {following}")
    assert following is not None, "the late writes went with no UpdateFC-P after the lost one"
    assert following - last <= bound, f"UpdateFC-P {following - last} cycles after the lost one, bound {bound}"

    await tb.wait_for(tb.inbound_done, DELIVERY_CYCLES, "the late writes on AXI")
    for n in range(sent):
        address = WRITE_BASE + 0x100 * n
        assert tb.ram.read(address, 16) == pattern(n, 16), f"write {n} at {address:#x}: memory differs"
    tb.scoreboard.check_inbound_writes()
    tb.final_check()
