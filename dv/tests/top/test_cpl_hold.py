# =============================================================================
# test_cpl_hold.py : completions held in the receive buffers behind R
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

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
CHUNKS = 1024
LATER_LIMIT = 1000


class HeldReads:
    """Fabric reads with R held, each answered when the test says so.

    The partner keeps its memory reads. Each answered read records the inbound write bursts sent ahead of its
    completion, which must all have their B before the read's last R beat.
    """

    def __init__(self, tb):
        self.tb = tb
        self.heads = {}
        self.fence = {}
        self.done = {}
        self.bursts = 0

        def take(raw, head):
            if head.is_mem and not head.has_data:
                self.heads[head.address] = head
                return True
            return False
        tb.request_filter = take

    def read(self, address):
        async def run():
            result = await self.tb.axi.read(address, READ_BYTES)
            self.done[address] = (self.tb.cycle, result)
        return cocotb.start_soon(run())

    def write(self, address, data):
        self.tb.partner.send_tlp(tlpmod.mem_write(address, data, requester_id=REQUESTER))
        self.bursts += tl.write_bursts(address, len(data))

    def answer(self, address):
        self.fence[address] = self.bursts
        answer(self.tb, self.heads[address], chunk=READ_BYTES)

    def check(self, address):
        tb = self.tb
        cycle, result = self.done[address]
        if result.resp != tl.AXI_OKAY or result.data != tb.endpoint_bytes(address, READ_BYTES):
            tb.scoreboard.error(f"read {address:#x}: response {result.resp} or data differs")
        retired = sum(1 for b in tb.m_b if b <= cycle)
        if retired < self.fence[address]:
            tb.scoreboard.error(f"read {address:#x} returned at cycle {cycle} after {retired} B "
                                f"responses, {self.fence[address]} earlier write bursts owed")
        tb.scoreboard.checks += 1


def hold_intake(tb):
    """Stop the tracker taking completions, as a full chunk ring does.

    The ring's reservation of read data space at issue keeps its chunks
    below 768, so the ports cannot fill its 1,024 slots. The write slot is
    set 1,022 ahead instead, which reads as full while no completion is
    taken, and set back at the release.
    """
    ring = tb.dut.u_ob_tracker.u_ring
    slot = int(ring.wr_slot_q.value)
    ring.wr_slot_q.value = (slot + CHUNKS - 2) % (2 * CHUNKS)
    return slot


def release_intake(tb, slot):
    tb.dut.u_ob_tracker.u_ring.wr_slot_q.value = slot


async def cpl_hold(dut, seed, stop_writes):
    tb = TlTb(dut, seed=seed, budget=600_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(seed & 0xFF)
    log = HeldReads(tb)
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
    await RisingEdge(dut.clk_i)
    slot = hold_intake(tb)
    await RisingEdge(dut.clk_i)
    assert int(dut.u_ob_tracker.chunk_full.value) == 1, "the chunk ring does not read as full"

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
    passing = log.bursts - log.fence[wait_reads[0]]
    assert passing > STAMP_RANGE and passing >= 5000, f"only {passing} writes pass the first completion"
    held = int(dut.u_rx_buf.cq_count.value)
    assert held >= WAIT_READS, f"{held} completions in the completion queue at the end of the writes"
    assert not log.done, f"reads {sorted(hex(a) for a in log.done)} returned while R was held"

    # The last read's completion follows a write whose B is held
    tb.hold_b(True)
    log.write(TARGET_BASE + 0x8000, pattern(77, 64))
    log.answer(last_read)
    await tb.wait_for(lambda: not tb.partner.tl_queue, 20_000, "the last write and completion sent")
    await tb.wait_for(lambda: int(dut.u_rx_buf.cq_count.value) >= WAIT_READS + 1, 20_000,
                      "the last completion in the completion queue")

    released = tb.cycle
    later = len(tb.m_b)
    release_intake(tb, slot)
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
    for address in reads:
        log.check(address)
    for task in tasks:
        await task
    await tb.wait_for(tb.inbound_done, 50_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def cpl_held_writes_continue(dut):
    """R held while 6,505 posted writes pass five waiting completions and retire, then released."""
    await cpl_hold(dut, 3601, stop_writes=False)


@cocotb.test()
async def cpl_held_writes_stop(dut):
    """The same with the posted writes stopped before the release, and one read behind a held B."""
    await cpl_hold(dut, 3602, stop_writes=True)
