# =============================================================================
# test_init_timeout.py : DL_Init timeout, retrain and link-disable
# =============================================================================

import cocotb

from frp_env.lphy import DLLP
from frp_env.partner import DL_ACTIVE, INIT2_TYPES, SILENT, SILENT_UNTIL_RETRAIN, fc_dllp
from frp_env.tb import EP_BAR32
from frp_model import link_control, regmap
from test_regs_ctm import RegsTb

TIMEOUT = 3000
SILENT_WINDOW = 140_000
FC_INIT1 = 1                       # LINK_STATUS.dl_state
FC_INIT2 = 2

# Entry held over an expiry
HELD_RESEND   = 16                 # FC_RESEND
READY_LEAD    = 1500               # ready low this many cycles before the expiry
FI2_LEAD      = 300                # partner InitFC2 this many cycles before it
FI2_MARGIN    = 100                # receive latency allowed for FI2
HOLD_AFTER    = 400                # ready low this many cycles after it
LOSS_AFTER    = 200                # LinkUp dropped this many cycles after it
PHASE2_CODES  = (0xC0, 0xD0, 0xE0, 0x80, 0x90, 0xA0)
INIT2_CPL     = 0xE0


# =============================================================================
# Harness
# =============================================================================

class InitTb(RegsTb):
    """Register harness that compares retrain and link-disable with the model."""

    def __init__(self, dut, seed, timeout, budget=120_000):
        super().__init__(dut, seed=seed, budget=budget)
        self.timeout = timeout

    async def set_timeout(self):
        await self.write_checked(0x02C, self.timeout)
        value = await self.read_checked(0x02C)
        assert value == self.timeout & link_control.INIT_TIMEOUT_MASK, \
            f"INIT_TIMEOUT reads {value:#x} after writing {self.timeout:#x}"

    def model(self):
        return link_control.pin_schedule(self.timeout, self.lphy.link_events, self.dl_up_events,
                                         self.cycle)

    def seen(self):
        """(cycle, kind) of every retrain pulse and link-disable rise at the pins."""
        events = [(cycle, link_control.RETRAIN) for cycle in self.lphy.retrain_requests]
        events += [(cycle, link_control.DISABLE) for cycle, event in self.lphy.link_events
                   if event == "disable"]
        return sorted(events)

    def check_schedule(self, what):
        """Retrain pulses and link-disable rises exactly where the model puts them."""
        model = self.model()
        expected = link_control.pin_events(model)
        seen = self.seen()
        self.log.info("%s: INIT_TIMEOUT %d, DL_Init entries %s, expected %s, seen %s", what,
                      self.timeout, [period.entry for period in model.periods], expected, seen)
        assert seen == expected, f"{what}: retrain and link-disable at {seen}, model {expected}"
        self.scoreboard.checks += 1
        return model

    def linkup_rises(self):
        return [cycle for cycle, event in self.lphy.link_events if event is True]

    async def wait_events(self, count, limit, what):
        await self.wait_for(lambda: len(self.seen()) >= count, limit, what)

    async def dl_state(self):
        return await self.read_checked(0x018) & regmap.LS_DL_STATE


