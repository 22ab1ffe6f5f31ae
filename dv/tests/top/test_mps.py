# =============================================================================
# test_mps.py : Max_Payload_Size setting, limits and Length check
# =============================================================================

import random

import cocotb

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import discard, regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import mps_code
from frp_model.outbound import write_spans
from test_tl_closure import clear_counters, error_counts, model_outcomes
from test_tl_env import TlTb, pattern
from test_tl_inbound import REQUESTER, ReadCapture, split_at_pages

INTX, PME, CONTAIN, DISABLE, COR, NONFATAL, FATAL = range(7)

REG_VERSION = regmap.BY_NAME["VERSION"].offset
REG_HDR_LOG_CTRL = regmap.BY_NAME["HDR_LOG_CTRL"].offset
REG_HDR_LOG_DW0 = regmap.BY_NAME["HDR_LOG_DW0"].offset
REG_SEVERITY = regmap.BY_NAME["ERR_SEVERITY"].offset
ERR_FCPE = 9

# partners at the smallest advertisement of their MPS
MPS128_CREDITS = {FC_P: (1, 8), FC_NP: (1, 1), FC_CPL: (1, 8)}
MPS256_CREDITS = {FC_P: (1, 16), FC_NP: (1, 1), FC_CPL: (0, 0)}
MISMATCH_CREDITS = {FC_P: (4, 16), FC_NP: (4, 4), FC_CPL: (4, 16)}

WRITE_REGION = 0x0                 # endpoint offsets written by the AXI slave
READ_REGION = 0x8_0000             # endpoint offsets only read
FILL_SEED = 21
RAM_BASE = 0x40_0000
RAM_SIZE = 0x10_0000


def ctrl_with_mps(size):
    return (tl.CTRL_RESET & ~regmap.CTRL_MPS_MASK) | mps_code(size) << regmap.CTRL_MPS_SHIFT


async def set_mps(tb, size):
    """The MPS setting, written before the link comes up."""
    await tb.write_reg(tl.REG_CTRL, ctrl_with_mps(size))
    tb.cfg.mps = size
    tb.endpoint.pcie_cap.max_payload_size = mps_code(size)
    tb.partner.max_payload = size


def write_heads(tb, first):
    heads = [tlpmod.decode(raw) for _, raw in tb.partner_log[first:]]
    return [head for head in heads if head.is_mem and head.has_data]


def carried(heads):
    return sum(len(tlpmod.enabled_bytes(head)) for head in heads)


def header_fields(head):
    return head.address, head.dw_length, head.first_be, head.last_be


# =============================================================================
# Traffic
# =============================================================================

class MemoryMirror:
    """AXI master memory as the partner's writes leave it, in arrival order."""

    def __init__(self, tb, seed):
        self.image = bytearray(pattern(seed, RAM_SIZE))
        tb.ram.write(RAM_BASE, bytes(self.image))

    def write(self, address, data):
        offset = address - RAM_BASE
        self.image[offset:offset + len(data)] = data

    def snapshot(self, address, length):
        offset = address - RAM_BASE
        data = bytes(self.image[offset:offset + length])
        return lambda start, count: data[start - address:start - address + count]


async def outbound_writes(tb, seed, count, sizes, mismatches):
    """AXI writes one at a time, each TLP's geometry against the model's split."""
    rng = random.Random(seed)
    limit = tb.cfg.posted_limit
    for n in range(count):
        size = sizes[n % len(sizes)]
        base = EP_BAR64 if n % 4 == 3 else EP_BAR32
        start = base + WRITE_REGION + 0x2000 * (n % 32) + rng.randrange(0, 0x1000)
        data = pattern(seed + n, size)
        want = [discard.byte_enables(a, b) for a, b in write_spans(start, start + size, limit)]
        first = len(tb.partner_log)
        tb.scoreboard.axi_slave_write(start, data)
        result = await tb.axi.write(start, data)
        assert result.resp == tl.AXI_OKAY, f"write {start:#x}+{size}: response {result.resp}"
        await tb.wait_for(lambda: carried(write_heads(tb, first)) >= size, 20_000,
                          f"the {len(want)} TLPs of write {start:#x}+{size}")
        got = [header_fields(head) for head in write_heads(tb, first)]
        if got != want:
            mismatches.append(f"write {start:#x}+{size}: TLPs {got[:6]}, model {want[:6]}")


