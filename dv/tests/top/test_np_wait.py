# =============================================================================
# test_np_wait.py : held reads and completions while writes pass them
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.partner import DEFAULT_CREDITS, FC_CPL, FC_NP
from frp_env.tb import EP_BAR32
from frp_model import transaction as tl
from frp_model import tlp as tlpmod
from test_tl_env import TlTb, pattern
from test_tl_inbound import REQUESTER, ReadCapture
from test_tl_review2 import gate_credits

STAMP_RANGE = 4096
READS = 4
WRITES = 2600
WRITE_BYTES = 64
READ_BASE = EP_BAR32 + 0x1_0000
WRITE_BASE = EP_BAR32 + 0x4_0000
CPL_CREDITS = (2, 32)
CPL_READS = 8
CPL_READ_BYTES = 64
CPL_READ_BASE = 0x8_0000
CPL_READ_STEP = 0x400
SPREAD_READS = 5
SPREAD_STEP = 400
LATER_WRITES = 200


async def np_wait(dut, seed, more_writes):
    credits = dict(DEFAULT_CREDITS)
    credits[FC_NP] = (2, 2)
    tb = TlTb(dut, seed=seed, budget=400_000, slave_backpressure=False, credits=credits)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(seed & 0xFF)
    state = gate_credits(tb.partner, FC_NP)

    # The reads use up the partner's non-posted credits, and the last ones
    # wait at the head of the transmit queue while the writes are sent.
    reads = [READ_BASE + 0x1000 * n for n in range(READS)]
    read_tasks = [cocotb.start_soon(tb.axi.read(address, 64)) for address in reads]
    await tb.cycles(500)
    sent = len(tb.partner_log)

    async def write(n):
        address = WRITE_BASE + WRITE_BYTES * n
        data = pattern(n, WRITE_BYTES)
        tb.scoreboard.axi_slave_write(address, data)
        result = await tb.axi.write(address, data)
        assert result.resp == tl.AXI_OKAY, f"write {address:#x}: response {result.resp}"

    writes = [cocotb.start_soon(write(n)) for n in range(WRITES)]
    for task in writes:
        await task
    await tb.wait_for(lambda: len(tb.partner_log) >= sent + WRITES, 50_000,
                      "the writes at the partner")
    assert WRITES > STAMP_RANGE // 2, "too few writes pass the waiting reads"
    returned = [a for a, task in zip(reads, read_tasks) if task.done()]
    assert len(returned) < READS, "no read waited for non-posted credits"

    state["withhold"] = False
    if more_writes:
        later = [cocotb.start_soon(write(WRITES + n)) for n in range(200)]
    for address, task in zip(reads, read_tasks):
        await tb.wait_for(task.done, 20_000, f"the read of {address:#x} after the credits return")
        result = task.result()
        assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(address, 64), \
            f"read {address:#x}: response {result.resp} or data differs"
    if more_writes:
        for task in later:
            await task
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def np_held_writes_stop(dut):
    """Reads held by withheld NP credits while 2,600 writes are sent, then credits return."""
    await np_wait(dut, 3701, more_writes=False)


@cocotb.test()
async def np_held_writes_continue(dut):
    """The same with writes still being sent after the credits return."""
    await np_wait(dut, 3702, more_writes=True)


# =============================================================================
# Completions held for credits
# =============================================================================

class PostedCount:
    """Memory writes at the partner from an index of its log on."""

    def __init__(self, tb):
        self.tb = tb
        self.seen = len(tb.partner_log)
        self.count = 0

    def __call__(self):
        log = self.tb.partner_log
        for _, raw in log[self.seen:]:
            head = tlpmod.decode(raw)
            self.count += head.is_mem and head.has_data
        self.seen = len(log)
        return self.count


class MasterReads:
    """First R beat of each read on the AXI master, for the completion order model."""

    def __init__(self, tb, order):
        self.tb = tb
        self.order = order
        self.open = []
        self.first = True
        cocotb.start_soon(self._watch())

    async def _watch(self):
        # Reads on the AXI master use one ID, so R beats follow AR order
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.open.append(int(dut.m_axi_araddr.value))
            if not (int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)):
                continue
            if not self.open:
                self.tb.scoreboard.error(f"cycle {self.tb.cycle}: R beat on the AXI master with no open read")
                continue
            if self.first:
                self.order.read_data(self.open[0], self.tb.cycle)
            self.first = bool(int(dut.m_axi_rlast.value))
            if self.first:
                self.open.pop(0)


def check_cpl_order(tb, capture, order, expected):
    """Completions on the link against the posted writes queued before them."""
    link = []
    for _, raw in tb.partner_log:
        head = tlpmod.decode(raw)
        if head.is_mem and head.has_data:
            link.append((head.address - tb.cfg.mem_offset, head))
        elif head.is_cpl and head.requester_id == REQUESTER:
            link.append((None, head))
    for error in order.check_link(link, lambda head: capture.requests[head.tag].address):
        tb.scoreboard.error(error)
    if order.checked != expected:
        tb.scoreboard.error(f"order checked for {order.checked} of {expected} completions on the link")
    if not order.required:
        tb.scoreboard.error("no completion had a posted write queued before it")
    tb.log.info("%d completions on the link after %d posted writes queued before them",
                order.checked, order.required)
    tb.scoreboard.checks += 1


