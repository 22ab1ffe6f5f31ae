# =============================================================================
# test_init_timeout.py : DL_Init timeout, retrain and link-disable
# =============================================================================

import cocotb

from frp_env.partner import DL_ACTIVE, SILENT, SILENT_UNTIL_RETRAIN
from frp_env.tb import EP_BAR32
from frp_model import link_control, regmap
from test_regs_ctm import RegsTb

TIMEOUT = 3000
SILENT_WINDOW = 140_000
FC_INIT1 = 1                       # LINK_STATUS.dl_state


# =============================================================================
# Harness
# =============================================================================

class InitTb(RegsTb):
    """Register harness that compares retrain and link-disable with the model."""

    def __init__(self, dut, seed, timeout, budget=120_000):
        super().__init__(dut, seed=seed, budget=budget)
        self.timeout = timeout
        self.released = None

    async def reset(self, cycles=10):
        await super().reset(cycles)
        self.released = self.cycle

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
        return sorted(event for event in events if event[0] > self.released)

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
