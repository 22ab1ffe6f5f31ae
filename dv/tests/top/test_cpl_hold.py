# =============================================================================
# test_cpl_hold.py : completions held in the receive buffers behind R
# =============================================================================

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_env import TlTb, pattern
from test_tl_inbound import REQUESTER
from test_tl_review import answer

STAMP_RANGE = 4096
TARGET_BASE = 0x20_0000
FILLER_BASE = 0x40_0000
READ_BYTES = 128
HEAD_READS = 2
WAIT_READS = 5
GROUP = 1300
LATER_LIMIT = 1000
LATER_HELD = 160
LATER_BEHIND = (20, 80, 140)
RELEASE_BOUND = 2000

VC0_MAP = 0x0F
VC1_MAP = 0xF0
VC1_TC = 5
VC1_STAMP_AGE = 1280
VC1_WAIT_READS = 2
VC1_GROUP = 1400


class HeldReads:
    """Fabric reads with R held, each answered when the test says so.

    The partner keeps its memory reads. The order model takes the write
    bursts that the partner sends ahead of each completion from the link,
    and every one of them must have its B before the first cycle in which
    the read's R data is offered on the AXI slave.
    """

    def __init__(self, tb):
        self.tb = tb
        self.heads = {}
        self.by_tag = {}
        self.done = {}
        self.offered = {}
        self.order = tl.InboundCplOrder()
        self.posted = 0
        self.stamp = {}
        self._bursts = {}

        def take(raw, head):
            if head.is_mem and not head.has_data:
                self.heads[head.address] = head
                self.by_tag[head.tag] = head.address
                return True
            return False
        tb.request_filter = take
        tb.partner.on_tlp_sent = self._sent
        cocotb.start_soon(self._watch_r())

    @property
    def bursts(self):
        return self.order.bursts

    def fence(self, address):
        return self.order.fence[address]

    def _sent(self, raw):
        head = tlpmod.decode(raw)
        if head.is_mem and head.has_data:
            enabled = tlpmod.enabled_bytes(head)
            first, last = enabled[0][0], enabled[-1][0]
            self.order.write_received(first, last - first + 1)
            self.posted += 1
        elif head.is_cpl and head.tag in self.by_tag:
            self.order.cpl_received(self.by_tag[head.tag], head.attr)
            self.stamp.setdefault(self.by_tag[head.tag], self.posted)

    async def _watch_r(self):
        # Reads of one ID return in AR order, so the oldest open burst of
        # an ID owns its R beats.
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                read_id = int(dut.s_axi_arid.value)
                self._bursts.setdefault(read_id, []).append(int(dut.s_axi_araddr.value))
            if not int(dut.s_axi_rvalid.value):
                continue
            read_id = int(dut.s_axi_rid.value)
            open_bursts = self._bursts.get(read_id)
            if not open_bursts:
                self.tb.scoreboard.error(f"cycle {self.tb.cycle}: R beat of ID {read_id} with no open read")
                continue
            address = open_bursts[0]
            if address not in self.offered:
                self.offered[address] = self.tb.cycle
                self.order.r_data(self.tb.cycle, address, self.tb.m_b)
            if int(dut.s_axi_rready.value) and int(dut.s_axi_rlast.value):
                open_bursts.pop(0)

    def read(self, address, tc=0):
        async def run():
            result = await self.tb.axi.read(address, READ_BYTES, user=tc)
            self.done[address] = (self.tb.cycle, result)
        return cocotb.start_soon(run())

    def write(self, address, data, tc=0):
        self.tb.partner.send_tlp(tlpmod.mem_write(address, data, requester_id=REQUESTER, tc=tc))

    def answer(self, address):
        answer(self.tb, self.heads[address], chunk=READ_BYTES)

    def check(self, address):
        tb = self.tb
        cycle, result = self.done[address]
        if result.resp != tl.AXI_OKAY or result.data != tb.endpoint_bytes(address, READ_BYTES):
            tb.scoreboard.error(f"read {address:#x}: response {result.resp} or data differs")
        if address not in self.offered:
            tb.scoreboard.error(f"read {address:#x} returned with no R beat seen")
        tb.scoreboard.checks += 1

    def final(self, reads):
        tb = self.tb
        tb.scoreboard.errors.extend(self.order.errors)
        if self.order.checked != len(reads):
            tb.scoreboard.error(f"R data order checked for {self.order.checked} of {len(reads)} reads")