async def cpl_wait_wrap(dut, seed, more_writes, cpl_credits=CPL_CREDITS, read_bytes=CPL_READ_BYTES):
    credits = dict(DEFAULT_CREDITS)
    credits[FC_CPL] = cpl_credits
    tb = TlTb(dut, seed=seed, budget=400_000, slave_backpressure=False, credits=credits)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(seed & 0xFF)
    tb.ram.write(CPL_READ_BASE, pattern(seed, (CPL_READS + SPREAD_READS) * CPL_READ_STEP))
    state = gate_credits(tb.partner, FC_CPL)
    capture = ReadCapture(tb)
    order = tl.OutboundCplOrder()
    MasterReads(tb, order)

    # The credits are advertised once and never returned, so the
    # completions of the later reads wait in the transmit queue.
    addresses = [CPL_READ_BASE + CPL_READ_STEP * n for n in range(CPL_READS)]
    tags = [capture.send(address, read_bytes) for address in addresses]
    await tb.wait_for(lambda: len(tb.m_ar) >= CPL_READS, 20_000, "the AXI master reads")
    await tb.cycles(1000)
    held = [tag for tag in tags if not capture.done(tag)]
    assert held, "no completion waited for completion credits"
    posted = PostedCount(tb)

    async def write(n):
        address = WRITE_BASE + WRITE_BYTES * n
        data = pattern(n, WRITE_BYTES)
        tb.scoreboard.axi_slave_write(address, data)
        result = await tb.axi.write(address, data)
        assert result.resp == tl.AXI_OKAY, f"write {address:#x}: response {result.resp}"
        order.write_queued(address, tb.cycle)

    # More reads join the queue among the writes, so that the held
    # completions carry stamps from the whole run of writes.
    async def spread():
        for k in range(SPREAD_READS):
            await tb.wait_for(lambda: posted() >= SPREAD_STEP * (k + 1), 50_000,
                              f"{SPREAD_STEP * (k + 1)} writes at the partner")
            address = CPL_READ_BASE + CPL_READ_STEP * (CPL_READS + k)
            addresses.append(address)
            tags.append(capture.send(address, read_bytes))

    spreading = cocotb.start_soon(spread())
    writes = [cocotb.start_soon(write(n)) for n in range(WRITES)]
    for task in writes:
        await task
    await spreading
    await tb.wait_for(lambda: posted() >= WRITES, 50_000, "the writes at the partner")
    passed = posted()
    await tb.cycles(500)
    still_held = [tag for tag in tags if not capture.done(tag)]
    assert len(still_held) >= len(held) + SPREAD_READS, \
        f"{len(tags) - len(still_held)} of {len(tags)} completions sent with the credits withheld"
    assert passed > STAMP_RANGE // 2, f"only {passed} writes pass the waiting completions"
    tb.log.info("%d posted writes passed %d waiting completions by cycle %d",
                passed, len(still_held), tb.cycle)

    state["withhold"] = False
    released = tb.cycle
    later = []
    if more_writes:
        later = [cocotb.start_soon(write(WRITES + n)) for n in range(LATER_WRITES)]
    for address, tag in zip(addresses, tags):
        await tb.wait_for(lambda: capture.done(tag), 20_000,
                          f"the completion of the read of {address:#x} after the credits return")
    tb.log.info("held completions sent %d cycles after the credits returned", tb.cycle - released)
    for task in later:
        await task

    # Late duplicates show up in the compare against the memory after quiesce.
    await tb.quiesce()
    unknown = sorted(set(capture.by_tag) - set(tags))
    if unknown:
        tb.scoreboard.error(f"completions with tags {unknown} that no read used")
    for address, tag in zip(addresses, tags):
        try:
            capture.check(tag)
        except tl.RuleError as error:
            tb.scoreboard.error(f"read {address:#x}: {error}")
        tb.scoreboard.checks += 1
    completions = sum(len(capture.by_tag.get(tag, [])) for tag in tags)
    check_cpl_order(tb, capture, order, completions)
    tb.check_exactly_one_outcome()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


@cocotb.test()
async def cpl_wait_posted_wrap(dut):
    """Completions held by withheld completion credits while 2,600 writes pass, writes go on at the return."""
    await cpl_wait_wrap(dut, 3703, more_writes=True)


@cocotb.test()
async def cpl_wait_posted_wrap_stop(dut):
    """The same with the writes stopped before the credits return."""
    await cpl_wait_wrap(dut, 3704, more_writes=False)


@cocotb.test()
async def cpl_wait_posted_wrap_data(dut):
    """Reads of 512 bytes, so completion data credits hold the completions rather than headers."""
    await cpl_wait_wrap(dut, 3705, more_writes=True, cpl_credits=(8, 32), read_bytes=512)