async def outbound_reads(tb, seed, count, answers):
    """AXI reads of endpoint memory that no write touches."""
    rng = random.Random(seed)
    fill = pattern(FILL_SEED, 1 << 20)
    for n in range(count):
        size = rng.choice((4, 64, 200, 512, 1024, 2048))
        offset = READ_REGION + rng.randrange(0, 0x7_0000)
        result = await tb.axi.read(EP_BAR32 + offset, size)
        answers.append((offset, size, result.resp, result.data == fill[offset:offset + size]))


async def inbound_traffic(tb, seed, count, capture, reads):
    """Partner writes of at most its MPS and reads of up to 1 KiB, with their expected data."""
    # Each write takes a page of its own, so that no write sent after a read
    # can change what the read expects, posted writes being free to pass it.
    rng = random.Random(seed)
    mirror = MemoryMirror(tb, seed)
    mps = tb.cfg.mps
    pages = RAM_SIZE // 0x1000
    written = []
    for n in range(count):
        if n % 3 == 2:
            length = rng.choice((4, 100, 128, 256, 512, 1024))
            page = rng.choice(written + [pages - 1 - n % 16])
            address = RAM_BASE + 0x1000 * page + rng.randrange(0, 64)
            length = min(length, 0x1000 - address % 0x1000)
            tag = capture.send(address, length)
            reads.append((tag, mirror.snapshot(address, length)))
        else:
            length = rng.randint(1, 2 * mps)
            page = len(written)
            written.append(page)
            address = RAM_BASE + 0x1000 * page + rng.randrange(0, 0x800)
            data = pattern(seed + n, length)
            mirror.write(address, data)
            for part_address, part in split_at_pages(address, data, limit=mps):
                tb.partner.send_tlp(tlpmod.mem_write(part_address, part, requester_id=REQUESTER))
        await tb.cycles(rng.randint(0, 30))


def check_reads(tb, capture, reads):
    for tag, memory in reads:
        request = capture.requests[tag]
        try:
            tl.check_completions(tb.cfg, request, capture.by_tag.get(tag, []), memory)
        except tl.RuleError as exc:
            tb.scoreboard.error(str(exc))
    tb.scoreboard.checks += len(reads)


async def both_ways(tb, seed, write_sizes, writes=40, reads=20, inbound=90):
    tb.fill_endpoint(FILL_SEED)
    capture = ReadCapture(tb)
    mismatches = []
    answers = []
    partner_reads = []
    tasks = [cocotb.start_soon(outbound_writes(tb, seed, writes, write_sizes, mismatches)),
             cocotb.start_soon(outbound_reads(tb, seed + 1, reads, answers)),
             cocotb.start_soon(inbound_traffic(tb, seed + 2, inbound, capture, partner_reads))]
    await tb.wait_for(lambda: all(task.done() for task in tasks), 400_000, "traffic both ways")
    for task in tasks:
        task.result()
    await tb.wait_for(lambda: all(capture.done(tag) for tag, _ in partner_reads), 50_000,
                      "completions of the partner's reads")
    await tb.wait_for(tb.inbound_done, 50_000, "inbound writes on AXI")
    await tb.quiesce()
    await tb.cycles(200)

    assert not mismatches, "; ".join(mismatches[:4])
    bad = [answer for answer in answers if answer[2] != tl.AXI_OKAY or not answer[3]]
    assert not bad, f"AXI reads with a wrong response or data (offset, size, resp, data): {bad[:4]}"
    check_reads(tb, capture, partner_reads)
    tb.scoreboard.check_outbound_writes()
    tb.scoreboard.check_inbound_writes()
    for address, value in tb.scoreboard.mirror.items():
        if tb.endpoint_bytes(address, 1)[0] != value:
            raise AssertionError(f"endpoint memory at {address:#x} differs from the model")
    tb.check_exactly_one_outcome()


async def no_errors(tb, what):
    status = await tb.read_reg(tl.REG_ERR_STATUS)
    counts = await error_counts(tb)
    assert status == 0, f"{what}: ERR_STATUS {status:#x}, counts {counts}"
    assert counts[ERR_FCPE] == 0, f"{what}: FCPE counted {counts[ERR_FCPE]}"
    risen = [cycle for cycle, levels in tb.levels if levels[CONTAIN]]
    assert not risen, f"{what}: containment at cycle {risen[0]}"


# =============================================================================
# Partners of 128-byte and 256-byte MPS
# =============================================================================

