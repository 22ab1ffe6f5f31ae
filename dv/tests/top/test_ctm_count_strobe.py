# =============================================================================
# test_ctm_count_strobe.py : byte strobes on the RC counter fields
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.dllp import Dllp

from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.containment import ContainmentModel
from test_regs_ctm import CONTAIN, RegsTb
from test_regs_design import BAD_SPAN, HeldB, refuse_writes
from test_tl_env import pattern

CTM_COUNT = regmap.BY_NAME["CTM_COUNT"]
ERR_SURPRISE = 6
ERR_AXI_M = 17
ERR_BAD_DLLP = 1


# =============================================================================
# Containment counts
# =============================================================================

class CtmCounts:
    """Containment model run on the sequencer's inputs, with its own field clears.

    The model never takes the block's count clear, so the expected fields
    follow the register map alone.
    """

    def __init__(self, tb):
        self.tb = tb
        self.model = ContainmentModel()
        self.entered_base = 0
        self.retriggered_base = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        ctm = tb.dut.u_regs.u_ctm
        while True:
            await RisingEdge(tb.dut.clk_i)
            if tb.in_reset:
                continue
            self.model.step(bool(int(ctm.trigger_i.value)), bool(int(ctm.release_i.value)),
                            bool(int(ctm.drained_i.value)), bool(int(ctm.link_idle_i.value)),
                            bool(int(ctm.auto_restart_i.value)))

    def expected(self):
        entered = self.model.entered - self.entered_base
        retriggered = self.model.retriggered - self.retriggered_base
        return (retriggered << 16) | entered

    def written(self, strobe):
        after = regmap.after_write(CTM_COUNT, self.expected(), 0, strobe)
        if not after & 0xFFFF:
            self.entered_base = self.model.entered
        if not after >> 16:
            self.retriggered_base = self.model.retriggered


# =============================================================================
# Steps
# =============================================================================

async def contained_round(tb, held, index):
    """Surprise Down with a refused inbound write's B held, let go while contained.

    The SLVERR B then raises a fatal AXI_M error inside the containment,
    which counts as a retrigger.
    """
    b_done = int(tb.ram.write_if.b_channel.count())
    held.hold = True
    tb.partner.send_tlp(tlpmod.mem_write(BAD_SPAN.start + 0x100 * index, pattern(index, 64)))
    await tb.wait_for(lambda: tb.ram.write_if.b_channel.count() > b_done, 5000,
                      f"round {index}: B of the refused write queued")

    tb.lphy.drop_link(400)
    await tb.wait_for(lambda: tb.level(CONTAIN), 200, f"round {index}: contain_o")
    await tb.cycles(300)
    held.hold = False
    await tb.wait_for(lambda: not tb.level(CONTAIN), 3000, f"round {index}: containment end")
    tb.tags = tl.TagModel(tb.cfg.tag10)
    await tb.bring_up(limit=20_000)
    await tb.cycles(100)


async def check_ctm_count(tb, counts, what):
    value = await tb.read_checked(CTM_COUNT.offset)
    want = counts.expected()
    if value != want:
        tb.scoreboard.error(f"{what}: CTM_COUNT {value:#010x}, expected {want:#010x}")
    tb.scoreboard.checks += 1


async def strobe_write(tb, counts, strobe):
    await tb.write_checked(CTM_COUNT.offset, 0xFFFF_FFFF, strobe)
    counts.written(strobe)
    await check_ctm_count(tb, counts, f"after a write with pstrb {strobe:#x}")


async def bad_dllps(tb, number):
    for _ in range(number):
        tb.partner.send_raw_dllp(Dllp.create_ack((tb.partner.next_rcv_seq - 1) % 4096),
                                 bad_crc=True)
        await tb.cycles(100)
        tb.errors.report(ERR_BAD_DLLP)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def ctm_count_field_strobes(dut):
    """A CTM_COUNT write clears only the RC fields whose byte lanes are strobed."""
    tb = RegsTb(dut, seed=761, budget=200_000)
    counts = CtmCounts(tb)
    held = HeldB()
    tb.ram.write_if.b_channel.set_pause_generator(held)
    refuse_writes(tb, BAD_SPAN)
    await tb.reset()
    await tb.write_severity(regmap.SEVERITY_RESET | (1 << ERR_AXI_M))
    await tb.write_mask(1 << ERR_SURPRISE)
    await tb.bring_up()

    # upper lanes first, then lower, each field nonzero when written
    plan = [(2, (0x0, 0x4, 0x2)), (1, (0x8, 0x1)), (1, (0xC, 0x3)), (1, (0x5,))]
    index = 0
    for rounds, strobes in plan:
        for _ in range(rounds):
            await contained_round(tb, held, index)
            index += 1
        await check_ctm_count(tb, counts, f"after {index} containments")
        for strobe in strobes:
            await strobe_write(tb, counts, strobe)

    if counts.model.retriggered < index:
        tb.scoreboard.error(f"the model counted {counts.model.retriggered} retriggers "
                            f"in {index} rounds")
    tb.final_check()


@cocotb.test()
async def err_count_lane_strobes(dut):
    """An ERR_COUNT write clears the count only when a lane of the field is strobed."""
    tb = RegsTb(dut, seed=762, budget=120_000)
    register = regmap.BY_NAME[f"ERR_COUNT{ERR_BAD_DLLP}"]
    await tb.reset()
    await tb.bring_up()
    await tb.clear_errors()

    for strobe in (0x4, 0x8, 0xC, 0x0, 0x2, 0x1, 0x3):
        await bad_dllps(tb, 2)
        await tb.check_errors(f"before pstrb {strobe:#x}")
        old = tb.errors.counts[ERR_BAD_DLLP]
        await tb.write_checked(register.offset, 0xFFFF_FFFF, strobe)
        tb.errors.counts[ERR_BAD_DLLP] = regmap.after_write(register, old, 0xFFFF_FFFF, strobe)
        await tb.check_errors(f"ERR_COUNT{ERR_BAD_DLLP} written with pstrb {strobe:#x}")
    tb.final_check()
