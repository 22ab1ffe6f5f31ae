# =============================================================================
# test_rdata_error_stable.py : AXI slave R held stable under back-pressure
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import transaction as tl
from test_tl_env import TlTb, pause

OUTSIDE = 0x0000_4000_0000_0000
BEAT_BYTES = 128
R_SIGNALS = ("s_axi_rvalid", "s_axi_rid", "s_axi_rresp", "s_axi_rlast", "s_axi_rdata")


class RStability:
    """Flags every cycle in which an R beat offered without RREADY has changed."""

    def __init__(self, tb):
        self.tb = tb
        self.stalled = {"OKAY": 0, "SLVERR": 0, "DECERR": 0}
        self.changes = []
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        dut = tb.dut
        held = None
        while True:
            await RisingEdge(dut.clk_i)
            if tb.in_reset:
                held = None
                continue
            now = tuple(int(getattr(dut, name).value) for name in R_SIGNALS)
            if held is not None:
                moved = [name for name, before, after in zip(R_SIGNALS, held, now) if before != after]
                if moved:
                    self.changes.append(f"cycle {tb.cycle}: {', '.join(moved)} changed while a "
                                        f"beat of ID {held[1]} RRESP {held[2]} RLAST {held[3]} "
                                        f"waited for RREADY")
            held = None
            if now[0] and not int(dut.s_axi_rready.value):
                held = now
                self.stalled[("OKAY", "EXOKAY", "SLVERR", "DECERR")[now[2]]] += 1

    def report(self):
        self.tb.scoreboard.errors.extend(self.changes[:10])
        if len(self.changes) > 10:
            self.tb.scoreboard.errors.append(f"{len(self.changes)} changes in all")
        self.tb.scoreboard.checks += 1


def launch(tb, rng, count):
    """A mix of endpoint reads on IDs 0 and 1 and reads outside every window."""
    reads = []
    for _ in range(count):
        arid = rng.randrange(2)
        if rng.random() < 0.5:
            beats = rng.randint(2, 16)
            address = OUTSIDE + 0x1_0000 * rng.randrange(64)
            reads.append(("outside", address, beats * BEAT_BYTES,
                          tb.axi.init_read(address, beats * BEAT_BYTES, arid=arid)))
        else:
            length = rng.choice((4, 64, 256, 512, 1024))
            address = EP_BAR32 + 0x1000 * rng.randrange(200) + 4 * rng.randrange(64)
            reads.append(("memory", address, length,
                          tb.axi.init_read(address, length, arid=arid)))
    return reads


async def check_reads(tb, reads, allowed, what):
    for kind, address, length, operation in reads:
        await operation.wait()
        result = operation.data
        if result.resp not in allowed[kind]:
            tb.scoreboard.error(f"{what}: {kind} read at {address:#x} got RRESP {result.resp}")
        elif kind == "memory" and result.resp == tl.AXI_OKAY \
                and result.data != tb.endpoint_bytes(address, length):
            tb.scoreboard.error(f"{what}: data of the read at {address:#x} differs")
        tb.scoreboard.checks += 1


@cocotb.test()
async def rdata_error_beat_stable(dut):
    """Every R signal of the AXI slave holds while RVALID is high and RREADY low (AXI4 A3.2.1)."""
    tb = TlTb(dut, seed=771, budget=200_000, slave_backpressure=False)
    tb.axi.read_if.r_channel.set_pause_generator(pause(0.7, 772))
    rng = tb.rng
    stability = RStability(tb)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(9)

    # data and DECERR beats
    reads = launch(tb, rng, 40)
    await check_reads(tb, reads, {"memory": {tl.AXI_OKAY}, "outside": {tl.AXI_DECERR}},
                      "link up")

    # SLVERR after a LinkUp loss, while more of both are in flight
    reads = launch(tb, rng, 24)
    await tb.cycles(40)
    tb.lphy.drop_link(300)
    reads += launch(tb, rng, 16)
    await check_reads(tb, reads, {"memory": {tl.AXI_OKAY, tl.AXI_SLVERR},
                                  "outside": {tl.AXI_DECERR, tl.AXI_SLVERR}}, "LinkUp lost")
    await tb.wait_for(lambda: not tb.level(2), 10_000, "containment end")
    tb.tags = tl.TagModel(tb.cfg.tag10)
    await tb.bring_up(limit=20_000)

    reads = launch(tb, rng, 20)
    await check_reads(tb, reads, {"memory": {tl.AXI_OKAY}, "outside": {tl.AXI_DECERR}},
                      "after the restart")

    tb.log.info("stalled beats by response: %s", stability.stalled)
    for kind in ("OKAY", "DECERR", "SLVERR"):
        if not stability.stalled[kind]:
            tb.scoreboard.error(f"no {kind} beat waited for RREADY")
    stability.report()
    tb.final_check()
