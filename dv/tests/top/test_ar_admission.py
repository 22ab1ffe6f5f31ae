# =============================================================================
# test_ar_admission.py : outbound read admission at the AR handshake
# =============================================================================

import collections

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import outbound
from frp_model import transaction as tl
from frp_model import vc as vcmod
from frp_model.config import CONTAINMENT_ERRORS_MAX_CYCLES
from test_tl_env import TlTb
from test_tl_review import answer, held_reads

SHORT_READS = 27
SHORT_BYTES = 64
LONG_BYTES = 1024
RING_READS = 64
RING_BYTES = 512


class ArWatch:
    """Every AR handshake at the AXI slave, checked against the admission rule.

    Owed R beats follow the model's admission counts, a beat off for each R
    handshake. Completion buffer granules are held from the AR handshake to
    the first R beat of the read, the earliest its space can be given back.
    """

    def __init__(self, tb):
        self.tb = tb
        self.admission = vcmod.Admission()
        self.granules = 0
        self.accepted = []
        self.violations = []
        self.open = collections.defaultdict(collections.deque)
        cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        dut = tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if tb.in_reset:
                continue
            if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
                self._r_beat(int(dut.s_axi_rid.value), int(dut.s_axi_rlast.value))
            if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                self._ar(int(dut.s_axi_arid.value), int(dut.s_axi_araddr.value),
                         int(dut.s_axi_arlen.value) + 1, int(dut.s_axi_arsize.value))

    def _ar(self, axi_id, address, beats, size):
        tb = self.tb
        granules = outbound.read_granules(address, beats << size, tb.cfg.mrrs)
        owed = sum(self.admission.beats.values())
        if not self.admission.can_admit(vcmod.VC0, beats):
            self.violations.append(f"cycle {tb.cycle}: AR of {beats} beats at {address:#x} taken "
                                   f"with {owed} beats owed, limit {vcmod.OWED_BEATS}")
        if self.granules + granules > outbound.CPL_RING_GRANULES:
            self.violations.append(f"cycle {tb.cycle}: AR at {address:#x} taken needing {granules} "
                                   f"granules with {self.granules} of {outbound.CPL_RING_GRANULES} held")
        self.admission.entries[vcmod.VC0] += 1
        self.admission.beats[vcmod.VC0] += beats
        self.granules += granules
        read = {"cycle": tb.cycle, "address": address, "granules": granules, "first": True, "last": None}
        self.accepted.append(read)
        self.open[axi_id].append(read)

    def _r_beat(self, axi_id, last):
        reads = self.open[axi_id]
        if not reads:
            self.violations.append(f"cycle {self.tb.cycle}: R beat on ID {axi_id} with no read open")
            return
        read = reads[0]
        self.admission.beats[vcmod.VC0] -= 1
        if read["first"]:
            read["first"] = False
            self.granules -= read["granules"]
        if last:
            read["last"] = self.tb.cycle
            self.admission.entries[vcmod.VC0] -= 1
            reads.popleft()

    def taken(self, address):
        return [read for read in self.accepted if read["address"] == address]


# =============================================================================
# Owed R beats
# =============================================================================

@cocotb.test()
async def ar_admission_owed_beats(dut):
    """A read that would take the owed R beats past 448 waits at AR, so containment answers in 512 cycles."""
    tb = TlTb(dut, seed=5301, budget=60_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(31)
    watch = ArWatch(tb)
    held = held_reads(tb)

    # 432 beats owed, then one read of 256 beats
    reads = []
    for n in range(SHORT_READS):
        address = EP_BAR32 + 0x1000 + 512 * n
        reads.append((address, cocotb.start_soon(tb.axi.read(address, SHORT_BYTES, size=2))))
    await tb.wait_for(lambda: len(watch.accepted) >= SHORT_READS, 5000, "the short reads accepted")
    await tb.wait_for(lambda: len(held) >= SHORT_READS, 5000, "the short reads at the partner")
    long_address = EP_BAR32 + 0x8_0000
    reads.append((long_address, cocotb.start_soon(tb.axi.read(long_address, LONG_BYTES, size=2))))
    await tb.cycles(300)

    # LinkUp lost with every completion still held
    tb.lphy.drop_link(2000)
    await tb.wait_for(lambda: tb.lphy.last_fall is not None, 100, "the LinkUp fall")
    fall = tb.lphy.last_fall
    tb.request_filter = None
    for address, task in reads:
        result = await task
        if address == long_address and result.resp == tl.AXI_OKAY:
            assert result.data == tb.endpoint_bytes(address, LONG_BYTES), "the long read's data differs"
        else:
            assert result.resp == tl.AXI_SLVERR, f"read {address:#x} answered {result.resp}"

    taken = [read for read in watch.accepted if read["cycle"] <= fall]
    late = [read for read in taken if read["last"] - fall > CONTAINMENT_ERRORS_MAX_CYCLES]
    tb.log.info("%d reads taken by the LinkUp fall at cycle %d, last answered %d cycles after it",
                len(taken), fall, max(read["last"] for read in taken) - fall)
    assert not watch.violations, "admission: " + "; ".join(watch.violations[:4])
    assert not late, (f"{len(late)} reads taken before the LinkUp fall answered more than "
                      f"{CONTAINMENT_ERRORS_MAX_CYCLES} cycles after it")
    tb.check_exactly_one_outcome()
    await tb.bring_up(limit=60_000)
    tb.final_check()


# =============================================================================
# Completion buffer space
# =============================================================================

@cocotb.test()
async def ar_admission_ring_space(dut):
    """A read whose completion space is not free waits at AR, and is taken and answered once space frees."""
    tb = TlTb(dut, seed=5311, budget=60_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(37)
    watch = ArWatch(tb)
    held = held_reads(tb)

    # the 32 KiB buffer filled by held reads
    reads = []
    for n in range(RING_READS):
        address = EP_BAR32 + 0x2_0000 + RING_BYTES * n
        reads.append((address, cocotb.start_soon(tb.axi.read(address, RING_BYTES))))
    await tb.wait_for(lambda: len(held) >= RING_READS, 5000, "the reads at the partner")
    extra = EP_BAR32 + 0x4_0000
    reads.append((extra, cocotb.start_soon(tb.axi.read(extra, RING_BYTES))))
    await tb.cycles(2000)
    early = watch.taken(extra)
    tb.log.info("%d granules held, read past the buffer taken at %s", watch.granules,
                [read["cycle"] for read in early])
    assert not watch.violations, "admission: " + "; ".join(watch.violations[:4])
    assert not early, "the read past the completion buffer completed its AR handshake"

    # completions flow
    tb.request_filter = None
    for _, head in held:
        answer(tb, head)
    for address, task in reads:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x} answered {result.resp}"
        assert result.data == tb.endpoint_bytes(address, RING_BYTES), f"read {address:#x}: data differs"
    assert watch.taken(extra), "the last read ended with no AR handshake seen"
    assert not watch.violations, "admission: " + "; ".join(watch.violations[:4])
    tb.check_exactly_one_outcome()
    tb.final_check()