class HeldTb(InitTb):
    """InitTb with the partner's FI2 trigger gated and the transmit ready timed.

    The ready-low window is longer than the transmit path can absorb in
    InitFC2 sets, so the set requested last stays open until ready returns.
    The path holds at most 22 beats of four DLLPs (Interface Specification,
    section 4.4), fewer than 31 sets, and READY_LEAD - FI2_LEAD is over 60
    set periods at HELD_RESEND.
    """

    def __init__(self, dut, seed, timeout, budget=60_000):
        super().__init__(dut, seed=seed, timeout=timeout, budget=budget)
        self.gate_closed = False
        self.pending = []
        self.ready_edges = []
        self.init2_cpl = []
        self.lphy.monitors.append(self)
        self.partner.rx_filter = self._note_block_dllp

    # LPHY monitor
    def tx_edge(self, cycle, ready, taken):
        self.ready_edges.append((cycle, ready))

    def rx_beat(self, cycle, beat):
        pass

    def _note_block_dllp(self, packet, partner):
        if packet.kind == DLLP and packet.data[0] & 0xF8 == INIT2_CPL:
            self.init2_cpl.append(partner.cycle)
        return [packet]

    def _gate_partner_dllp(self, packet, partner):
        if self.gate_closed and packet.kind == DLLP and packet.data[0] & 0xF8 in PHASE2_CODES:
            partner.stats["phase2_held"] += 1
            return []
        return [packet]

    def hold_fi2(self):
        """No InitFC2 or UpdateFC from the partner until release_fi2."""
        self.gate_closed = True
        self.partner.tx_filter = self._gate_partner_dllp

    def release_fi2(self):
        """The partner's InitFC2 set now, and FI2 set within FI2_MARGIN cycles."""
        self.gate_closed = False
        for fc_type in range(3):
            hdr, data = self.partner.credits[fc_type]
            self.partner.send_raw_dllp(fc_dllp(INIT2_TYPES, fc_type, hdr, data))
        self.pending.append(self.cycle + FI2_MARGIN)

    def model(self):
        return link_control.pin_schedule(self.timeout, self.lphy.link_events, self.dl_up_events,
                                         self.cycle, self.pending)

    async def set_resend(self, value):
        await self.write_checked(0x028, value)
        assert await self.read_checked(0x028) == value, "FC_RESEND read back"

    async def until(self, cycle, what):
        assert self.cycle < cycle, f"{what}: cycle {cycle} already passed at {self.cycle}"
        while self.cycle < cycle:
            await self.cycles(1)

    def ready_rise_after(self, cycle):
        """First edge after cycle at which ready is sampled high again."""
        low = False
        for edge, ready in self.ready_edges:
            if edge <= cycle:
                continue
            if not ready:
                low = True
            elif low:
                return edge
        return None

    def dl_up_rise(self):
        rises = [cycle for cycle, level in self.dl_up_events if level]
        return rises[0] if rises else None

    async def start_held(self, expiry):
        """LinkUp, then the entry made pending with a set held open over expiry."""
        await self.reset()
        await self.set_timeout()
        await self.set_resend(HELD_RESEND)
        self.lphy.tx_rate = 1.0
        self.hold_fi2()
        self.lphy.start_link(20)
        await self.wait_for(lambda: self.linkup_rises(), 200, "LinkUp")
        edge = self.linkup_rises()[0] + link_control.ENTRY_EDGES + expiry * self.timeout
        await self.wait_for(lambda: self.partner.block_init2_sets >= 1, 2000,
                            "an InitFC2 set of the block at the LPHY")
        await self.until(edge - READY_LEAD, "ready-low window")
        self.lphy.tx_rate = 0.0
        await self.until(edge - FI2_LEAD, "partner InitFC2")
        self.release_fi2()
        assert self.pending[-1] < edge, "FI2 margin reaches the expiry"
        return edge

    async def end_held(self, edge, what):
        """Ready back after the window, and DL_Up within the window the spec allows."""
        await self.until(edge + 100, what)
        state = await self.dl_state()
        assert state == FC_INIT2, f"{what}: LINK_STATUS.dl_state {state} during the hold"
        await self.until(edge + HOLD_AFTER, what)
        assert not self.dl_up_events, f"{what}: DL_Up {self.dl_up_events} with the set held open"
        window_end = self.cycle
        self.lphy.tx_rate = 1.0
        await self.wait_for(lambda: self.dl_up, 2000, f"{what}: DL_Up after the set")
        await self.cycles(200)

        # The set ends at the earliest in the cycle before the first ready
        # edge, and the entry edge is never after the edge at which the LPHY
        # takes its Cpl. DL_Up is read one cycle after the entry edge.
        rise = self.dl_up_rise()
        ready = self.ready_rise_after(edge - READY_LEAD)
        assert ready is not None and ready >= window_end, f"{what}: ready rise {ready}"
        last_cpl = max(self.init2_cpl)
        self.log.info("%s: expiry edge %d, ready back at edge %d, DL_Up read at %d, "
                      "last InitFC2-Cpl taken at %d", what, edge, ready, rise, last_cpl)
        assert last_cpl >= ready, \
            f"{what}: no InitFC2 set left for the LPHY after the window (last Cpl {last_cpl})"
        assert ready + link_control.READ_EDGES <= rise <= last_cpl + link_control.READ_EDGES, \
            f"{what}: DL_Up read at {rise}, expected from {ready + 1} to {last_cpl + 1}"
        self.scoreboard.checks += 1


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def init_timeout_retrain_then_disable(dut):
    """A partner silent in DL_Init: retrain at the first expiry, link-disable at the second."""
    tb = InitTb(dut, seed=4101, timeout=TIMEOUT)
    await tb.reset()
    await tb.set_timeout()
    tb.partner.init_silence = SILENT
    tb.lphy.start_link(20)
    await tb.wait_events(1, 2 * TIMEOUT, "retrain at the first DL_Init timeout")
    state = await tb.dl_state()
    assert state == FC_INIT1, f"LINK_STATUS.dl_state {state} after the retrain, expected FC_INIT1"
    assert tb.lphy.link_up, "LinkUp fell at the retrain"
    await tb.wait_events(2, 2 * TIMEOUT, "link-disable at the second DL_Init timeout")
    model = tb.check_schedule("silent partner")
    up = tb.linkup_rises()[0]
    retrain, disable = [cycle for cycle, _ in tb.seen()]
    tb.log.info("retrain %d and link-disable %d cycles after LinkUp", retrain - up, disable - up)
    assert tb.lphy.retrains == 1, f"the LPHY model retrained {tb.lphy.retrains} times"
    assert not tb.dl_up_events, "DL_Up rose with a silent partner"

    # error status and counter
    for _ in range(model.error_count()):
        tb.errors.report(link_control.ERR_INIT_TO)
    await tb.check_errors("two DL_Init timeouts")

    # the link comes back and carries traffic once the partner speaks
    tb.partner.init_silence = None
    await tb.bring_up(limit=20_000)
    tb.check_schedule("after the restart")
    tb.fill_endpoint(41)
    await tb.round_trip(EP_BAR32 + 0x900, 64, "after the link-disable")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def init_timeout_retrain_recovers(dut):
    """A partner that restarts InitFC after the retrain reaches DL_Active with no link-disable."""
    tb = InitTb(dut, seed=4102, timeout=TIMEOUT)
    await tb.reset()
    await tb.set_timeout()
    tb.partner.init_silence = SILENT_UNTIL_RETRAIN
    tb.lphy.start_link(20)
    await tb.wait_events(1, 2 * TIMEOUT, "retrain at the first DL_Init timeout")
    retrain = tb.seen()[0][0]
    await tb.wait_for(lambda: tb.dl_up, TIMEOUT, "DL_Up after the retrain")
    up_at = tb.cycle
    tb.log.info("DL_Up %d cycles after the retrain pulse", up_at - retrain)

    # The partner can take the block's only InitFC2 set in its own FC_INIT1,
    # and then waits for the first UpdateFC of the block.
    await tb.wait_for(lambda: tb.partner.state == DL_ACTIVE, tb.cfg.updfc_interval + 1000,
                      "partner DL_Active")

    # stay past the second expiry that the DL_Init would have had
    await tb.cycles(2 * TIMEOUT)
    model = tb.check_schedule("InitFC after the retrain")
    assert [kind for _, kind in tb.seen()] == [link_control.RETRAIN], \
        f"expiries {tb.seen()}, expected one retrain"
    assert tb.dl_up and tb.lphy.link_up, "DL_Up or LinkUp fell after the recovery"
    state = await tb.dl_state()
    assert state == regmap.DL_ACTIVE, f"LINK_STATUS.dl_state {state}, expected DL_Active"
    for _ in range(model.error_count()):
        tb.errors.report(link_control.ERR_INIT_TO)
    await tb.check_errors("one DL_Init timeout")

    tb.fill_endpoint(42)
    await tb.round_trip(EP_BAR32 + 0xA00, 256, "after the retrain")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def init_timeout_linkup_loss_restarts(dut):
    """LinkUp lost between the expiries: the next DL_Init gets a retrain at its first expiry."""
    tb = InitTb(dut, seed=4103, timeout=TIMEOUT)
    await tb.reset()
    await tb.set_timeout()
    tb.partner.init_silence = SILENT
    tb.lphy.start_link(20)
    await tb.wait_events(1, 2 * TIMEOUT, "retrain at the first DL_Init timeout")
    await tb.cycles(TIMEOUT // 2)
    assert len(tb.seen()) == 1, f"expiries {tb.seen()} before the LinkUp loss"
    tb.lphy.drop_link(300)
    await tb.wait_for(lambda: len(tb.linkup_rises()) == 2, 2000, "LinkUp back")
    await tb.wait_events(2, 2 * TIMEOUT, "the first expiry of the second DL_Init")
    assert tb.seen()[1][1] == link_control.RETRAIN, \
        f"the second DL_Init began its escalation with {tb.seen()[1][1]}, expected a retrain"
    await tb.wait_events(3, 2 * TIMEOUT, "link-disable at the second expiry of the second DL_Init")
    model = tb.check_schedule("LinkUp lost between the expiries")
    assert [kind for _, kind in tb.seen()] == [link_control.RETRAIN, link_control.RETRAIN,
                                               link_control.DISABLE]
    for _ in range(model.error_count()):
        tb.errors.report(link_control.ERR_INIT_TO)
    await tb.check_errors("three DL_Init timeouts")

    tb.partner.init_silence = None
    await tb.bring_up(limit=20_000)
    tb.fill_endpoint(43)
    await tb.round_trip(EP_BAR32 + 0xB00, 64, "after the escalation")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def init_timeout_zero_never(dut):
    """INIT_TIMEOUT of 0: a silent partner never gets a retrain or a link-disable."""
    tb = InitTb(dut, seed=4104, timeout=0, budget=SILENT_WINDOW + 40_000)
    await tb.reset()
    await tb.set_timeout()
    tb.partner.init_silence = SILENT
    tb.lphy.start_link(20)
    await tb.cycles(SILENT_WINDOW)
    tb.check_schedule("INIT_TIMEOUT 0")
    assert not tb.seen(), f"retrain or link-disable at {tb.seen()} with INIT_TIMEOUT 0"
    assert tb.lphy.link_up and not tb.dl_up_events, "LinkUp or DL_Up changed in the window"
    assert tb.partner.stats["rx_initfc1"] >= SILENT_WINDOW // tb.cfg.fc_resend, \
        f"the block sent {tb.partner.stats['rx_initfc1']} InitFC1 in {SILENT_WINDOW} cycles"
    state = await tb.dl_state()
    assert state == FC_INIT1, f"LINK_STATUS.dl_state {state}, expected FC_INIT1"
    await tb.check_errors("no DL_Init timeout")

    tb.partner.init_silence = None
    await tb.bring_up(limit=20_000)
    tb.fill_endpoint(44)
    await tb.round_trip(EP_BAR32 + 0xC00, 64, "after the long DL_Init")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def init_held_first_expiry(dut):
    """An InitFC2 set held open over the first expiry: no retrain, DL_Up when the set ends."""
    tb = HeldTb(dut, seed=4105, timeout=TIMEOUT)
    edge = await tb.start_held(1)
    await tb.end_held(edge, "held first expiry")
    model = tb.check_schedule("entry pending at the first expiry")
    assert not tb.seen(), f"retrain or link-disable at {tb.seen()}"
    assert model.error_count() == 0, "model counted an expiry"
    assert tb.lphy.retrains == 0, f"the LPHY model retrained {tb.lphy.retrains} times"
    await tb.check_errors("no DL_Init timeout")

    await tb.wait_for(lambda: tb.partner.state == DL_ACTIVE, 1000, "partner DL_Active")
    tb.fill_endpoint(45)
    await tb.round_trip(EP_BAR32 + 0xD00, 256, "after the held entry")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def init_held_second_expiry(dut):
    """An InitFC2 set held open over the second expiry: one retrain, no link-disable."""
    tb = HeldTb(dut, seed=4106, timeout=TIMEOUT)
    edge = await tb.start_held(2)
    await tb.end_held(edge, "held second expiry")
    model = tb.check_schedule("entry pending at the second expiry")
    assert [kind for _, kind in tb.seen()] == [link_control.RETRAIN], \
        f"expiries {tb.seen()}, expected one retrain"
    for _ in range(model.error_count()):
        tb.errors.report(link_control.ERR_INIT_TO)
    await tb.check_errors("one DL_Init timeout")

    await tb.wait_for(lambda: tb.partner.state == DL_ACTIVE, 1000, "partner DL_Active")
    await tb.cycles(2 * TIMEOUT)
    assert tb.dl_up and tb.lphy.link_up, "DL_Up or LinkUp fell after the held entry"
    assert [kind for _, kind in tb.seen()] == [link_control.RETRAIN], \
        f"expiries {tb.seen()} after the held entry"
    tb.fill_endpoint(46)
    await tb.round_trip(EP_BAR32 + 0xE00, 256, "after the held entry")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def init_held_linkup_lost(dut):
    """LinkUp lost while the held timer waits: the first expiry at that edge, then DL_Inactive."""
    tb = HeldTb(dut, seed=4107, timeout=TIMEOUT)
    edge = await tb.start_held(1)
    await tb.until(edge + LOSS_AFTER, "LinkUp drop")
    assert not tb.seen() and not tb.dl_up_events, \
        f"expiry {tb.seen()} or DL_Up {tb.dl_up_events} before the drop"
    tb.lphy.drop_link(300)
    await tb.cycles(20)
    state = await tb.dl_state()
    assert state == 0, f"LINK_STATUS.dl_state {state} after the LinkUp loss, expected DL_Inactive"
    model = tb.check_schedule("LinkUp lost in the hold")
    assert [kind for _, kind in tb.seen()] == [link_control.RETRAIN], \
        f"expiries {tb.seen()}, expected one retrain at the loss"
    assert not tb.dl_up_events, f"DL_Up {tb.dl_up_events} with LinkUp lost in the hold"
    for _ in range(model.error_count()):
        tb.errors.report(link_control.ERR_INIT_TO)
    await tb.check_errors("one DL_Init timeout at the loss")

    # normal DL_Init once LinkUp returns
    tb.lphy.tx_rate = 1.0
    tb.partner.tx_filter = None
    await tb.bring_up(limit=20_000)
    tb.check_schedule("after the loss")
    tb.fill_endpoint(47)
    await tb.round_trip(EP_BAR32 + 0xF00, 64, "after the loss in the hold")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()