async def hold_intake(tb):
    """Hold the completion queue's handshake with the tracker low.

    Both nets are forced, so that the receive buffers see ready low and the
    tracker sees valid low, and neither side can count a transfer that the
    other does not. The queue must be empty here, so that no valid is
    withdrawn, and the nets are read back because the simulator ignores a
    force on a net it was not built to force.
    """
    dut = tb.dut
    assert int(dut.u_rx_buf.cq_count.value) == 0, "completions queued at the start of the hold"
    await RisingEdge(dut.clk_i)

    # A force or release takes effect at once, so it is applied between
    # edges. At a rising edge the registers would see the new value while
    # the assertions sample the old one.
    await FallingEdge(dut.clk_i)
    dut.cq_valid.value = Force(0)
    dut.cq_ready.value = Force(0)
    await RisingEdge(dut.clk_i)
    assert int(dut.cq_valid.value) == 0 and int(dut.cq_ready.value) == 0, \
        "the completion queue handshake is not held"


async def release_intake(tb):
    dut = tb.dut
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.cq_valid.value = Release()
    dut.cq_ready.value = Release()


async def held_start(dut, seed, budget):
    """Link up with the completion timeout off, the error counts and a read log."""
    tb = TlTb(dut, seed=seed, budget=budget, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(seed & 0xFF)
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 0)
    return tb, await tb.error_counts(), HeldReads(tb)


