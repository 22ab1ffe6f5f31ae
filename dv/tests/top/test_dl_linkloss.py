# =============================================================================
# test_dl_linkloss.py : LinkUp loss at random cycles under two-way traffic
# =============================================================================

import logging

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.lphy import DLLP, TLP, Packet
from frp_env.partner import INIT1_TYPES
from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import DL_UP_FALL_MAX_CYCLES
from test_tl_env import TlTb, markers

REQUESTER = 0x0100
DROPS = 24
CONTAINMENT_LIMIT = 3000
KINDS = ("beat", "fc_init1", "fc_init2", "replay", "containment", "anytime", "random")
TRAFFIC = ("write", "read", "dma_write", "dma_read", "msi")
STATES = ("mid_beat", "fc_init1", "fc_init2", "mid_replay", "mid_containment")

# AXI memory behind the master
DMA_WRITE_BASE = 0x10_0000
DMA_WRITE_SPAN = 0x70_0000
DMA_READ_BASE = 0x90_0000
MSI_BASE = 0xF0_0000
MSI_LIMIT = 0xF0_FFFF

# endpoint memory: writes in the lower half of each BAR, reads in the upper
EP_WRITE_SPAN = 0x8_0000
EP_READ_OFFSET = 0x8_0000


def in_dl_active(status):
    """LINK_STATUS shows DL_Active and no containment."""
    return status & 0x13 == 3


def unique(counter, size):
    """Bytes that differ from those of every other request of the test."""
    head = counter.to_bytes(4, "little")
    return bytes(head[k % 4] ^ ((k * 37 + counter * 11) & 0xFF) for k in range(size))


# =============================================================================
# Harness
# =============================================================================

