# =============================================================================
# test_tl_review.py : failing cases of the plan review, at the top level
# =============================================================================

import cocotb

from frp_env.lphy import DLLP, TLP, Packet
from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import CONTAINMENT_ERRORS_MAX_CYCLES
from test_tl_env import TlTb, pattern, record
from test_tl_inbound import REQUESTER, ReadCapture

EP_ID = 0x0100


def held_reads(tb):
    """Keep the partner's memory reads instead of answering them."""
    held = []

    def take(raw, head):
        if head.is_mem and not head.has_data:
            held.append((tb.cycle, head))
            return True
        return False
    tb.request_filter = take
    return held


async def fill_ring_behind_b(tb, write_address, seed, base=EP_BAR32):
    """256 reads of 128 bytes held at the partner behind an inbound write whose B is held.

    Together they reserve the whole 32 KiB ring. The held reads and the
    (address, task) of each AXI read are returned.
    """
    tb.hold_b(True)
    tb.partner.send_tlp(tlpmod.mem_write(write_address, pattern(seed, 128)))
    await tb.wait_for(lambda: tb.m_aw, 5000, "the inbound write on AXI")
    held = held_reads(tb)
    tasks = []
    for n in range(256):
        address = base + 0x80 * n
        tasks.append((address, cocotb.start_soon(tb.axi.read(address, 128))))
    await tb.wait_for(lambda: len(held) >= 256, 20_000, "256 reads at the partner")
    return held, tasks


def answer(tb, head, chunk=64, ep_last=False):
    for raw in tl.completions_for_read(head, tb.endpoint_bytes, EP_ID, chunk=chunk, ep_last=ep_last):
        tb.partner.send_tlp(raw)


# =============================================================================
# Review case 1: full receive buffers, duplicates and bad LCRC
# =============================================================================