async def held_finish(tb, log, reads, tasks, errors_before):
    """Every read against the model, the inbound writes, and no error under the hold."""
    for address in reads:
        log.check(address)
    for task in tasks:
        await task
    await tb.wait_for(tb.inbound_done, 50_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.check_exactly_one_outcome()
    await tb.quiesce()

    # The hold raises no error, the completion timeout included
    errors_after = await tb.error_counts()
    for error, (before, after) in enumerate(zip(errors_before, errors_after)):
        if after != before:
            tb.scoreboard.error(f"error {error} counted {after - before} times under the hold")
    log.final(reads)
    tb.final_check()


async def cpl_hold(dut, seed, stop_writes):
    tb, errors_before, log = await held_start(dut, seed, 600_000)
    tb.axi.read_if.r_channel.pause = True

    head_reads = [EP_BAR32 + 0x1000 * n for n in range(HEAD_READS)]
    wait_reads = [EP_BAR32 + 0x1_0000 + 0x1000 * n for n in range(WAIT_READS)]
    last_read = EP_BAR32 + 0x2_0000
    reads = head_reads + wait_reads + [last_read]
    tasks = [log.read(address) for address in reads]
    await tb.wait_for(lambda: len(log.heads) >= len(reads), 20_000, "every read at the partner")
    for address in head_reads:
        log.answer(address)
    await tb.wait_for(lambda: not tb.partner.tl_queue, 20_000, "the head reads' completions sent")
    await tb.cycles(200)
    await hold_intake(tb)

    # A write and a completion, then 1,300 small writes, five times. The
    # completions' stamps lie about a third of the stamp range apart, so with
    # 12-bit stamps at least one of them reads as waiting at the release.
    for n, address in enumerate(wait_reads):
        log.write(TARGET_BASE + 0x1000 * n, pattern(n + 40, 64))
        log.answer(address)
        for k in range(GROUP):
            log.write(FILLER_BASE + 0x40 * (n * GROUP + k), pattern(k, 4))
        await tb.cycles(200)
    await tb.wait_for(lambda: not tb.partner.tl_queue, 200_000, "the partner's writes sent")
    await tb.wait_for(lambda: len(tb.m_b) >= log.bursts, 200_000,
                      f"B responses of all {log.bursts} write bursts with R held")
    passing = log.bursts - log.fence(wait_reads[0])
    assert passing > STAMP_RANGE and passing >= 5000, f"only {passing} writes pass the first completion"
    held = int(dut.u_rx_buf.cq_count.value)
    assert held >= WAIT_READS, f"{held} completions in the completion queue at the end of the writes"
    assert int(dut.cq_valid.value) == 0, "the tracker sees a completion during the hold"
    assert not log.done, f"reads {sorted(hex(a) for a in log.done)} returned while R was held"

    # The last read's completion follows a write whose B is held
    tb.hold_b(True)
    log.write(TARGET_BASE + 0x8000, pattern(77, 64))
    log.answer(last_read)
    await tb.wait_for(lambda: not tb.partner.tl_queue, 20_000, "the last write and completion sent")
    await tb.wait_for(lambda: int(dut.u_rx_buf.cq_count.value) >= WAIT_READS + 1, 20_000,
                      "the last completion in the completion queue")

    await release_intake(tb)
    released = tb.cycle
    later = len(tb.m_b)
    tb.axi.read_if.r_channel.pause = False
    if not stop_writes:
        # Posted writes received after the completions keep arriving
        for k in range(3 * LATER_LIMIT):
            log.write(FILLER_BASE + 0x20_0000 + 0x40 * k, pattern(k + 9, 4))
        tb.hold_b(False)
    for address in head_reads + wait_reads:
        await tb.wait_for(lambda: address in log.done, 30_000,
                          f"the read of {address:#x} after the R release at cycle {released}")
        if not stop_writes:
            after = sum(1 for b in tb.m_b[later:] if b <= log.done[address][0])
            assert after < LATER_LIMIT, \
                f"the read of {address:#x} waited for {after} posted writes received after it"
    if stop_writes:
        await tb.cycles(2000)
        assert last_read not in log.done, "the read behind the held B returned before its B"
        tb.hold_b(False)
    await tb.wait_for(lambda: last_read in log.done, 30_000, "the read behind the held B")
    await held_finish(tb, log, reads, tasks, errors_before)


async def cpl_later_held(dut, seed):
    tb, errors_before, log = await held_start(dut, seed, 400_000)

    # The memory model queues two B responses and then takes no more writes,
    # which would stop the later writes at the posted queue. Its B queue is
    # deepened so that the master can reach its 128 outstanding writes.
    tb.ram.write_if.b_channel.queue_occupancy_limit = LATER_HELD

    wait_reads = [EP_BAR32 + 0x1_0000 + 0x1000 * n for n in range(len(LATER_BEHIND))]
    behind_read = EP_BAR32 + 0x2_0000
    reads = wait_reads + [behind_read]
    tasks = [log.read(address) for address in reads]
    await tb.wait_for(lambda: len(log.heads) >= len(reads), 20_000, "every read at the partner")
    await tb.cycles(200)
    await hold_intake(tb)

    # Retired writes behind each completion, so that with the later writes
    # each is passed by just over a stamp range. Its own stamp then reads
    # LATER_BEHIND writes ahead of the retired count at the release.
    passed = [STAMP_RANGE - behind for behind in LATER_BEHIND]
    groups = [a - b - 1 for a, b in zip(passed, passed[1:])] + [passed[-1]]
    filler = 0
    for n, (address, group) in enumerate(zip(wait_reads, groups)):
        log.write(TARGET_BASE + 0x1000 * n, pattern(n + 40, 64))
        log.answer(address)
        for _ in range(group):
            log.write(FILLER_BASE + 0x40 * filler, pattern(filler, 4))
            filler += 1
    await tb.wait_for(lambda: not tb.partner.tl_queue, 200_000, "the partner's writes sent")
    await tb.wait_for(lambda: len(tb.m_b) >= log.bursts, 200_000,
                      f"B responses of all {log.bursts} write bursts before the later writes")
    retired = len(tb.m_b)
    for address, behind in zip(wait_reads, LATER_BEHIND):
        assert log.posted - log.stamp[address] == STAMP_RANGE - behind, \
            f"read {address:#x}: {log.posted - log.stamp[address]} writes after its completion"

    # Later writes, all held at B. The first is followed by one more
    # completion, which must wait for that write's B.
    tb.hold_b(True)
    log.write(TARGET_BASE + 0x8000, pattern(77, 64))
    log.answer(behind_read)
    for _ in range(LATER_HELD - 1):
        log.write(FILLER_BASE + 0x40 * filler, pattern(filler, 4))
        filler += 1
    await tb.wait_for(lambda: not tb.partner.tl_queue, 20_000, "the later writes sent with B held")
    await tb.cycles(500)
    held = int(dut.u_rx_buf.cq_count.value)
    assert held == len(reads), f"{held} completions in the completion queue at the release"
    assert int(dut.cq_valid.value) == 0, "the tracker sees a completion during the hold"
    assert not log.done, f"reads {sorted(hex(a) for a in log.done)} returned during the hold"
    for address in wait_reads:
        assert log.posted - log.stamp[address] > STAMP_RANGE, \
            f"read {address:#x} passed by only {log.posted - log.stamp[address]} writes"

    await release_intake(tb)
    released = tb.cycle
    await tb.cycles(RELEASE_BOUND)
    missing = [f"{address:#x}" for address in wait_reads if address not in log.done]
    assert not missing, \
        f"reads {missing} not returned within {RELEASE_BOUND} cycles of the release at cycle " \
        f"{released}, with the B of {LATER_HELD} later writes held"
    returned = [log.done[address][0] - released for address in wait_reads]
    tb.log.info(f"reads returned {returned} cycles after the release at cycle {released}, "
                f"{len(tb.m_aw) - retired} later writes issued on AW with B held")
    assert len(tb.m_b) == retired, f"{len(tb.m_b) - retired} B responses given while held"
    assert behind_read not in log.done, "the read behind the held B returned before its B"

    tb.hold_b(False)
    await tb.wait_for(lambda: behind_read in log.done, 30_000, "the read behind the held B")
    await held_finish(tb, log, reads, tasks, errors_before)


async def cpl_hold_vc1(dut, seed):
    tb, errors_before, log = await held_start(dut, seed, 400_000)
    await tb.bring_up_vc1(VC0_MAP, VC1_MAP)
    tb.axi.read_if.r_channel.pause = True

    wait_reads = [EP_BAR32 + 0x1_0000 + 0x1000 * n for n in range(VC1_WAIT_READS)]
    last_read = EP_BAR32 + 0x2_0000
    reads = wait_reads + [last_read]
    tasks = [log.read(address, tc=VC1_TC) for address in reads]
    await tb.wait_for(lambda: len(log.heads) >= len(reads), 20_000, "every VC1 read at the partner")
    assert all(head.tc == VC1_TC for head in log.heads.values()), "a read left on another TC"
    await tb.cycles(200)
    await hold_intake(tb)

    # A VC1 write and a VC1 completion, then more VC1 writes than the VC1
    # ageing bound, twice
    vc1_before = tb.partner.stats["tx_vc1_tlp"]
    for n, address in enumerate(wait_reads):
        log.write(TARGET_BASE + 0x1000 * n, pattern(n + 40, 64), tc=VC1_TC)
        log.answer(address)
        for k in range(VC1_GROUP):
            log.write(FILLER_BASE + 0x40 * (n * VC1_GROUP + k), pattern(k, 4), tc=VC1_TC)
        await tb.cycles(200)
    await tb.wait_for(lambda: not tb.partner.vc1.queue, 200_000, "the partner's VC1 writes sent")
    await tb.wait_for(lambda: len(tb.m_b) >= log.bursts, 200_000,
                      f"B responses of all {log.bursts} VC1 write bursts with R held")
    sent = tb.partner.stats["tx_vc1_tlp"] - vc1_before
    assert sent >= VC1_WAIT_READS * (VC1_GROUP + 2), f"only {sent} TLPs sent on VC1"
    passing = log.bursts - log.fence(wait_reads[0])
    assert passing > VC1_STAMP_AGE, f"only {passing} VC1 writes pass the first completion"
    held = int(dut.u_rx_buf.cq_count.value)
    assert held >= VC1_WAIT_READS, f"{held} completions in the completion queue at the end of the writes"
    assert int(dut.cq_valid.value) == 0, "the tracker sees a completion during the hold"
    assert not log.done, f"reads {sorted(hex(a) for a in log.done)} returned while R was held"

    # The last read's completion follows a VC1 write whose B is held
    tb.hold_b(True)
    log.write(TARGET_BASE + 0x8000, pattern(77, 64), tc=VC1_TC)
    log.answer(last_read)
    await tb.wait_for(lambda: not tb.partner.vc1.queue, 20_000, "the last write and completion sent")
    await tb.wait_for(lambda: int(dut.u_rx_buf.cq_count.value) >= VC1_WAIT_READS + 1, 20_000,
                      "the last completion in the completion queue")

    await release_intake(tb)
    released = tb.cycle
    tb.axi.read_if.r_channel.pause = False
    for address in wait_reads:
        await tb.wait_for(lambda: address in log.done, 30_000,
                          f"the VC1 read of {address:#x} after the R release at cycle {released}")
    await tb.cycles(2000)
    assert last_read not in log.done, "the VC1 read behind the held B returned before its B"
    tb.hold_b(False)
    await tb.wait_for(lambda: last_read in log.done, 30_000, "the VC1 read behind the held B")
    await held_finish(tb, log, reads, tasks, errors_before)


@cocotb.test()
async def cpl_held_writes_continue(dut):
    """R held while 6,505 posted writes pass five waiting completions and retire, then released."""
    await cpl_hold(dut, 3601, stop_writes=False)


@cocotb.test()
async def cpl_held_writes_stop(dut):
    """The same with the posted writes stopped before the release, and one read behind a held B."""
    await cpl_hold(dut, 3602, stop_writes=True)


@cocotb.test()
async def cpl_held_later_writes_held(dut):
    """Completions passed by just over a stamp range, released with the B of 160 later writes held."""
    await cpl_later_held(dut, 3603)


@cocotb.test()
async def cpl_held_vc1(dut):
    """VC1 completions held while 2,800 VC1 posted writes pass them and retire, then released."""
    await cpl_hold_vc1(dut, 3604)
