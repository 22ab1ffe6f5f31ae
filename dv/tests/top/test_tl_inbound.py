# =============================================================================
# test_tl_inbound.py : DMA writes and reads from the partner to AXI memory
# =============================================================================

import cocotb

from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import WRITE_TO_AXI_MAX_CYCLES
from test_tl_env import TlTb, pattern, record

REQUESTER = 0x0100
SIZES = (1, 2, 3, 4, 5, 8, 60, 64, 65, 100, 128, 129, 255, 256, 300, 511, 512)


def split_at_pages(address, data, limit=512):
    """Requests of at most limit bytes of whole DWs that do not cross 4 KiB."""
    out = []
    while data:
        room = min(limit - address % 4, 4096 - address % 4096)
        out.append((address, data[:room]))
        address += room
        data = data[room:]
    return out


class ReadCapture:
    """Completions for the partner's own reads, by tag."""

    def __init__(self, tb):
        self.tb = tb
        self.by_tag = {}
        self.requests = {}
        self.next_tag = 0
        tb.request_filter = self.take

    def take(self, raw, head):
        # a locked read is answered with CplLk, which decodes as a Cpl
        if raw[0] & 0x1F == tlpmod.TYPE_CPL | 1:
            raw = bytes([raw[0] & ~1]) + raw[1:]
            head = tlpmod.decode(raw)
        if head.is_cpl and head.requester_id == REQUESTER:
            self.by_tag.setdefault(head.tag, []).append(raw)
            return True
        return False

    def send(self, address, length, attr=0):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % 256
        raw = tl.mem_read(address, length, REQUESTER, tag, attr=attr)
        self.requests[tag] = tlpmod.decode(raw)
        self.by_tag.pop(tag, None)
        self.tb.partner.send_tlp(raw)
        return tag

    def done(self, tag):
        request = self.requests[tag]
        got = sum(4 * tlpmod.decode(raw).dw_length - (tlpmod.decode(raw).lower_address & 3)
                  for raw in self.by_tag.get(tag, []))
        return got >= len(tlpmod.requested_bytes(request))

    def check(self, tag):
        request = self.requests[tag]
        tl.check_completions(self.tb.cfg, request, self.by_tag.get(tag, []), self.tb.ram.read)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def inbound_write_sizes(dut):
    """DMA writes of every size and start offset reach AXI memory, split at 4 KiB."""
    tb = TlTb(dut, seed=501, budget=400_000)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    for n in range(300):
        size = SIZES[n % len(SIZES)] if n < 200 else rng.randint(1, 4096)
        address = 0x10_0000 + rng.randrange(0, 0x8_0000) + (n % 128)
        if n % 11 == 0:
            address = (address | 0xFFF) - rng.randrange(64)
        for part_address, part in split_at_pages(address, pattern(n, size)):
            tb.partner.send_tlp(tlpmod.mem_write(part_address, part))
    await tb.wait_for(tb.inbound_done, 200_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def inbound_read_sizes(dut):
    """DMA reads of every size and offset: completions on the RCB and MPS, data, BC, LA."""
    tb = TlTb(dut, seed=502, budget=600_000)
    rng = tb.rng
    await tb.reset()
    await tb.bring_up()
    tb.ram.write(0, pattern(11, 1 << 21))
    capture = ReadCapture(tb)
    checked = 0
    for n in range(256):
        size = SIZES[n % len(SIZES)] if n < 128 else rng.choice((1024, 2048, 4096, rng.randint(1, 4096)))
        address = 0x4_0000 + rng.randrange(0, 0x10_0000) + (n % 128)
        address -= address % 4096 + size - 4096 if address % 4096 + size > 4096 else 0
        first_ar = len(tb.m_ar)
        tag = capture.send(address, size)
        await tb.wait_for(lambda: capture.done(tag), 20_000, f"completions of read {n}")
        capture.check(tag)
        covered = []
        for _, ar_address, length, size_code in tb.m_ar[first_ar:]:
            covered.extend(tl.axi_read_bytes(ar_address, length + 1, size_code))
        need = tlpmod.requested_bytes(capture.requests[tag])
        if not set(need) <= set(covered):
            tb.rules.append(f"read {address:#x}+{size}: AR bursts do not cover the request")
        checked += 1
    tb.scoreboard.checks += checked
    await tb.quiesce()
    tb.final_check()


@cocotb.test()
async def inbound_write_latency(dut):
    """An inbound write from its last DW on the LPHY to AWVALID."""
    tb = TlTb(dut, seed=503, slave_backpressure=False, axi_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    samples = []
    for n in range(8):
        await tb.quiesce()
        await tb.cycles(200)
        first_end = len(tb.rx_tlp_ends)
        first_aw = len(tb.m_awvalid_rise)
        tb.partner.send_tlp(tlpmod.mem_write(0x2_0000 + 0x100 * n, pattern(n, 64 * (n % 4 + 1))))
        await tb.wait_for(lambda: len(tb.m_awvalid_rise) > first_aw, 2000, "AWVALID")
        assert len(tb.rx_tlp_ends) == first_end + 1, "expected exactly one TLP on the LPHY"
        samples.append(tb.m_awvalid_rise[first_aw] - tb.rx_tlp_ends[first_end])
    worst = max(samples)
    record(tb, "write_to_axi_cycles", worst, "cycles", f"<= {WRITE_TO_AXI_MAX_CYCLES}")
    tb.log.info("inbound write latency samples %s", samples)
    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()
    assert worst <= WRITE_TO_AXI_MAX_CYCLES, \
        f"inbound write took {worst} cycles to AWVALID, target {WRITE_TO_AXI_MAX_CYCLES}"
