# =============================================================================
# test_cpl_wait.py : outbound read completions held while posted writes pass
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_read_wait import FILLER_BASE, STAMP_RANGE, PostedLog
from test_tl_env import TlTb, pattern

FILL_SEED = 61
GROUPS = 5
GROUP_WRITES = 1300
LATE_WRITES = 1500
HELD_WRITES = 24
GROUP_READS = 40
LONG_READ = 1024
SHORT_READ = 64
ALL_READS = (GROUPS + 1) * GROUP_READS


# =============================================================================
# Reads and their fences
# =============================================================================

class HeldReads:
    """AXI slave reads spread over ids ARIDs, with the write bursts sent before their completions.

    The fence of a read is the number of inbound write bursts the partner
    sent ahead of the read's last completion. Its first R beat may not be
    taken before that many B responses were taken on the AXI master.
    """

    def __init__(self, tb, log, ids):
        self.tb = tb
        self.log = log
        self.ids = ids
        self.reads = []
        self.final_cpls = 0
        self.first_r = {}
        self.r_bursts = {}
        self.b_count = 0
        self.id_count = 1 << len(tb.dut.s_axi_arid)
        send = tb.partner.send_tlp

        def sending(raw, note=None):
            head = tlpmod.decode(raw)
            if head.is_cpl and head.byte_count <= 4 * head.dw_length - (head.lower_address & 3):
                self.final_cpls += 1
            send(raw, note)
        tb.partner.send_tlp = sending
        cocotb.start_soon(self._watch())

    async def _watch(self):
        # B handshakes of this edge count only for R beats of later edges
        dut = self.tb.dut
        open_ids = set()
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
                rid = int(dut.s_axi_rid.value)
                if rid not in open_ids:
                    open_ids.add(rid)
                    self.first_r.setdefault(rid, []).append((self.tb.cycle, self.b_count))
                if int(dut.s_axi_rlast.value):
                    open_ids.discard(rid)
                    self.r_bursts[rid] = self.r_bursts.get(rid, 0) + 1
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b_count += 1

    def read_tlps(self, first):
        heads = [tlpmod.decode(raw) for _, raw in self.tb.partner_log[first:]]
        return [head for head in heads if head.is_mem and not head.has_data]

    async def issue(self, group):
        """Reads of one group, answered by the partner before any later write."""
        tb = self.tb
        first = len(tb.partner_log)
        asked = 0
        for k in range(GROUP_READS):
            arid = 1 + len(self.reads) % self.ids
            assert arid < self.id_count, f"{self.id_count} ARIDs do not cover ARID {arid}"
            nth = sum(1 for read in self.reads if read["arid"] == arid)
            size = LONG_READ if k == 0 else SHORT_READ
            offset = 0x400 * (GROUP_READS * group + k) + (0 if k == 0 else 4 * (k % 8) + 0x100)
            asked += size
            task = cocotb.start_soon(tb.axi.read(EP_BAR32 + offset, size, arid=arid))
            self.reads.append({"arid": arid, "nth": nth, "offset": offset, "size": size, "task": task,
                               "group": group, "fence": None, "posted": None})

        def answered():
            heads = self.read_tlps(first)
            got = sum(len(tlpmod.requested_bytes(head)) for head in heads)
            return got >= asked and self.final_cpls >= len(self.read_tlps(0))
        await tb.wait_for(answered, 20_000, f"completions of read group {group} queued at the partner")
        for read in self.reads:
            if read["group"] == group:
                read["fence"] = self.log.bursts
                read["posted"] = self.log.posted

    async def wait_done(self, reads, limit, what):
        for read in reads:
            await self.tb.wait_for(lambda: read["task"].done(), limit,
                                   f"R response of the read of {read['offset']:#x}+{read['size']} "
                                   f"(ARID {read['arid']}, {what})")

    def check(self, reads):
        """Data from the endpoint pattern, one burst per read, R behind its fence."""
        tb = self.tb
        fill = pattern(FILL_SEED, 1 << 20)
        for read in reads:
            arid, offset, size = read["arid"], read["offset"], read["size"]
            result = read["task"].result()
            if result.resp != tl.AXI_OKAY:
                tb.scoreboard.error(f"read {offset:#x}+{size}: response {result.resp}")
            if result.data != fill[offset:offset + size]:
                tb.scoreboard.error(f"read {offset:#x}+{size}: data differs from the endpoint memory")
            same_id = sum(1 for other in self.reads if other["arid"] == arid)
            if self.r_bursts.get(arid) != same_id:
                tb.scoreboard.error(f"ARID {arid}: {self.r_bursts.get(arid, 0)} R bursts for "
                                    f"{same_id} reads")
            starts = self.first_r.get(arid, [])
            cycle, taken = starts[read["nth"]] if read["nth"] < len(starts) else (None, None)
            if taken is None or taken < read["fence"]:
                tb.scoreboard.error(f"read {offset:#x}+{size}: first R beat at cycle {cycle} after "
                                    f"{taken} B responses, {read['fence']} write bursts were sent "
                                    f"ahead of its completions")
            tb.scoreboard.checks += 1