WRITE_SIZES = (1, 4, 60, 128, 129, 255, 256, 300, 512, 700, 1024, 2048)


async def small_mps_partner(dut, seed, mps, credits):
    tb = TlTb(dut, seed=seed, budget=500_000, credits=credits, credit_return_delay=20)
    await tb.reset()
    await set_mps(tb, mps)
    await tb.bring_up()
    assert tb.cfg.posted_limit == mps, "the model's posted limit differs from the partner's MPS"
    await both_ways(tb, seed, WRITE_SIZES)
    await no_errors(tb, f"{mps}-byte partner")
    tb.final_check()


@cocotb.test()
async def mps_128_partner(dut):
    """MPS 128 with a partner at 1 PH, 8 PD, 1 CplH, 8 CplD: TLPs of 128 bytes at most, no FCPE."""
    await small_mps_partner(dut, 3401, 128, MPS128_CREDITS)


@cocotb.test()
async def mps_256_partner(dut):
    """MPS 256 with a partner at 1 PH, 16 PD: writes split at 256 bytes, data both ways, no FCPE."""
    await small_mps_partner(dut, 3402, 256, MPS256_CREDITS)


# =============================================================================
# MPS above what the partner's credits carry
# =============================================================================

@cocotb.test()
async def mps_512_credits_256(dut):
    """MPS 512 with 16 posted and 16 completion data credits: TLPs of 256 bytes, no hang, no error."""
    tb = TlTb(dut, seed=3403, budget=500_000, credits=MISMATCH_CREDITS, credit_return_delay=20)
    await tb.reset()
    tb.endpoint.pcie_cap.max_payload_size = mps_code(256)
    tb.partner.max_payload = 256
    await tb.bring_up()
    assert tb.cfg.mps == 512 and tb.cfg.posted_limit == 256 and tb.cfg.cpl_limit == 256, \
        "the model's limits for the misconfiguration are not 256 bytes"
    ctrl = await tb.read_reg(tl.REG_CTRL)
    assert regmap.ctrl_mps(ctrl) == 512, f"CTRL {ctrl:#010x} does not hold MPS 512"
    await both_ways(tb, 3403, (512, 513, 600, 1024, 1536, 2048, 4096, 768), inbound=60)
    await no_errors(tb, "MPS 512 with 16 data credits")
    tb.final_check()


@cocotb.test()
async def mps_512_credits_31(dut):
    """MPS 512 with 31 posted and 31 completion data credits, the top of the 256-byte row: TLPs of 256 bytes."""
    credits = {FC_P: (4, 31), FC_NP: (4, 4), FC_CPL: (4, 31)}
    tb = TlTb(dut, seed=3404, budget=500_000, credits=credits, credit_return_delay=20)
    await tb.reset()
    tb.endpoint.pcie_cap.max_payload_size = mps_code(256)
    tb.partner.max_payload = 256
    await tb.bring_up()
    assert tb.cfg.mps == 512 and tb.cfg.posted_limit == 256 and tb.cfg.cpl_limit == 256, \
        "the model's limits for 31 data credits are not 256 bytes"
    await both_ways(tb, 3404, (512, 513, 1024, 2048, 768), inbound=40)
    await no_errors(tb, "MPS 512 with 31 data credits")
    tb.final_check()


# =============================================================================
# Received TLP longer than the MPS setting
# =============================================================================

async def malformed_outcomes(tb):
    """Malformed made non-fatal and its count cleared.

    The returned list collects the model's outcome of every write the
    partner sends, and a write the model finds Malformed is kept from the
    scoreboard.
    """
    await tb.write_reg(REG_SEVERITY, regmap.SEVERITY_RESET & ~(1 << tl.ERR_MALFORMED))
    await clear_counters(tb)
    return model_outcomes(tb, regmap.Firewall(), "malformed")


