# =============================================================================
# test_rx_overrun.py : posted data overrun and the writes after it
# =============================================================================

import cocotb

from frp_env.partner import FC_P, UPDATE_TYPES
from frp_model import events
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model import vc as vcmod
from test_tl_closure import CONTAIN, clear_counters
from test_tl_env import TlTb, pattern
from test_tl_gaps import ERR_RX_OVERFLOW, count_of
from test_vc_env import TC_VC1, VcTb

PAYLOAD = 512
WRITE_BASE = 0x20_0000
SETTLE = 2000


class OverrunWatch:
    """The block's posted credits of one VC as the partner sees them.

    Every write the partner sends on the VC is charged to the model. A write
    that does not fit is kept out of the scoreboard, because the block must
    drop it, and its address goes to ``dropped``.
    """

    def __init__(self, tb, vc, advertised):
        self.tb = tb
        self.vc = vc
        self.model = events.ReceiveCredits(*advertised)
        self.fitted = {}
        self.dropped = []
        partner = tb.partner
        board = tb.scoreboard
        partner_sent = board.partner_sent

        if vc == vcmod.VC1:
            receive_vc1 = partner._vc1_receive_updatefc

            def vc1_update(dllp, fc_type):
                if fc_type == FC_P:
                    self.model.advertised(dllp.hdr_fc, dllp.data_fc)
                receive_vc1(dllp, fc_type)
            partner._vc1_receive_updatefc = vc1_update
        else:
            receive = partner._receive_updatefc

            def update(dllp):
                if dllp.type == UPDATE_TYPES[FC_P] and dllp.vc == 0:
                    self.model.advertised(dllp.hdr_fc, dllp.data_fc)
                receive(dllp)
            partner._receive_updatefc = update

        def sent(raw):
            head = tlpmod.decode(raw)
            vc_of, _ = vcmod.received_tlp(tb.cfg.tc_map(), head)
            if head.is_mem and head.has_data and vc_of == vc:
                fits = self.model.sent(1, (4 * head.dw_length + 15) // 16)
                self.fitted[head.address] = fits
                if not fits:
                    self.dropped.append(head.address)
                    return
            partner_sent(raw)
        board.partner_sent = sent


def ignore_credits(tb, vc, ignored):
    if vc == vcmod.VC1:
        tb.partner.ignore_vc1_credits = ignored
    else:
        tb.partner.ignore_vc0_credits = ignored


async def drained(tb, limit=40_000):
    partner = tb.partner
    await tb.wait_for(lambda: not partner.tl_queue and not partner.vc1.queue and not partner.replay
                      and not partner.replay_queue, limit, "the partner's queued writes sent")


async def posted_overrun(tb, vc, tc, advertised, flood, after, last):
    """Flood the posted ring past the credits, then send within them, and check each write."""
    partner = tb.partner
    await tb.write_reg(tl.REG_ERR_MASK, 1 << ERR_RX_OVERFLOW)
    await clear_counters(tb)
    watch = OverrunWatch(tb, vc, advertised)
    addresses = []

    def write(count):
        for _ in range(count):
            n = len(addresses)
            address = WRITE_BASE + PAYLOAD * n
            addresses.append(address)
            partner.send_tlp(tlpmod.mem_write(address, pattern(n, PAYLOAD), tc=tc), vc=vc)

    # flood behind a held AXI master
    tb.hold_writes(True)
    ignore_credits(tb, vc, True)
    write(flood)
    await drained(tb)
    ignore_credits(tb, vc, False)
    await tb.cycles(SETTLE)
    flooded = len(watch.dropped)
    assert flooded, "the flood never passed the advertised credits"

    # within the credits, before and after the master drains
    write(after)
    await tb.cycles(SETTLE)
    tb.hold_writes(False)
    await drained(tb)
    await tb.cycles(SETTLE)
    write(last)
    await drained(tb)
    await tb.cycles(SETTLE)

    late = [address for address in addresses[flood:] if not watch.fitted.get(address)]
    assert not late, f"{len(late)} writes past the credits after the flood, the partner gate let them go"
    count = await count_of(tb, ERR_RX_OVERFLOW)
    tb.log.info("%d writes, %d dropped by the model, RX_OVERFLOW %d", len(addresses), flooded, count)

    missing = []
    for n, address in enumerate(addresses):
        want = pattern(n, PAYLOAD) if watch.fitted.get(address) else bytes(PAYLOAD)
        if tb.ram.read(address, PAYLOAD) != want:
            missing.append(n)
    assert not missing, (f"memory differs for {len(missing)} of {len(addresses)} writes "
                         f"({missing[:12]}{' ...' if len(missing) > 12 else ''}), the model drops only "
                         f"{flooded} of the first {flood}, RX_OVERFLOW {count}")
    assert count == flooded, f"RX_OVERFLOW counted {count}, model {flooded}"
    assert not tb.level(CONTAIN) and tb.dl_up, "a masked overflow started containment"
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


# =============================================================================
# VC0
# =============================================================================

@cocotb.test()
async def rx_overrun_vc0_recovers(dut):
    """Posted writes past the data credits on VC0 are dropped, and every later write within them lands."""
    tb = TlTb(dut, seed=5101, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    await posted_overrun(tb, vcmod.VC0, 0, tb.cfg.advertised[FC_P], 56, 20, 10)


# =============================================================================
# VC1
# =============================================================================

@cocotb.test()
async def rx_overrun_vc1_recovers(dut):
    """Posted writes past the data credits on VC1 are dropped, and every later write within them lands."""
    tb = VcTb(dut, seed=5111, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    await posted_overrun(tb, vcmod.VC1, TC_VC1, vcmod.VC1_ADVERTISED[FC_P], 32, 12, 0)
