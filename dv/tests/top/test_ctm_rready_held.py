# =============================================================================
# test_ctm_rready_held.py : containment while the block holds inbound R
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.lphy import LINK_RATE
from frp_env.tb import EP_BAR32
from frp_model import transaction as tl
from test_regs_ctm import CONTAIN, RegsTb, malformed_write
from test_tl_env import pattern
from test_tl_inbound import ReadCapture

READ_BASE = 0x30_0000
READ_BYTES = 4096
READS = 8
HELD_CYCLES = 3


class RreadyWatch:
    """Counts the cycles in a row in which m_axi_rvalid is high and m_axi_rready low."""

    def __init__(self, tb):
        self.tb = tb
        self.run = 0
        self.longest = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.m_axi_rvalid.value) and not int(dut.m_axi_rready.value):
                self.run += 1
                self.longest = max(self.longest, self.run)
            else:
                self.run = 0


async def rready_held(dut, seed, trigger):
    tb = RegsTb(dut, seed=seed, budget=120_000, axi_backpressure=False, slave_backpressure=False)
    watch = RreadyWatch(tb)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(5)
    capture = ReadCapture(tb)
    for n in range(READS):
        tb.ram.write(READ_BASE + READ_BYTES * n, pattern(n, READ_BYTES))

    # completions cannot leave, so the block must push back on R
    tb.lphy.tx_rate = 0.0
    tags = [capture.send(READ_BASE + READ_BYTES * n, READ_BYTES) for n in range(READS)]
    await tb.wait_for(lambda: watch.run >= HELD_CYCLES, 20_000,
                      f"m_axi_rready low for {HELD_CYCLES} cycles with m_axi_rvalid high")
    held_at = tb.cycle

    if trigger == "link":
        tb.lphy.drop_link(300)
    else:
        tb.partner.send_tlp(malformed_write(0x5_0000))
    await tb.wait_for(lambda: tb.level(CONTAIN), 2000, "contain_o")
    tb.log.info("R held from cycle %d, %s trigger, contain_o at %d, %d inbound ARs",
                held_at - HELD_CYCLES, trigger, tb.cycle, len(tb.m_ar))
    tb.lphy.tx_rate = LINK_RATE
    await tb.wait_for(lambda: not tb.level(CONTAIN), 20_000, "containment end")

    # the held reads are drained and their data never reaches the link
    await tb.wait_for(lambda: tb.dl_up, 40_000, "DL_Up after the restart")
    tb.tags = tl.TagModel(tb.cfg.tag10)
    await tb.bring_up(limit=20_000)
    stray = [tag for tag in tags if tag in capture.by_tag]
    assert not stray, f"completions of discarded reads reached the partner: tags {stray}"
    assert int(dut.m_axi_rready.value) or not int(dut.m_axi_rvalid.value), \
        "R still held after the restart"

    # a write and a read each way on the new link
    address = EP_BAR32 + 0x3000
    data = pattern(21, 512)
    operation = tb.axi_write(address, data)
    await operation.wait()
    write = operation.data
    assert write.resp == tl.AXI_OKAY, f"outbound write after the restart got {write.resp}"
    read = await tb.axi.read(address, len(data))
    assert read.resp == tl.AXI_OKAY and read.data == data, "outbound read after the restart"
    tb.ram.write(READ_BASE, pattern(33, 256))
    tag = capture.send(READ_BASE, 256)
    await tb.wait_for(lambda: capture.done(tag), 10_000, "completions of the inbound read")
    capture.check(tag)
    tb.partner_write(0x7_0000, pattern(34, 256))
    await tb.wait_for(tb.inbound_done, 20_000, "inbound write on AXI")
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def ctm_link_loss_rready_held(dut):
    """LinkUp lost while the block holds an inbound R beat: reads drain, data discarded, link restarts."""
    await rready_held(dut, 781, "link")


@cocotb.test()
async def ctm_malformed_rready_held(dut):
    """A malformed TLP while the block holds an inbound R beat: the same containment outcome."""
    await rready_held(dut, 782, "malformed")