@cocotb.test()
async def rx_full_duplicates_bad_lcrc(dut):
    """Posted buffer full with the AXI master held, then duplicates and bad LCRCs."""
    tb = TlTb(dut, seed=801, budget=300_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    tb.hold_writes(True)

    # the block's Acks are lost, so the partner replays TLPs already accepted,
    # and every third replayed TLP gets a bad LCRC
    state = {"bad": 0}

    def drop_acks(packet, p):
        if packet.kind == DLLP and packet.data[0] == 0x00:
            return []
        return [packet]

    def corrupt_replays(packet, p):
        if packet.kind == TLP and packet.note != "bad LCRC" and p.replay_queue \
                and p.stats["tx_tlp_replayed"] % 3 == 0:
            data = bytearray(packet.data)
            data[-1] ^= 0x04
            state["bad"] += 1
            return [Packet(TLP, bytes(data), note="bad LCRC")]
        if packet.kind == DLLP:
            return p._dllp_faults(packet)
        return [packet]
    partner.rx_filter = drop_acks
    before = await tb.error_counts()
    for n in range(100):
        partner.send_tlp(tlpmod.mem_write(0x5_0000 + 256 * n, pattern(n, 256)))
    await tb.cycles(3000)
    assert partner.tl_queue, "the block took every write: the buffer never filled"
    partner.tx_filter = corrupt_replays
    await tb.wait_for(lambda: partner.stats["tx_tlp_replayed"] >= 60 and state["bad"], 40_000, "replays")
    partner.tx_filter = None
    partner.rx_filter = None
    await tb.cycles(2000)
    tb.hold_writes(False)
    await tb.wait_for(tb.inbound_done, 100_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    after = await tb.error_counts()
    assert after[tl.ERR_RX_OVERFLOW] == before[tl.ERR_RX_OVERFLOW], "receiver overflow reported"
    assert after[tl.ERR_DUP_TLP] > before[tl.ERR_DUP_TLP], "no duplicate was counted"
    assert state["bad"] and after[tl.ERR_BAD_TLP] > before[tl.ERR_BAD_TLP], "no bad TLP was counted"
    for n in range(100):
        assert tb.ram.read(0x5_0000 + 256 * n, 256) == pattern(n, 256), f"write {n} overwritten"
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Review case 2: completion bit errors and tiny completions
# =============================================================================

@cocotb.test()
async def completion_bit_errors(dut):
    """Split completions with bit errors in Byte Count, Lower Address and Tag."""
    tb = TlTb(dut, seed=802, budget=400_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(21)
    fields = (6, 7, 11, 10)
    state = {"n": 0}

    def spoil(packet, p):
        if packet.kind == TLP and len(packet.data) > 16 and packet.data[4] & 0x1F == tlpmod.TYPE_CPL \
                and p.rng.random() < 0.2 and packet.note != "replay":
            data = bytearray(packet.data)
            data[4 + fields[state["n"] % 4]] ^= 1 << p.rng.randrange(8)
            state["n"] += 1
            return [Packet(TLP, bytes(data), note="field error")]
        if packet.kind == DLLP:
            return p._dllp_faults(packet)
        return [packet]
    partner.tx_filter = spoil
    tasks = []
    for n in range(120):
        size = tb.rng.choice((64, 128, 256, 512, 1000, 2048))
        address = EP_BAR32 + tb.rng.randrange(0, 0xF0000) + tb.rng.randrange(128)
        tasks.append((address, size, cocotb.start_soon(tb.axi.read(address, size))))
    for address, size, task in tasks:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, size), f"read {address:#x}+{size}: data differs"
    partner.tx_filter = None
    assert state["n"] >= 10, "too few completions were spoiled"
    counts = await tb.error_counts()
    assert counts[tl.ERR_UNEXP_CPL] == 0, "a spoiled completion reached the tracker"
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def one_dw_completions_256_reads(dut):
    """256 one-DW reads answered back to back, four completions per beat."""
    tb = TlTb(dut, seed=803, budget=300_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(23)
    held = held_reads(tb)
    tasks = []
    for n in range(256):
        address = EP_BAR32 + 0x40 * n + 4 * (n % 16)
        tasks.append((address, cocotb.start_soon(tb.axi.read(address, 4))))
    await tb.wait_for(lambda: len(held) == 256, 50_000, "256 reads at the partner")
    tb.request_filter = None
    for _, head in held:
        answer(tb, head)
    for address, task in tasks:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, 4), f"read {address:#x}: data differs"
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Review case 3: poisoned last completion as the timeout expires
# =============================================================================

@cocotb.test()
async def poisoned_completion_at_timeout(dut):
    """The last completion of a split read arrives poisoned as its timeout expires."""
    tb = TlTb(dut, seed=804, budget=900_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(25)
    await tb.set_ctrl(tag10=False)
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 2)
    await tb.write_reg(tl.REG_QUARANTINE, 1)
    held = held_reads(tb)

    # calibration: how long an unanswered read takes to time out
    first = len(tb.s_ar)
    result = await tb.axi.read(EP_BAR32, 256)
    assert result.resp == tl.AXI_SLVERR, "an unanswered read did not time out with SLVERR"
    timeout = tb.s_r_last[-1][0] - tb.s_ar[first][0]
    tb.log.info("completion timeout seen after %d cycles", timeout)

    before = await tb.error_counts()
    reads = 0
    for delta in range(-24, 25, 2):
        first_ar = len(tb.s_ar)
        first_held = len(held)
        task = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x1000, 256))
        await tb.wait_for(lambda: len(held) > first_held, 2000, "the read at the partner")
        head = held[-1][1]
        parts = tl.completions_for_read(head, tb.endpoint_bytes, EP_ID, chunk=64, ep_last=True)
        for raw in parts[:-1]:
            tb.partner.send_tlp(raw)
        ar_cycle = tb.s_ar[first_ar][0]
        await tb.wait_for(lambda: not tb.partner.tl_queue, 2000, "the first completions sent")
        # aim the poisoned completion's arrival at the expiry, less the
        # receive latency of about 14 cycles
        await tb.wait_for(lambda: tb.cycle >= ar_cycle + timeout + delta - 14, timeout + 100, "aim")
        tb.partner.send_tlp(parts[-1])
        result = await task
        assert result.resp == tl.AXI_SLVERR, f"delta {delta}: response {result.resp}, expected SLVERR"
        reads += 1

        # the index is reused at once by normal reads, which must be unharmed
        tb.request_filter = None
        for n in range(4):
            address = EP_BAR32 + 0x2000 + 0x100 * n
            check = await tb.axi.read(address, 64)
            assert check.resp == tl.AXI_OKAY and check.data == tb.endpoint_bytes(address, 64), \
                f"delta {delta}: a later read got wrong data or an error"
        held = held_reads(tb)
    after = await tb.error_counts()
    timeouts = after[tl.ERR_CPL_TIMEOUT] - before[tl.ERR_CPL_TIMEOUT]
    poisoned = after[tl.ERR_POISONED] - before[tl.ERR_POISONED]
    tb.log.info("%d racing reads: %d timeouts, %d poisoned", reads, timeouts, poisoned)
    assert 0 < timeouts <= reads and poisoned > 0, "the sweep never crossed the expiry"
    tb.check_exactly_one_outcome()
    tb.final_check()