async def over_mps(dut, seed, mps):
    tb = TlTb(dut, seed=seed, budget=200_000)
    await tb.reset()
    await set_mps(tb, mps)
    await tb.bring_up()
    outcomes = await malformed_outcomes(tb)

    base = 0x8_0000
    sizes = [mps, mps + 4, mps - 4, 2 * mps, 4, 512, mps + 1, mps]
    sent = []
    for n, size in enumerate(sizes):
        address = base + 0x1000 * n + 0x100 + (3 if size == mps + 1 else 0)
        data = pattern(seed + n, size)
        raw = tlpmod.mem_write(address, data, requester_id=REQUESTER)
        tb.ram.write(address, bytes(size))
        sent.append((address, data, raw))
        tb.partner.send_tlp(raw)
    await tb.wait_for(lambda: len(outcomes) == len(sizes), 20_000, "the writes on the link")
    await tb.quiesce()
    await tb.cycles(500)

    over = [raw for (_, _, raw), outcome in zip(sent, outcomes) if outcome == "malformed"]
    assert over, "no write longer than the setting, so the case tests nothing"
    counts = await error_counts(tb)
    status = await tb.read_reg(tl.REG_ERR_STATUS)
    log = await tb.read_reg(REG_HDR_LOG_CTRL)
    dws = [await tb.read_reg(REG_HDR_LOG_DW0 + 4 * k) for k in range(4)]
    want = regmap.header_log_dws(over[0])
    malformed = counts[tl.ERR_MALFORMED]
    assert malformed == len(over), \
        f"MPS {mps}: MALFORMED counted {malformed} for {len(over)} writes longer than MPS"
    assert status == 1 << tl.ERR_MALFORMED, f"MPS {mps}: ERR_STATUS {status:#x}"
    assert log & regmap.HDR_LOG_VALID and \
        (log & regmap.HDR_LOG_ERROR_MASK) >> regmap.HDR_LOG_ERROR_SHIFT == tl.ERR_MALFORMED, \
        f"MPS {mps}: HDR_LOG_CTRL {log:#x}"
    assert dws == want, f"MPS {mps}: header log {[hex(d) for d in dws]}, model {[hex(d) for d in want]}"
    for (address, data, raw), outcome in zip(sent, outcomes):
        expected = bytes(len(data)) if outcome == "malformed" else data
        assert tb.ram.read(address, len(data)) == expected, \
            f"MPS {mps}: memory at {address:#x}+{len(data)} after a {outcome} write"
    assert tb.dl_up and not tb.level(CONTAIN), "the non-fatal Malformed TLPs took the link down"
    await tb.wait_for(tb.inbound_done, 20_000, "the legal writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def malformed_over_mps_128(dut):
    """MPS 128: writes of 33 DWs and more are Malformed (status, exact count, header log)."""
    await over_mps(dut, 3404, 128)


@cocotb.test()
async def malformed_over_mps_256(dut):
    """MPS 256: writes of 65 DWs and more are Malformed, 256 bytes pass."""
    await over_mps(dut, 3405, 256)


# =============================================================================
# Register
# =============================================================================

@cocotb.test()
async def mps_register(dut):
    """CTRL resets to MPS 512, takes codes 0 to 2, keeps its value on codes 3 to 7; VERSION."""
    tb = TlTb(dut, seed=3406, budget=40_000)
    await tb.reset()
    await tb.cycles(20)
    reg = regmap.BY_NAME["CTRL"]
    errors = []
    version = await tb.read_reg(REG_VERSION)
    if version != regmap.BY_NAME["VERSION"].reset:
        errors.append(f"VERSION {version:#010x}, model {regmap.BY_NAME['VERSION'].reset:#010x}")
    value = await tb.read_reg(reg.offset)
    if value != reg.reset:
        errors.append(f"CTRL {value:#010x} after reset, model {reg.reset:#010x}")
    assert regmap.ctrl_mps(reg.reset) == 512, "the model's CTRL reset is not MPS 512"

    rng = random.Random(3406)
    shadow = value
    codes = [1, 0, 2, 3, 0, 7, 1, 4, 5, 6, 2, 3] + [rng.randrange(8) for _ in range(20)]
    for n, code in enumerate(codes):
        other = rng.getrandbits(6) | (rng.randrange(6) << 8)
        write = other | code << regmap.CTRL_MPS_SHIFT
        strobe = 0xF if n < 12 else rng.choice((0xF, 0x2, 0xD, 0x3))
        await tb.apb.write(reg.offset, write, strb=strobe)
        shadow = regmap.after_write(reg, shadow, write, strobe)
        got = await tb.read_reg(reg.offset)
        if got != shadow:
            errors.append(f"CTRL write {write:#010x} strobe {strobe:#x} (MPS code {code}): read "
                          f"{got:#010x}, model {shadow:#010x}")
            shadow = got
        tb.scoreboard.checks += 1
    assert not errors, "; ".join(errors[:6])
    tb.final_check()