class LinkLossTb(TlTb):
    """Traffic generators, pin rules and the drop scheduler."""

    def __init__(self, dut, seed, drops):
        super().__init__(dut, seed=seed, budget=400_000, link_loss=True)
        self.drops = drops
        self.running = True
        self.counter = 0
        self.failures = []
        self.records = []
        self.read_checks = 0
        self.dma_checks = 0
        self._naks = 0
        self.traffic = set(TRAFFIC)
        self.replay_drops = 0

        # pin state
        self.tx_open = False
        self.prev = {}
        self.aw_up = []
        self.aw_cycle = []
        self.w_up = []
        self.w_last = []
        self.r_beats = 0
        self.r_beats_at_drop = 0
        self.w_beat_up = True
        self.b_owed = {}
        self.b_seen = 0
        self.bursts = []
        self.scoreboard.outbound.follow_bursts()

        # DMA reads by link-up period
        self.dma_period = None
        self.dma_requests = {}
        self.dma_cpls = {}
        self.dma_tag = 0
        self.tag_period = None
        self.request_filter = self._take_completion
        cocotb.start_soon(self._pins())

    def fail(self, text):
        self.failures.append(f"cycle {self.cycle}: {text}")

    def next_counter(self):
        self.counter += 1
        return self.counter

    # -------------------------------------------------------------------------
    # DL_Up history
    # -------------------------------------------------------------------------

    def dl_up_at(self, cycle):
        value = 0
        for when, level in self.dl_up_events:
            if when > cycle:
                break
            value = level
        return value

    def dl_up_low_between(self, start, end):
        if not self.dl_up_at(start):
            return True
        return any(level == 0 and start < when <= end for when, level in self.dl_up_events)

    # -------------------------------------------------------------------------
    # Pin rules
    # -------------------------------------------------------------------------

    async def _pins(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset:
                continue
            try:
                self._pin_rules(dut)
            except ValueError as exc:
                self.fail(f"unknown value on a checked pin: {exc}")

    def since_fall(self):
        falls = [when for when, level in self.dl_up_events if not level]
        return f"{self.cycle - falls[-1]} cycles after DL_Up fell" if falls else "DL_Up never rose"

    def _rose(self, name, value):
        before = self.prev.get(name, 0)
        self.prev[name] = value
        return value and not before

    def _pin_rules(self, dut):
        up = int(dut.dl_up_o.value)

        # nothing new reaches the AXI master without DL_Up
        if self._rose("awvalid", int(dut.m_axi_awvalid.value)) and not up:
            self.fail(f"AXI master AWVALID rose at {int(dut.m_axi_awaddr.value):#x} with DL_Up low "
                      f"({self.since_fall()})")
        if self._rose("arvalid", int(dut.m_axi_arvalid.value)) and not up:
            self.fail(f"AXI master ARVALID rose at {int(dut.m_axi_araddr.value):#x} with DL_Up low "
                      f"({self.since_fall()})")

        # no TLP reaches the LPHY without DL_Up
        if int(dut.lphy_tx_valid_o.value) and int(dut.lphy_tx_ready_i.value):
            starts = 0
            sop = int(dut.lphy_tx_sop_o.value)
            eop = int(dut.lphy_tx_eop_o.value)
            dllp = int(dut.lphy_tx_sop_dllp_o.value)
            events = [(pos, 0, slot) for slot, pos in enumerate(markers(sop, int(dut.lphy_tx_sop_pos_o.value)))]
            events += [(pos, 1, slot) for slot, pos in enumerate(markers(eop, int(dut.lphy_tx_eop_pos_o.value)))]
            events.sort()
            # A TLP cut off at the fall is never ended, and the LPHY drops it
            # with the link. A beat that opens with a start does not continue it.
            if self.tx_open and not up and events and not events[0][1]:
                self.tx_open = False
            carries = self.tx_open
            for pos, is_end, slot in events:
                if is_end:
                    self.tx_open = False
                elif not dllp >> slot & 1:
                    self.tx_open = True
                    carries = True
                    starts += 1
            if carries and not up:
                self.fail(f"{self.since_fall()}: a beat with {starts} TLP starts"
                          f"{' and a TLP continued from the beat before' if starts == 0 else ''} "
                          f"reached the LPHY with DL_Up low")

        # AXI slave bursts and their responses by the cycle of the last W beat
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            self.r_beats += 1
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            self.aw_up.append(up)
            self.aw_cycle.append(self.cycle)
            self.bursts.append(self.scoreboard.outbound.burst_started(
                int(dut.s_axi_awaddr.value), int(dut.s_axi_awlen.value) + 1, 1 << int(dut.s_axi_awsize.value)))
            self.b_owed.setdefault(int(dut.s_axi_awid.value), []).append(len(self.aw_up) - 1)
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            self.w_beat_up = self.w_beat_up and bool(up)
            if int(dut.s_axi_wlast.value):
                self.w_up.append(self.w_beat_up)
                self.w_last.append(self.cycle)
                self.w_beat_up = True
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            owed = self.b_owed.get(int(dut.s_axi_bid.value))
            if not owed:
                self.fail("AXI slave B with no write owed on its ID")
                return
            index = owed.pop(0)
            if index >= len(self.w_up):
                self.fail(f"AXI slave B for write {index} before its last W beat")
                return
            want = tl.AXI_OKAY if self.aw_up[index] and self.w_up[index] else tl.AXI_SLVERR
            got = int(dut.s_axi_bresp.value)
            self.b_seen += 1
            self.scoreboard.outbound.burst_response(self.bursts[index], got)
            if got != want:
                changes = [(when, level) for when, level in self.dl_up_events
                           if self.aw_cycle[index] - 3 <= when <= self.w_last[index] + 3]
                self.fail(f"AXI slave write {index}: response {got}, expected {want} "
                          f"(AW at cycle {self.aw_cycle[index]} with DL_Up {self.aw_up[index]}, last W beat "
                          f"at cycle {self.w_last[index]}, DL_Up high through W {self.w_up[index]}, "
                          f"DL_Up changes (cycle, level) near them {changes})")

    def _partner_tlp(self, raw, seq):
        # Tags of a link-up period are free again after the containment
        # that ends it, and the partner's pending completions were flushed.
        if self.partner.period != self.tag_period:
            self.tag_period = self.partner.period
            self.tags = tl.TagModel(self.cfg.tag10)
        super()._partner_tlp(raw, seq)

    # -------------------------------------------------------------------------
    # Outbound traffic
    # -------------------------------------------------------------------------

    async def writer(self):
        rng = self.rng
        while self.running:
            if "write" not in self.traffic:
                await self.cycles(50)
                continue
            board = self.scoreboard.outbound
            size = rng.choice((4, 16, 60, 128, 256, 300, 512, 700, 1024))
            base = EP_BAR64 if rng.random() < 0.3 else EP_BAR32
            address = base + rng.randrange(0, EP_WRITE_SPAN - size)
            data = unique(self.next_counter(), size)
            index = board.write_issued(address, data)
            result = await self.axi.write(address, data)
            board.response(index, result.resp)
            if result.resp not in (tl.AXI_OKAY, tl.AXI_SLVERR):
                self.fail(f"outbound write {address:#x}+{size}: response {result.resp}")
            if not self.dl_up:
                await self.cycles(rng.randint(20, 80))

    async def reader(self, number):
        rng = self.rng
        while self.running:
            if "read" not in self.traffic:
                await self.cycles(50)
                continue
            size = rng.choice((4, 8, 64, 100, 256, 512, 1024))
            base = EP_BAR64 if rng.random() < 0.3 else EP_BAR32
            address = base + EP_READ_OFFSET + rng.randrange(0, EP_WRITE_SPAN - size)
            start = self.cycle
            result = await self.axi.read(address, size, arid=number)
            end = self.cycle
            if result.resp == tl.AXI_OKAY:
                if result.data != self.endpoint_bytes(address, size):
                    self.fail(f"outbound read {address:#x}+{size}: OKAY with wrong data")
                self.read_checks += 1
            elif result.resp == tl.AXI_SLVERR:
                if not self.dl_up_low_between(start, end):
                    self.fail(f"outbound read {address:#x}+{size}: SLVERR with DL_Up high "
                              f"from cycle {start} to {end}")
            else:
                self.fail(f"outbound read {address:#x}+{size}: response {result.resp}")
            if not self.dl_up:
                await self.cycles(rng.randint(20, 80))

    # -------------------------------------------------------------------------
    # Inbound traffic
    # -------------------------------------------------------------------------

    async def inbound(self):
        rng = self.rng
        partner = self.partner
        while self.running:
            if partner.state != "DL_Active" or len(partner.tl_queue) >= 12:
                await self.cycles(rng.randint(4, 20))
                continue
            kinds = [kind for kind in ("msi", "dma_read", "dma_write") if kind in self.traffic]
            if not kinds:
                await self.cycles(50)
                continue
            roll = rng.random()
            kind = "msi" if roll < 0.08 else "dma_read" if roll < 0.2 else "dma_write"
            if kind not in kinds:
                kind = rng.choice(kinds)
            counter = self.next_counter()
            if kind == "msi":
                address = MSI_BASE + 4 * rng.randrange(0, 0x4000)
                partner.send_tlp(tlpmod.mem_write(address, unique(counter, 4)))
            elif kind == "dma_read":
                self._dma_read(rng)
            else:
                size = rng.choice((4, 32, 128, 256, 256, 512))
                address = DMA_WRITE_BASE + (counter * 0x244) % DMA_WRITE_SPAN
                if address % 4096 + size > 4096:
                    address -= address % 4096 + size - 4096
                partner.send_tlp(tlpmod.mem_write(address, unique(counter, size)))
            await self.cycles(rng.randint(0, 6))

    def _dma_read(self, rng):
        period = self.partner.period
        if period != self.dma_period:
            self.dma_period = period
            self.dma_requests = {}
            self.dma_cpls = {}
        tag = self.dma_tag
        self.dma_tag = (tag + 1) % 256
        size = rng.choice((4, 64, 200, 512))
        address = DMA_READ_BASE + rng.randrange(0, 0x8000) * 4
        address -= max(0, address % 4096 + size - 4096)
        raw = tl.mem_read(address, size, REQUESTER, tag)
        self.dma_requests[tag] = tlpmod.decode(raw)
        self.dma_cpls[tag] = []
        self.partner.send_tlp(raw)

    def _take_completion(self, raw, head):
        if not (head.is_cpl and head.requester_id == REQUESTER):
            return False
        if self.partner.period != self.dma_period or head.tag not in self.dma_requests:
            self.fail(f"completion for tag {head.tag:#x} that no read of this link-up period owes")
            return True
        self.dma_cpls[head.tag].append(raw)
        request = self.dma_requests[head.tag]
        got = sum(4 * tlpmod.decode(item).dw_length - (tlpmod.decode(item).lower_address & 3)
                  for item in self.dma_cpls[head.tag])
        if got >= len(tlpmod.requested_bytes(request)):
            try:
                tl.check_completions(self.cfg, request, self.dma_cpls.pop(head.tag), self.ram.read)
                self.dma_checks += 1
            except tl.RuleError as exc:
                self.fail(f"DMA read completions: {exc}")
            del self.dma_requests[head.tag]
        return True

    # -------------------------------------------------------------------------
    # Drop state
    # -------------------------------------------------------------------------

    def drop_state(self, status):
        """Which of the drop cases the link is in at this cycle.

        The block's own state comes from LINK_STATUS, read just before the
        drop with DL_Up and containment unchanged since, and the rest from
        the LPHY and the partner.
        """
        partner = self.partner
        lphy = self.lphy
        dl_state = status & 3
        contain = status >> 4 & 1
        hit = []
        if lphy.packer.busy() or lphy.unpacker.cur is not None:
            hit.append("mid_beat")
        if dl_state == 1 and not contain and lphy.link_up:
            hit.append("fc_init1")
        if dl_state == 2 and not contain and lphy.link_up:
            hit.append("fc_init2")
        if dl_state == 3 and (partner.block_replaying or partner.replay_queue):
            hit.append("mid_replay")
        if contain:
            hit.append("mid_containment")
        return hit

    def check_status(self, status, when):
        """Fields of LINK_STATUS that must agree with each other."""
        dl_state = status & 3
        dl_up = status >> 2 & 1
        contain = status >> 4 & 1
        waiting = status >> 5 & 1
        if dl_up != (dl_state == 3):
            self.fail(f"LINK_STATUS {status:#x} {when}: dl_up {dl_up} with dl_state {dl_state}")
        if contain and dl_state:
            self.fail(f"LINK_STATUS {status:#x} {when}: dl_state {dl_state} in containment")
        if waiting and not contain:
            self.fail(f"LINK_STATUS {status:#x} {when}: ctm_wait without ctm_active")

    def pin_marks(self):
        dut = self.dut
        return (len(self.dl_up_events), int(dut.dl_up_o.value), int(dut.contain_o.value))

    async def drop(self, kind, note="", ready=None, expect=None):
        """Drop LinkUp, with the block's state read from LINK_STATUS just before.

        ready, if given, is waited for after the read, and the read stands
        only while DL_Up and containment have not changed since it.
        """
        for _ in range(20):
            before = self.pin_marks()
            status = await self.link_status()
            if ready is not None:
                try:
                    await self.wait_for(ready, 5000, f"the state aimed at by a {kind} drop")
                except AssertionError:
                    self.fail(f"{kind} drop: the state aimed at was not seen within 5000 cycles")
            if self.pin_marks() == before:
                break
        else:
            self.fail(f"{kind} drop: DL_Up or containment changed during every LINK_STATUS read")
        self.check_status(status, f"at a {kind} drop")
        if expect is not None and not expect(status):
            self.fail(f"{kind} drop: block state LINK_STATUS {status:#x} is not the one aimed at")
        hit = self.drop_state(status)
        duration = self.rng.randint(40, 300)
        self.records.append((self.cycle, kind, hit, f"{note} LINK_STATUS {status:#x}".strip()))
        for name in hit:
            self.cover[f"drop_{name}"] += 1
        self.cover[f"drop_kind_{kind}"] += 1
        was_up = self.dl_up
        self.r_beats_at_drop = self.r_beats
        dropped = self.cycle
        self.lphy.drop_link(duration)
        await RisingEdge(self.dut.clk_i)
        if was_up:
            await self.wait_for(lambda: not self.dl_up, 20, "DL_Up falling after the drop")

        # after the drop: no data link state, LinkUp seen low, and containment
        # for a link lost in DL_Active. The data link state follows the LinkUp
        # sample by a cycle, so the read waits out the DL_Up fall bound. A
        # short containment may have ended before the read, so its entry is
        # taken from CTM_COUNT, which clears on read.
        await self.cycles(DL_UP_FALL_MAX_CYCLES)
        after = await self.link_status()
        entered = await self.read_reg(tl.REG_CTM_COUNT) & 0xFFFF
        self.check_status(after, f"after a {kind} drop")
        if after & 3 or not after >> 3 & 1:
            self.fail(f"LINK_STATUS {after:#x} after a {kind} drop: data link not inactive or LinkUp "
                      f"not seen low")
        # The block may still reach DL_Active in the cycles before it samples
        # LinkUp low, and that drop is then a surprise down.
        rose = any(level and when >= dropped for when, level in self.dl_up_events)
        if (status & 3 == 3 or rose) and not entered:
            self.fail(f"LINK_STATUS {after:#x} after a {kind} drop in DL_Active: no containment entered")
        if status & 3 in (1, 2) and not rose and after >> 4 & 1:
            self.fail(f"LINK_STATUS {after:#x} after a {kind} drop in DL_Init: containment")

    async def diagnose(self):
        status = await self.read_reg(tl.REG_ERR_STATUS)
        counts = {e: await self.read_reg(tl.REG_ERR_COUNT + 4 * e) for e in range(23)}
        link = await self.read_reg(tl.REG_LINK_STATUS)
        ctm = await self.read_reg(tl.REG_CTM_COUNT)
        log = [await self.read_reg(0x120 + 4 * k) for k in range(4)]
        dut = self.dut
        pins = {name: int(getattr(dut, name).value) for name in (
            "m_axi_awvalid", "m_axi_awready", "m_axi_wvalid", "m_axi_wready", "m_axi_bvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
            "s_axi_bvalid", "s_axi_rvalid", "s_axi_rready", "s_axi_rlast", "lphy_link_disable_o",
            "contain_o")}
        drained = {name: int(getattr(dut, f"drained_{name}").value) for name in (
            "tx_queue", "rx_buf", "ob_tracker", "ib_bridge", "replay")}
        unanswered = []
        for ident in sorted({ar[2] for ar in self.s_ar}):
            reads = [ar for ar in self.s_ar if ar[2] == ident]
            answered = sum(1 for r in self.s_r_last if r[1] == ident)
            unanswered += [(cycle, f"{address:#x}", ident) for cycle, address, _ in reads[answered:]]
        memory = self.ram.write_if
        queues = [channel.queue.qsize() for channel in (memory.aw_channel, memory.w_channel, memory.b_channel)]
        text = (f"AXI slave R beats since the drop {self.r_beats - self.r_beats_at_drop}, "
                f"AXI master AW {len(self.m_aw)} B {len(self.m_b)} W bursts {len(self.w_bursts)} "
                f"unpaired AW {len(self.aw_queue)} open W beats {len(self.w_beats)}, AR {len(self.m_ar)}, "
                f"AXI slave AR {len(self.s_ar)} last R {len(self.s_r_last)} (unanswered ARs {unanswered[:4]}) "
                f"AW {len(self.s_aw)} "
                f"B {len(self.s_b)}, last AXI master AWs {self.m_aw[-3:]}, pins {pins}, "
                f"AW pins {int(dut.m_axi_awaddr.value):#x} len {int(dut.m_axi_awlen.value)}, "
                f"AXI memory queues {queues}, "
                f"rules {self.rules[:2]}, scoreboard {self.scoreboard.errors[:2]} "
                f"{self.scoreboard.inbound.errors[:2]} {self.scoreboard.outbound.errors[:2]}, "
                f"ERR_STATUS {status:#x}, counts { {e: c for e, c in counts.items() if c} }, "
                f"LINK_STATUS {link:#x}, drained {drained}, CTM_COUNT {ctm:#x}, header log "
                f"{' '.join(f'{dw:08x}' for dw in log)}, levels {self.levels[-6:]}")
        self.log.info("diagnosis: %s", text)
        return text

    # -------------------------------------------------------------------------
    # Drop kinds
    # -------------------------------------------------------------------------

    async def link_status(self):
        return await self.read_reg(tl.REG_LINK_STATUS)

    async def wait_link_up(self):
        # LinkUp returns once containment ends and link-disable falls.
        try:
            await self.wait_for(lambda: self.lphy.link_up, CONTAINMENT_LIMIT, "LinkUp after a drop")
        except AssertionError as exc:
            raise LinkStuck(f"containment did not end within {CONTAINMENT_LIMIT} cycles of the drop "
                            f"at cycle {self.lphy.last_fall}") from exc

    def progress(self):
        """Count of finished requests of each enabled traffic kind."""
        counts = {"write": self.scoreboard.outbound.checks, "read": self.read_checks,
                  "dma_write": len(self.scoreboard.inbound.observed), "dma_read": self.dma_checks,
                  "msi": len(self.scoreboard.inbound.observed)}
        return {kind: counts[kind] for kind in self.traffic}

    async def traffic_resumes(self):
        """After DL_Up, every enabled kind of traffic must move again in this period."""
        period = self.partner.period
        start = self.progress()
        try:
            await self.wait_for(lambda: all(now > start[kind] for kind, now in self.progress().items()),
                                30_000, "traffic both ways after the link returned")
        except AssertionError as exc:
            still = sorted(kind for kind, now in self.progress().items() if now <= start[kind])
            raise AssertionError(f"{exc}; traffic that did not move {still}, finished requests at the "
                                 f"return {start}") from exc
        if self.partner.period != period:
            self.fail("the link went down while waiting for traffic")

    def mid_beat(self):
        return self.lphy.packer.busy() or self.lphy.unpacker.cur is not None

    async def run_kind(self, kind):
        partner = self.partner
        rng = self.rng
        if kind == "fc_init1":
            # The partner's InitFCs are lost, so the block stays in FC_INIT1.
            partner.tx_filter = lambda packet, p: [] if packet.kind == DLLP else [packet]
            await self.wait_link_up()
            await self.wait_for(lambda: partner.block_init1_seen, 2000, "InitFC1 from the block")
            await self.cycles(rng.randint(0, 300))
            await self.drop(kind, "partner InitFCs lost", expect=lambda status: status & 0x13 == 1)
            partner.tx_filter = None
            return
        if kind == "fc_init2":
            # Only the partner's InitFC1s get through, so the block waits in FC_INIT2.
            def init1_only(packet, p):
                if packet.kind == DLLP and packet.data[0] in [int(t) for t in INIT1_TYPES]:
                    return [packet]
                return []
            partner.tx_filter = init1_only
            await self.wait_link_up()
            await self.wait_for(lambda: partner.block_init2_seen, 3000, "InitFC2 from the block")
            await self.cycles(rng.randint(0, 300))
            await self.drop(kind, "partner InitFC1 only", expect=lambda status: status & 0x13 == 2)
            partner.tx_filter = None
            return
        if kind == "anytime":
            await self.wait_link_up()
            await self.cycles(rng.randint(1, 400))
            await self.drop(kind)
            return

        await self.wait_link_up()
        await self.bring_up(limit=30_000)
        await self.traffic_resumes()
        if kind == "random":
            await self.cycles(rng.randint(1, 800))
            await self.drop(kind, expect=in_dl_active)
        elif kind == "beat":
            await self.cycles(rng.randint(1, 200))
            await self.drop(kind, ready=self.mid_beat, expect=in_dl_active)
        elif kind == "replay":
            self.replay_drops += 1
            await self.start_replay(self.replay_drops % 2 == 1)
        elif kind == "containment":
            partner.send_tlp(tl.message(tl.MSG_ERR_FATAL, tl.MSG_ROUTE_RC))
            await self.wait_for(lambda: int(self.dut.contain_o.value), 5000, "containment after ERR_FATAL")
            await self.cycles(rng.randint(0, 12))
            if not self.lphy.link_up:
                self.fail("LinkUp fell before the test could drop it in containment")
                return
            await self.drop(kind, expect=lambda status: status >> 4 & 1)
            await self.write_reg(tl.REG_ERR_STATUS, 1 << tl.ERR_MSG_FATAL)
            await self.write_reg(tl.REG_ROOT_STATUS, 0x7)

    async def start_replay(self, block_side):
        partner = self.partner
        rng = self.rng
        if not block_side:
            # With the block's Acks lost for a while many TLPs are waiting, so
            # the replay that a bad TLP starts is long.
            lost = {"on": True}

            def lose_acks(packet, p):
                if lost["on"] and packet.kind == DLLP and packet.data[0] == 0x00:
                    return []
                return [packet]
            partner.rx_filter = lose_acks
            await self.cycles(rng.randint(200, 500))
            lost["on"] = False
            partner.corrupt_next_tlps = 1
            await self.wait_for(lambda: partner.replay_queue or partner.stats["replays_nak"] > self._naks,
                                5000, "a replay by the partner")
            await self.drop("replay", "partner replay", expect=in_dl_active)
            partner.rx_filter = None
            return

        # Spoil one TLP from the block after holding Acks for a while, so that
        # many TLPs are unacknowledged when the replay starts. The hold stays
        # short of filling the replay buffer, which replay_buffer_full tests.
        held = {"on": True}

        def hold_acks(packet, p):
            if held["on"] and packet.kind == DLLP and packet.data[0] == 0x00:
                return []
            return [packet]
        partner.tx_filter = hold_acks
        await self.cycles(rng.randint(100, 500))
        spoiled = {"done": False}

        def spoil(packet, p):
            if packet.kind == TLP and not spoiled["done"]:
                spoiled["done"] = True
                data = bytearray(packet.data)
                data[-1] ^= 0x20
                p.stats["rx_tlp_corrupted"] += 1
                p._receive_tlp(Packet(TLP, bytes(data)), True)
                return []
            return [packet]
        partner.rx_filter = spoil
        held["on"] = False
        try:
            await self.wait_for(lambda: partner.block_resending, 5000, "a replay by the block")
            note = "block replay"
        except AssertionError:
            note = "block replay not seen"
        await self.drop("replay", note, expect=in_dl_active)
        partner.rx_filter = None
        partner.tx_filter = None


# =============================================================================
# Test body
# =============================================================================

class LinkStuck(AssertionError):
    pass


async def start_traffic(tb):
    """Configuration after the reset and the traffic generators."""
    await tb.set_msi_window(MSI_BASE, MSI_LIMIT)
    await tb.set_ctrl(fatal_msg_contain=True)
    tb.running = True
    tasks = [cocotb.start_soon(tb.writer()), cocotb.start_soon(tb.inbound())]
    tasks += [cocotb.start_soon(tb.reader(number)) for number in range(1, 4)]
    return tasks


async def run_link_loss(dut, seed, drops=DROPS):
    tb = LinkLossTb(dut, seed, drops)
    tb.endpoint.log.setLevel(logging.WARNING)
    for name in ("s_axi", "m_axi"):
        logging.getLogger(f"{dut._log.name}.{name}").setLevel(logging.WARNING)
    logging.getLogger("cocotb.apb_host.apb").setLevel(logging.WARNING)
    await tb.reset()
    tb.fill_endpoint(seed)
    tb.ram.write(DMA_READ_BASE, bytes((k * 7 + 3) & 0xFF for k in range(0x2_0000)))
    tasks = await start_traffic(tb)
    await tb.bring_up()

    plan = list(KINDS)
    try:
        while len(tb.records) < drops:
            kind = plan.pop(0) if plan else tb.rng.choice(KINDS)
            tb._naks = tb.partner.stats["replays_nak"]
            tb.log.info("drop %d of kind %s from cycle %d", len(tb.records) + 1, kind, tb.cycle)
            await tb.run_kind(kind)

        # the link returns once more and traffic resumes
        await tb.wait_link_up()
        await tb.bring_up(limit=30_000)
        await tb.traffic_resumes()
    except AssertionError as exc:
        for cycle, kind, hit, note in tb.records:
            tb.log.info("drop at cycle %d: %-12s hit %s %s", cycle, kind, ",".join(hit) or "-", note)
        raise AssertionError(f"{exc}; {await tb.diagnose()}; failures {tb.failures[:8]}") from exc
    await finish(tb, tasks, drops, STATES)


async def finish(tb, tasks, drops, states):
    """Drain the traffic, report the drops and run the end-of-test checks."""
    tb.running = False
    names = ["outbound writer", "inbound traffic"] + [f"outbound reader {n}" for n in range(1, 4)]
    try:
        await tb.wait_for(lambda: all(task.done() for task in tasks), 20_000, "traffic generators to finish")
    except AssertionError as exc:
        busy = [name for name, task in zip(names, tasks) if not task.done()]
        raise AssertionError(f"{exc}; still waiting: {busy}; {await tb.diagnose()}") from exc
    await tb.wait_for(tb.scoreboard.inbound.complete, 50_000, "inbound writes of the last period on AXI")
    await tb.wait_for(tb.scoreboard.outbound.complete, 50_000, "outbound writes of the last period at the partner")
    await tb.wait_for(lambda: tb.partner.idle() and not tb.partner.replay, 50_000, "partner idle")
    await tb.cycles(200)

    # report
    hits = {name: sum(1 for _, _, hit, _ in tb.records if name in hit) for name in states}
    for cycle, kind, hit, note in tb.records:
        tb.log.info("drop at cycle %d: %-12s hit %s %s", cycle, kind, ",".join(hit) or "-", note)
    tb.log.info("drops %d, states hit %s, DL_Up fall %s", len(tb.records), hits, tb.dl_up_fall)
    tb.log.info("inbound lost TLPs %d (torn %d), outbound bursts lost %d, outbound reads checked %d, "
                "DMA reads checked %d, partner flushed %d", tb.scoreboard.inbound.lost_tlps,
                tb.scoreboard.inbound.torn_tlps, tb.scoreboard.outbound.lost_bursts, tb.read_checks,
                tb.dma_checks, tb.partner.flushed)
    board = tb.scoreboard.outbound
    split = [write for write in board.writes if len(write["bursts"]) > 1]
    mixed = [write for write in split if len({board.bursts[burst]["resp"] for burst in write["bursts"]}) > 1]
    tb.log.info("outbound writes %d, split into bursts %d, with bursts answered differently %d",
                len(board.writes), len(split), len(mixed))
    tb.log.info("covers %s", {k: v for k, v in tb.covers().items() if v})
    for text in tb.failures:
        tb.log.info("failure: %s", text)

    tb.scoreboard.errors.extend(tb.failures)
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.check_exactly_one_outcome()
    if tb.b_seen != len(tb.aw_up):
        tb.scoreboard.error(f"{len(tb.aw_up)} AXI slave writes, {tb.b_seen} responses checked")
    if len(tb.records) < drops:
        tb.scoreboard.error(f"{len(tb.records)} drops made of {drops}")
    missed = [name for name, count in hits.items() if not count]
    if missed:
        tb.scoreboard.error(f"drops never hit {missed}")
    late = [value for value in tb.dl_up_fall if value > DL_UP_FALL_MAX_CYCLES]
    if late:
        tb.scoreboard.error(f"DL_Up fell {late} cycles after LinkUp")
    if not tb.read_checks or not tb.dma_checks:
        tb.scoreboard.error("no outbound or DMA read was checked")
    tb.final_check()


@cocotb.test()
async def linkloss_by_traffic(dut):
    """Four drops under each kind of traffic alone, to tell which one stops containment."""
    tb = LinkLossTb(dut, 7104, 0)
    tb.endpoint.log.setLevel(logging.WARNING)
    for name in ("s_axi", "m_axi"):
        logging.getLogger(f"{dut._log.name}.{name}").setLevel(logging.WARNING)
    logging.getLogger("cocotb.apb_host.apb").setLevel(logging.WARNING)
    await tb.reset()
    tb.fill_endpoint(7104)
    tb.ram.write(DMA_READ_BASE, bytes((k * 7 + 3) & 0xFF for k in range(0x2_0000)))
    tb.traffic = set()
    tasks = await start_traffic(tb)
    await tb.bring_up()
    try:
        for kinds in (("write",), ("read",), ("dma_write",), ("dma_read",), ("msi",), ("write", "dma_write")):
            tb.traffic = set(kinds)
            for _ in range(4):
                tb.log.info("drop %d under %s traffic from cycle %d", len(tb.records) + 1, "+".join(kinds),
                            tb.cycle)
                await tb.run_kind("random")
        tb.traffic = set(TRAFFIC)
        await tb.wait_link_up()
        await tb.bring_up(limit=30_000)
        await tb.traffic_resumes()
    except AssertionError as exc:
        for cycle, kind, hit, note in tb.records:
            tb.log.info("drop at cycle %d: %-12s hit %s %s", cycle, kind, ",".join(hit) or "-", note)
        raise AssertionError(f"{exc}; {await tb.diagnose()}; failures {tb.failures[:8]}") from exc
    await finish(tb, tasks, 24, ())


@cocotb.test()
async def linkloss_seed_1(dut):
    """Two dozen LinkUp drops under two-way traffic, seed 7101."""
    await run_link_loss(dut, 7101)


@cocotb.test()
async def linkloss_seed_2(dut):
    """Two dozen LinkUp drops under two-way traffic, seed 7102."""
    await run_link_loss(dut, 7102)


@cocotb.test()
async def linkloss_seed_3(dut):
    """Two dozen LinkUp drops under two-way traffic, seed 7103."""
    await run_link_loss(dut, 7103)