# =============================================================================
# Review case 4: poisoned writes and unsupported requests
# =============================================================================

@cocotb.test()
async def poisoned_and_unsupported_flood(dut):
    """200 poisoned writes and 100 unsupported requests, then full-rate traffic."""
    tb = TlTb(dut, seed=805, budget=600_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    capture = ReadCapture(tb)
    requests = {}
    for n in range(300):
        if n % 3 != 2:
            partner.send_tlp(tlpmod.mem_write(0x6_0000 + 256 * (n % 64), pattern(n, 256), ep=True))
        else:
            tag = len(requests)
            kind = (tlpmod.TYPE_IO, tlpmod.TYPE_CFG0, 0b00001)[tag % 3]
            fmt = tlpmod.FMT_3DW
            raw = tlpmod.encode_request(fmt, kind, REQUESTER, tag, 0x100 + 4 * tag, 1, 0xF, 0)
            requests[tag] = raw
            partner.send_tlp(raw)
    for n in range(600):
        partner.send_tlp(tlpmod.mem_write(0x8_0000 + 256 * n, pattern(n + 900, 256)))
    await tb.wait_for(tb.inbound_done, 200_000, "normal writes on AXI")
    try:
        await tb.wait_for(lambda: len(capture.by_tag) >= len(requests), 20_000, "UR completions")
    except AssertionError:
        missing = sorted(set(requests) - set(capture.by_tag))
        repeated = sorted(tag for tag, got in capture.by_tag.items() if len(got) > 1)
        others = [raw[:12].hex() for _, raw in tb.partner_log
                  if tlpmod.decode(raw).tag not in capture.by_tag][:3]
        raise AssertionError(f"UR completions: no answer for tags {missing[:12]}, "
                             f"several for {repeated[:12]}, other TLPs {others}") from None
    for tag, raw in requests.items():
        got = capture.by_tag.get(tag, [])
        assert len(got) == 1, f"request {tag}: {len(got)} completions"
        head = tlpmod.decode(got[0])
        assert head.status == tlpmod.CPL_UR and not head.has_data, f"request {tag}: status {head.status}"
        assert head.completer_id == tb.cfg.root_id and head.byte_count in (0, 4), \
            f"request {tag}: completer {head.completer_id:#x}, byte count {head.byte_count}"
    tb.scoreboard.check_inbound_writes()
    for n in range(64):
        assert tb.ram.read(0x6_0000 + 256 * n, 256) == bytes(256), "a poisoned write reached memory"
    counts = await tb.error_counts()
    assert counts[tl.ERR_POISONED] > 0 and counts[tl.ERR_UR] > 0
    assert counts[tl.ERR_RX_OVERFLOW] == 0
    await tb.quiesce()
    tb.final_check()


# =============================================================================
# Review case 5: NP credits withheld past the completion timeout
# =============================================================================

async def np_credits_withheld(dut, seed, tag10):
    tb = TlTb(dut, seed=seed, budget=900_000,
              credits={FC_P: (64, 512), FC_NP: (1, 1), FC_CPL: (0, 0)})
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(27)
    await tb.set_ctrl(tag10=tag10)
    await tb.write_reg(tl.REG_CPL_TIMEOUT, 2)

    # withhold NP credit returns and the completion of the first read
    return_credits = partner._return_credits
    state = {"withhold": True}

    def gated():
        if state["withhold"]:
            keep = [item for item in partner.credit_returns if item[1] == FC_NP]
            partner.credit_returns = type(partner.credit_returns)(
                item for item in partner.credit_returns if item[1] != FC_NP)
            return_credits()
            partner.credit_returns.extend(keep)
        else:
            return_credits()
    partner._return_credits = gated
    held = held_reads(tb)
    tasks = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x100 * n, 128)) for n in range(20)]
    for task in tasks:
        assert (await task).resp == tl.AXI_SLVERR, "a read held for credits did not time out"
    assert len(held) == 1, f"{len(held)} reads left the block with one NP credit"
    stale = held[0][1]

    # release the credits: the cancelled reads must not be sent
    state["withhold"] = False
    await tb.cycles(3000)
    assert len(held) == 1, "a cancelled read was sent after the credits returned"

    # reuse the stale index, then deliver the stale completion
    tb.request_filter = None
    before = await tb.error_counts()
    if not tag10:
        answer(tb, stale)
    reused = None
    for n in range(600 if tag10 else 20):
        address = EP_BAR32 + 0x8000 + 0x80 * (n % 256)
        first = len(tb.partner_log)
        result = await tb.axi.read(address, 128)
        assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(address, 128), \
            f"read {n} after the release got wrong data or an error"
        tags = [tlpmod.decode(raw).tag for _, raw in tb.partner_log[first:]
                if tlpmod.decode(raw).is_mem and not tlpmod.decode(raw).has_data]
        if tag10 and any(t & 0xFF == stale.tag & 0xFF for t in tags):
            reused = n
            break
    if tag10:
        assert reused is not None, "the stale index was never reused"
        answer(tb, stale)
        address = EP_BAR32 + 0x9000
        result = await tb.axi.read(address, 256)
        assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(address, 256)
    await tb.cycles(500)
    after = await tb.error_counts()
    assert after[tl.ERR_UNEXP_CPL] > before[tl.ERR_UNEXP_CPL], "the stale completion was not unexpected"
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def np_credits_withheld_tag8(dut):
    """NP credits withheld past the completion timeout, 8-bit tags."""
    await np_credits_withheld(dut, 806, False)


