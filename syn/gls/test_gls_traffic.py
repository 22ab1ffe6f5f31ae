# =============================================================================
# test_gls_traffic.py : netlist traffic both ways against the model
# =============================================================================

import cocotb

from frp_env.tb import EP_BAR32, FrpTb
from frp_model import outbound, tlp as tlpmod
from frp_model import transaction as tl

AXI_OKAY = 0
REQUESTER = 0x0100
TAG = 0x21
OUTBOUND_ADDRESS = EP_BAR32 + 0x2380
INBOUND_ADDRESS = 0x0004_1200
SIZE = 256
STEP_LIMIT = 20_000


def pattern(seed, size):
    return bytes((seed * 37 + k * 11 + (k >> 5)) & 0xFF for k in range(size))


class GlsTb(FrpTb):
    """The shared harness, with every TLP at the partner kept and completions taken aside."""

    def __init__(self, dut, **args):
        super().__init__(dut, **args)
        self.received = []
        self.completions = []

    def _partner_tlp(self, raw, seq):
        raw = bytes(raw)
        self.received.append(raw)
        head = tlpmod.decode(raw)
        if head.is_cpl and head.requester_id == REQUESTER:
            self.scoreboard.partner_received(raw)
            self.completions.append(raw)
            return
        super()._partner_tlp(raw, seq)


def completed_bytes(raws):
    total = 0
    for raw in raws:
        head = tlpmod.decode(raw)
        total += 4 * head.dw_length - (head.lower_address & 3)
    return total


@cocotb.test()
async def traffic_one_each_way(dut):
    """Bring-up, then one outbound write and read and one inbound write and read."""
    tb = GlsTb(dut, seed=701, budget=40_000, axi_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.log.info("DL_Up at cycle %d", tb.cycle)

    # Outbound write and read back
    data = pattern(1, SIZE)
    tb.scoreboard.axi_slave_write(OUTBOUND_ADDRESS, data)
    write = await tb.axi.write(OUTBOUND_ADDRESS, data)
    assert write.resp == AXI_OKAY, f"outbound write response {write.resp}"

    first_read = len(tb.received)
    read = await tb.axi.read(OUTBOUND_ADDRESS, SIZE)
    assert read.resp == AXI_OKAY, f"outbound read response {read.resp}"
    want = bytes(tb.scoreboard.mirror[OUTBOUND_ADDRESS + k] for k in range(SIZE))
    assert read.data == want, "outbound read data differs from the model"
    requests = [raw for raw in tb.received[first_read:]
                if tlpmod.decode(raw).is_mem and not tlpmod.decode(raw).has_data]
    assert requests, "no read request reached the partner"
    for raw in requests:
        tl.check_read_tlp(tb.cfg, tlpmod.decode(raw))
    outbound.check_mem_read_tlps(tb.cfg, OUTBOUND_ADDRESS, SIZE, requests)
    tb.log.info("outbound write and read done at cycle %d", tb.cycle)

    # Inbound write, then a read of the same bytes
    sent = pattern(2, SIZE)
    tb.partner.send_tlp(tlpmod.mem_write(INBOUND_ADDRESS, sent))
    await tb.wait_for(tb.inbound_done, STEP_LIMIT, "inbound write on AXI")
    tb.scoreboard.check_inbound_writes()

    written = dict(tb.scoreboard.inbound.expected)
    assert len(written) == SIZE, f"the model expects {len(written)} bytes of the inbound write"

    def memory(address, count):
        return bytes(written[address + k] for k in range(count))

    raw = tl.mem_read(INBOUND_ADDRESS, SIZE, REQUESTER, TAG)
    request = tlpmod.decode(raw)
    tb.partner.send_tlp(raw)
    await tb.wait_for(lambda: completed_bytes(tb.completions) >= SIZE, STEP_LIMIT,
                      "completions of the inbound read")
    tl.check_completions(tb.cfg, request, tb.completions, memory)
    tb.scoreboard.checks += 1
    tb.log.info("inbound write and read done at cycle %d", tb.cycle)

    # Link idle, every TLP acknowledged, then the end checks
    await tb.quiesce(STEP_LIMIT)
    tb.scoreboard.check_outbound_writes()
    assert tb.ep_mem32[OUTBOUND_ADDRESS - EP_BAR32:OUTBOUND_ADDRESS - EP_BAR32 + SIZE] == data
    tb.final_check()
    tb.log.info("traffic checked at cycle %d", tb.cycle)