# =============================================================================
# Scenario
# =============================================================================

async def cpl_wait(dut, seed, writes_stop, ids=ALL_READS):
    tb = TlTb(dut, seed=seed, budget=300_000, slave_backpressure=False, axi_backpressure=False)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(FILL_SEED)
    log = PostedLog(tb, regmap.Firewall())
    reads = HeldReads(tb, log, ids)
    r_channel = tb.axi.read_if.r_channel
    r_channel.pause = True

    # Each group's completions reach the block ahead of 1,300 small writes,
    # so their order stamps lie about a third of the stamp range apart and
    # at least one compare of 12-bit stamps is past half the range when the
    # writes have retired.
    for group in range(GROUPS):
        await reads.issue(group)
        for k in range(GROUP_WRITES):
            index = group * GROUP_WRITES + k
            log.write(FILLER_BASE + 0x40 * index, pattern(index, 4))
        await tb.cycles(200)
    passing = log.posted - reads.reads[0]["posted"]
    assert passing > STAMP_RANGE and passing >= 5000, f"only {passing} writes pass the first read"

    await tb.wait_for(lambda: not partner.tl_queue, 100_000, "the partner's writes sent")
    await tb.wait_for(lambda: reads.b_count >= log.bursts, 100_000,
                      f"B responses of all {log.bursts} write bursts with R held")
    assert len(tb.s_ar) == len(reads.reads), f"{len(tb.s_ar)} AR handshakes for {len(reads.reads)} reads"
    retired_at = tb.cycle
    wrapped = [read for read in reads.reads
               if (log.posted - read["posted"]) % STAMP_RANGE >= STAMP_RANGE // 2]
    assert wrapped, "no held read has half the stamp range of writes behind it, so nothing can wrap"
    tb.log.info("%d posted writes, %d bursts retired behind %d held reads by cycle %d",
                log.posted, log.bursts, len(reads.reads), retired_at)

    held = list(reads.reads)
    late = []
    if writes_stop:
        # The writes have stopped. A last read is answered behind writes
        # whose B is held, so its R must wait for them after the release.
        tb.hold_b(True)
        for k in range(HELD_WRITES):
            index = GROUPS * GROUP_WRITES + k
            log.write(FILLER_BASE + 0x40 * index, pattern(index, 4))
        await reads.issue(GROUPS)
        late = reads.reads[len(held):]
        await tb.wait_for(lambda: not partner.tl_queue, 20_000, "the last completions sent")
        await tb.cycles(1000)
        r_channel.pause = False
        await reads.wait_done(held, 20_000, f"R released at cycle {tb.cycle} with no write in flight")
        await tb.cycles(2000)
        early = [read["offset"] for read in late if read["task"].done()]
        assert not early, f"reads {early} returned R while the writes ahead of their completions had no B"
        tb.hold_b(False)
        await reads.wait_done(late, 20_000, "B released")
    else:
        # R is released while the partner streams more writes.
        r_channel.pause = False
        for k in range(LATE_WRITES):
            index = GROUPS * GROUP_WRITES + k
            log.write(FILLER_BASE + 0x40 * index, pattern(index, 4))
        await reads.wait_done(held, 20_000, f"R released at cycle {retired_at} under new writes")

    reads.check(held + late)
    tb.check_exactly_one_outcome()
    await tb.wait_for(tb.inbound_done, 50_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def cpl_wait_5000_writes(dut):
    """R held while 6,500 posted writes pass the completions of 200 reads and retire, then released under writes."""
    await cpl_wait(dut, 3601, writes_stop=False)


@cocotb.test()
async def cpl_wait_writes_stop(dut):
    """The same, with the writes stopped before the release, then a read behind writes with B held."""
    await cpl_wait(dut, 3602, writes_stop=True)


@cocotb.test()
async def cpl_wait_one_id(dut):
    """The last with every read on one ARID, so R must also keep the order of the ARs."""
    await cpl_wait(dut, 3603, writes_stop=True, ids=1)