@cocotb.test()
async def np_credits_withheld_tag10(dut):
    """NP credits withheld past the completion timeout, 10-bit tags."""
    await np_credits_withheld(dut, 807, True)


# =============================================================================
# Review case 6: firewall miss ahead of a completion and a read
# =============================================================================

@cocotb.test()
async def firewall_miss_ordering(dut):
    """A write outside every window, then a completion for a core's read and a DMA read."""
    tb = TlTb(dut, seed=808, budget=200_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(29)
    tb.ram.write(0, pattern(31, 0x10_0000))
    await tb.set_firewall(0, 0, 0x00FF_FFFF, 0x7)
    held = held_reads(tb)
    task = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x300, 512))
    await tb.wait_for(lambda: held, 5000, "the core's read at the partner")
    before = await tb.error_counts()
    tb.partner.send_tlp(tlpmod.mem_write(0x4000_0000, pattern(1, 256)))
    for _, head in held:
        answer(tb, head)
    capture = ReadCapture(tb)
    tag = capture.send(0x1000, 256)
    result = await task
    assert result.resp == tl.AXI_OKAY and result.data == tb.endpoint_bytes(EP_BAR32 + 0x300, 512)
    await tb.wait_for(lambda: capture.done(tag), 5000, "the DMA read's completion")
    capture.check(tag)
    after = await tb.error_counts()
    assert after[tl.ERR_UR] > before[tl.ERR_UR], "the firewall miss was not reported"
    await tb.quiesce()
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# Review case 8: slow B responses, MSI and read fences
# =============================================================================

