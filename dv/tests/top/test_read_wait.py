# =============================================================================
# test_read_wait.py : inbound reads held while posted writes pass them
# =============================================================================

import cocotb

from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_closure import clear_counters
from test_tl_env import TlTb, hold, pattern
from test_tl_inbound import REQUESTER, ReadCapture

STAMP_RANGE = 4096
TARGET_BASE = 0x20_0000
FILLER_BASE = 0x40_0000
DROPPED_BASE = 0x4000_0000
READ_BYTES = 64


class PostedLog:
    """Posted writes in the order the partner sends them, and the reads among them.

    The memory image is the model's: each read expects the bytes left by
    every write sent before it, and the write bursts that precede it are
    the fence the AXI master must keep.
    """

    def __init__(self, tb, firewall):
        self.tb = tb
        self.firewall = firewall
        self.image = {}
        self.posted = 0
        self.dropped = 0
        self.bursts = 0
        self.reads = []
        self.read_fence = {}
        inbound = tb.scoreboard.inbound
        deliver = inbound.link_delivered

        def delivered(raw):
            if regmap.inbound_write_outcome(tb.cfg, firewall, raw) != "unsupported":
                deliver(raw)
        inbound.link_delivered = delivered

    def write(self, address, data):
        raw = tlpmod.mem_write(address, data, requester_id=REQUESTER)
        self.tb.partner.send_tlp(raw)
        self.posted += 1
        if regmap.inbound_write_outcome(self.tb.cfg, self.firewall, raw) == "unsupported":
            self.dropped += 1
            return
        for offset, value in enumerate(data):
            self.image[address + offset] = value
        self.bursts += tl.write_bursts(address, len(data))

    def read(self, capture, address, length):
        expected = bytes(self.image[address + k] for k in range(length))
        self.read_fence[address] = self.bursts
        tag = capture.send(address, length)
        self.reads.append((tag, address, expected, self.posted))
        return tag


async def read_wait(dut, seed, dropped_every=0):
    tb = TlTb(dut, seed=seed, budget=400_000, axi_backpressure=False)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    firewall = regmap.Firewall()
    if dropped_every:
        await tb.set_firewall(0, 0, 0x00FF_FFFF, 0x7)
        firewall.program(0, 0, 0x00FF_FFFF, 0x7)
        await clear_counters(tb)
    capture = ReadCapture(tb)
    log = PostedLog(tb, firewall)
    tb.read_bursts_before = lambda address: log.read_fence.get(address, 0)
    tb.ram.read_if.ar_channel.set_pause_generator(hold())

    # A read follows each target write, and 1,300 small writes pass it. The
    # reads' stamps lie about a third of the stamp range apart, so a compare
    # of 12-bit stamps leaves at least one of them waiting after the release.
    group = 1300
    for n in range(5):
        target = TARGET_BASE + 0x1000 * n
        log.write(target, pattern(n + 40, READ_BYTES))
        log.read(capture, target, READ_BYTES)
        for k in range(group):
            index = n * group + k
            base = DROPPED_BASE if dropped_every and index % dropped_every == 0 else FILLER_BASE
            log.write(base + 0x40 * index, pattern(k, 4))
        await tb.cycles(200)
    passing = log.posted - log.reads[0][3]
    assert passing > STAMP_RANGE and passing >= 5000, f"only {passing} writes pass the first read"

    await tb.wait_for(lambda: not partner.tl_queue, 200_000, "the partner's writes and reads sent")
    await tb.wait_for(lambda: len(tb.m_b) >= log.bursts, 200_000,
                      f"B responses of all {log.bursts} write bursts with AR held")
    assert not tb.m_ar, f"AR handshake at cycle {tb.m_ar[0][0]} while ARREADY was held low"
    retired_at = tb.cycle
    tb.log.info("%d posted writes, %d dropped, %d bursts retired behind the held AR by cycle %d",
                log.posted, log.dropped, log.bursts, retired_at)

    tb.ram.read_if.ar_channel.set_pause_generator(None)
    tb.ram.read_if.ar_channel.pause = False
    for tag, address, _, _ in log.reads:
        await tb.wait_for(lambda: capture.done(tag), 20_000,
                          f"completions of the read of {address:#x} after the AR release "
                          f"at cycle {retired_at}")
    for tag, address, expected, _ in log.reads:
        request = capture.requests[tag]
        try:
            tl.check_completions(tb.cfg, request, capture.by_tag.get(tag, []),
                                 lambda start, count, base=address, data=expected:
                                 data[start - base:start - base + count])
        except tl.RuleError as exc:
            tb.scoreboard.error(str(exc))
        tb.scoreboard.checks += 1
    assert len(tb.m_ar) >= len(log.reads), f"{len(tb.m_ar)} AR bursts for {len(log.reads)} reads"
    if dropped_every:
        count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * tl.ERR_UR)
        assert count == log.dropped, f"UR counted {count} for {log.dropped} writes outside the firewall"
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def read_wait_5000_writes(dut):
    """AR held while 6,505 posted writes pass five waiting reads and retire, then released."""
    await read_wait(dut, 3501)


@cocotb.test()
async def read_wait_dropped_writes(dut):
    """The same with every third passing write outside the firewall, so it retires by its drop."""
    await read_wait(dut, 3502, dropped_every=3)
