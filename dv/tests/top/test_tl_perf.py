# =============================================================================
# test_tl_perf.py : posted-write throughput in both directions
# =============================================================================

import cocotb

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR64
from frp_model import tlp as tlpmod
from frp_model.config import THROUGHPUT_MIN, THROUGHPUT_UNDER_ERRORS_MIN, link_tlp_rate
from test_tl_env import TlTb, pattern, record

PAYLOAD = 256
HEADER_DWS = 4
INBOUND_BASE = 0x1_0000_0000
LARGE_CREDITS = {FC_P: (127, 2047), FC_NP: (32, 32), FC_CPL: (0, 0)}
ERROR_RATE = 0.001
CREDIT_BATCH = 32


class Stream:
    """256-byte posted writes both ways, queued ahead so neither side waits."""

    def __init__(self, tb):
        self.tb = tb
        self.out_sent = 0
        self.in_sent = 0

    def queue_outbound(self, count):
        tb = self.tb
        for _ in range(count):
            n = self.out_sent
            address = EP_BAR64 + (n * PAYLOAD) % 0x8_0000
            data = pattern(n, PAYLOAD)
            tb.scoreboard.axi_slave_write(address, data)
            tb.axi.init_write(address, data)
            self.out_sent += 1

    def queue_inbound(self, count):
        for _ in range(count):
            n = self.in_sent
            self.tb.partner.send_tlp(tlpmod.mem_write(INBOUND_BASE + (n * PAYLOAD) % 0x40_0000,
                                                      pattern(n + 7, PAYLOAD)))
            self.in_sent += 1

    def top_up(self):
        outbound, _ = self.counts()
        if self.out_sent - outbound < 400:
            self.queue_outbound(200)
        if len(self.tb.partner.tl_queue) < 400:
            self.queue_inbound(200)

    def counts(self):
        tb = self.tb
        outbound = sum(1 for _, raw in tb.partner_log if raw[0] >> 5 & 0b010 and raw[0] & 0x1F == 0)
        return outbound, len(tb.m_aw)

    async def measure(self, tlps):
        """TLP rates of both directions over the next tlps TLPs each, per cycle."""
        tb = self.tb
        out0, in0 = self.counts()
        beats0 = tb.lphy.rx_beats
        sent0 = tb.partner.stats["tx_tlp"]
        start = tb.cycle
        await tb.wait_for(lambda: min(c - b for c, b in zip(self.counts(), (out0, in0))) >= tlps,
                          60 * tlps, "throughput window")
        out1, in1 = self.counts()
        cycles = tb.cycle - start
        tb.log.info("window: %d receive beats, %d TLPs sent by the partner in %d cycles",
                    tb.lphy.rx_beats - beats0, tb.partner.stats["tx_tlp"] - sent0, cycles)
        return (out1 - out0) / cycles, (in1 - in0) / cycles, cycles


async def start(dut, seed):
    tb = TlTb(dut, seed=seed, budget=2_000_000, slave_backpressure=False,
              axi_backpressure=False, credits=LARGE_CREDITS)
    has_credit = tb.partner._tx_has_credit

    def counted(fc_type, hdr, data):
        granted = has_credit(fc_type, hdr, data)
        if not granted:
            tb.pin_stats[f"partner_credit_wait_{fc_type}"] += 1
        return granted
    tb.partner._tx_has_credit = counted

    # return credits in batches so the partner sends one UpdateFC per batch,
    # as a partner with an UpdateFC timer does, instead of one per TLP
    return_credits = tb.partner._return_credits

    def batched():
        if tb.partner.cycle % CREDIT_BATCH == 0:
            return_credits()
    tb.partner._return_credits = batched
    await tb.reset()
    await tb.bring_up()
    stream = Stream(tb)
    stream.queue_outbound(600)
    stream.queue_inbound(600)
    await tb.wait_for(lambda: min(stream.counts()) >= 200, 20_000, "traffic running")
    return tb, stream


async def finish(tb):
    await tb.wait_for(tb.inbound_done, 200_000, "inbound writes on AXI")
    await tb.axi.write_if.wait()
    await tb.quiesce(200_000)
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


async def steady(tb, stream, tlps):
    """Keep the queues full while measuring."""
    measure = cocotb.start_soon(stream.measure(tlps))
    while not measure.done():
        stream.top_up()
        await tb.cycles(100)
    return measure.result()


@cocotb.test()
async def throughput_both_ways(dut):
    """256-byte posted writes both ways, no stalls: at least 95% of the link TLP rate."""
    tb, stream = await start(dut, 701)
    out_rate, in_rate, cycles = await steady(tb, stream, 2000)
    link = link_tlp_rate(PAYLOAD, HEADER_DWS)
    share = min(out_rate, in_rate) / link
    tb.log.info("outbound %.4f, inbound %.4f TLP per cycle over %d cycles, link %.4f, pins %s",
                out_rate, in_rate, cycles, link, dict(tb.pin_stats))
    tb.log.info("partner %s, rx beats %d", dict(tb.partner.stats), tb.lphy.rx_beats)
    record(tb, "throughput_share", f"{share:.3f}", "of the link TLP rate",
           f">= {THROUGHPUT_MIN}; outbound {out_rate / link:.3f}, inbound {in_rate / link:.3f}")
    await finish(tb)
    assert share >= THROUGHPUT_MIN, f"throughput {share:.3f} of the link rate, target {THROUGHPUT_MIN}"


@cocotb.test()
async def throughput_under_errors(dut):
    """One bad LCRC TLP and one corrupted DLLP per thousand each way: 85% of error-free."""
    tb, stream = await start(dut, 702)
    clean_out, clean_in, _ = await steady(tb, stream, 1500)
    partner = tb.partner
    partner.tlp_error_rate = ERROR_RATE
    partner.dllp_error_rate = ERROR_RATE
    partner.rx_tlp_error_rate = ERROR_RATE
    partner.rx_dllp_error_rate = ERROR_RATE
    noisy_out, noisy_in, cycles = await steady(tb, stream, 5000)
    partner.tlp_error_rate = partner.dllp_error_rate = 0.0
    partner.rx_tlp_error_rate = partner.rx_dllp_error_rate = 0.0
    stats = partner.stats
    ratio = min(noisy_out / clean_out, noisy_in / clean_in)
    tb.log.info("clean %.4f/%.4f, with errors %.4f/%.4f TLP per cycle over %d cycles, stats %s",
                clean_out, clean_in, noisy_out, noisy_in, cycles, dict(stats))
    record(tb, "throughput_under_errors", f"{ratio:.3f}", "of the error-free rate",
           f">= {THROUGHPUT_UNDER_ERRORS_MIN}; outbound {noisy_out / clean_out:.3f}, "
           f"inbound {noisy_in / clean_in:.3f}")
    await finish(tb)
    assert stats["tx_tlp_corrupted"] and stats["rx_tlp_corrupted"], "no TLP error was injected"
    assert ratio >= THROUGHPUT_UNDER_ERRORS_MIN, \
        f"throughput under errors {ratio:.3f} of error-free, target {THROUGHPUT_UNDER_ERRORS_MIN}"