@cocotb.test()
async def slow_b_msi_and_read_fence(dut):
    """A fabric with slow B: no MSI and no read AR before earlier writes have their B."""
    tb = TlTb(dut, seed=809, budget=400_000)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    tb.ram.write(0, pattern(33, 0x20_0000))
    await tb.set_msi_window(0x00F0_0000, 0x00F0_FFFF)

    def slow_b():
        while True:
            for _ in range(rng.randint(50, 400)):
                yield True
            for _ in range(rng.randint(1, 20)):
                yield False
    tb.ram.write_if.b_channel.set_pause_generator(slow_b())
    capture = ReadCapture(tb)
    posted_bursts = {"count": 0}
    read_fence = {}

    def bursts_before(address):
        for tag, (ar_address, count) in list(read_fence.items()):
            if ar_address <= address < ar_address + 4096:
                return count
        return 0
    tb.read_bursts_before = bursts_before
    tags = []
    for n in range(120):
        choice = n % 4
        if choice == 3:
            tb.partner.send_tlp(tlpmod.mem_write(0x00F0_0000 + 4 * n, (n).to_bytes(4, "little")))
            posted_bursts["count"] += 1
        elif choice == 2:
            address = 0x1000 * (n % 200) + 0x40 * (n % 7)
            read_fence[n] = (address & ~0xFFF, posted_bursts["count"])
            tags.append(capture.send(address, 256))
        else:
            address = 0x10_0000 + 0x200 * n
            tb.partner.send_tlp(tlpmod.mem_write(address, pattern(n, 512)))
            posted_bursts["count"] += tl.write_bursts(address, 512)
    writes = [n for n in range(120) if n % 4 in (0, 1)]
    msis = [n for n in range(120) if n % 4 == 3]
    bursts = posted_bursts["count"]
    try:
        await tb.wait_for(lambda: len(tb.m_b) >= bursts and not tb.partner.tl_queue, 100_000,
                          "inbound writes on AXI")
    except AssertionError:
        raise AssertionError(f"inbound writes stopped: {len(tb.m_aw)} AW, {len(tb.m_b)} B "
                             f"of {bursts}, {len(tb.m_ar)} AR") from None
    for tag in tags:
        await tb.wait_for(lambda: capture.done(tag), 20_000, "DMA read completions")
        capture.check(tag)

    # MSI writes are not in the harness's write order model, so memory is
    # compared here
    for n in writes:
        assert tb.ram.read(0x10_0000 + 0x200 * n, 512) == pattern(n, 512), f"write {n} differs"
    for n in msis:
        assert tb.ram.read(0x00F0_0000 + 4 * n, 4) == n.to_bytes(4, "little"), f"MSI {n} differs"
    assert len(tb.m_aw) == bursts, f"{len(tb.m_aw)} AW bursts for {bursts} expected"

    await tb.quiesce()
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# Review case 9: 256 reads outstanding at LinkUp loss
# =============================================================================

@cocotb.test()
async def containment_256_reads(dut):
    """All 256 reads of mixed lengths outstanding, LinkUp lost: all answered within 512 cycles."""
    tb = TlTb(dut, seed=810, budget=300_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    held = held_reads(tb)
    tasks = []
    for n in range(256):
        # narrow 32-byte beats keep the completion space of 256 reads within
        # the ring while the R beats owed reach the 448 limit
        beats = (1, 1, 2, 1, 4, 1, 1, 3)[n % 8]
        tasks.append(cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x1000 * (n % 200) + 0x80 * (n % 8),
                                                   32 * beats, size=5)))
    for _ in range(20_000):
        if len(tb.s_ar) >= 256:
            break
        await tb.cycles(1)
    await tb.cycles(500)
    accepted = len(tb.s_ar)
    answered = len(tb.s_r_last)
    outstanding = accepted - answered
    tb.log.info("%d reads accepted, %d answered, %d outstanding, %d at the partner",
                accepted, answered, outstanding, len(held))
    tb.lphy.drop_link(2000)
    for task in tasks:
        result = await task
        assert result.resp == tl.AXI_SLVERR, f"read answered {result.resp} after LinkUp loss"
    await tb.cycles(2)
    cycles = tb.s_r_last[-1][0] - tb.lphy.last_fall
    record(tb, "containment_error_cycles", cycles, "cycles", f"<= {CONTAINMENT_ERRORS_MAX_CYCLES}")
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.bring_up(limit=60_000)
    tb.final_check()
    assert accepted == 256 and answered == 0, \
        f"{accepted} of 256 reads accepted and {answered} answered at the LinkUp loss, " \
        f"so {outstanding} outstanding"
    assert cycles <= CONTAINMENT_ERRORS_MAX_CYCLES, \
        f"last error response {cycles} cycles after LinkUp fell, target {CONTAINMENT_ERRORS_MAX_CYCLES}"
