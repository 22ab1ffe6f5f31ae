# =============================================================================
# test_regs_ctm.py : registers, error reporting and containment
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.dllp import Dllp

from frp_env.tb import EP_BAR32, EP_BAR64
from frp_model import Config, link_control, regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import CONTAINMENT_ERRORS_MAX_CYCLES, DL_UP_FALL_MAX_CYCLES
from test_tl_env import TlTb, pattern

INTX, PME, CONTAIN, DISABLE, COR, NONFATAL, FATAL = range(7)

REQUESTER = 0x0100
MPS_DWS = Config().mps // 4
SLOW_LINK_DROP = (250, 300)


# =============================================================================
# Harness
# =============================================================================

class RegsTb(TlTb):
    """Transaction layer harness with an APB monitor and the error model."""

    def __init__(self, dut, seed=1, **args):
        super().__init__(dut, seed=seed, **args)
        self.errors = regmap.ErrorModel()
        self.firewall = regmap.Firewall()
        self.apb_log = []
        self.captured = []
        self.swallow_reads = False

        # Only writes that the model lets through are expected on the AXI master.
        inbound = self.scoreboard.inbound
        expect = inbound.link_delivered

        def delivered(raw):
            outcome = self.inbound_outcome(raw)
            if outcome == "write":
                expect(raw)
            elif outcome == "msi":
                inbound.expected.extend(tlpmod.enabled_bytes(tlpmod.decode(raw)))
        inbound.link_delivered = delivered
        self.request_filter = self._filter
        cocotb.start_soon(self._watch_apb())

    def inbound_outcome(self, raw):
        return regmap.inbound_write_outcome(self.cfg, self.firewall, raw)

    def _filter(self, raw, head):
        if head.is_cpl and head.requester_id == REQUESTER:
            self.captured.append(tlpmod.decode(raw))
            return True
        return self.swallow_reads and head.is_mem and not head.has_data

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------

    async def _watch_apb(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset:
                continue
            try:
                done = int(dut.apb_psel.value) and int(dut.apb_penable.value) \
                    and int(dut.apb_pready.value)
            except ValueError:
                continue
            if done:
                self.apb_log.append((self.cycle, int(dut.apb_pwrite.value), int(dut.apb_paddr.value),
                                     int(dut.apb_pslverr.value), int(dut.apb_prdata.value)))

    async def read_checked(self, address):
        """A read of a mapped register: no pslverr."""
        value = await self.read_reg(address)
        await self._expect_slverr(address, 0, 0)
        return value

    async def write_checked(self, address, value, strobe=0xF):
        await self.apb.write(address, value, strb=strobe)
        await self._expect_slverr(address, 1, 0)

    async def unmapped_read(self, address):
        value = await self.apb.read(address, error_expected=True)
        value = int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else value
        await self._expect_slverr(address, 0, 1)
        return value

    async def unmapped_write(self, address, value):
        await self.apb.write(address, value, error_expected=True)
        await self._expect_slverr(address, 1, 1)

    async def _expect_slverr(self, address, write, slverr):
        # The APB master returns before the edge that ends the access phase,
        # so the monitor records the transfer one edge later.
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        recent = [entry for entry in self.apb_log[-3:] if entry[1] == write and entry[2] == address]
        kind = "write" if write else "read"
        if not recent:
            self.scoreboard.error(f"APB {kind} at {address:#05x} not seen")
        elif recent[-1][3] != slverr:
            self.scoreboard.error(f"APB {kind} at {address:#05x}: pslverr {recent[-1][3]}, "
                                  f"expected {slverr}")

    async def error_state(self):
        status = await self.read_checked(0x100)
        counts = [await self.read_checked(0x180 + 4 * e) for e in range(regmap.ERRORS)]
        return status, counts

    async def write_mask(self, value):
        await self.write_checked(0x104, value)
        self.errors.mask = value

    async def write_severity(self, value):
        await self.write_checked(0x108, value)
        self.errors.severity = value & regmap.BY_NAME["ERR_SEVERITY"].writable

    async def clear_errors(self):
        """Clear status, counters, root status and the header log."""
        await self.write_checked(0x100, regmap.BY_NAME["ERR_STATUS"].clear)
        for error in range(regmap.ERRORS):
            await self.write_checked(0x180 + 4 * error, 0)
        await self.write_checked(0x10C, 0x7)
        await self.write_checked(0x110, regmap.HDR_LOG_VALID)
        self.errors.status = 0
        self.errors.counts = [0] * regmap.ERRORS

    async def check_errors(self, what):
        """Status and counters against the model, and the three output levels."""
        await self.cycles(4)
        status, counts = await self.error_state()
        problems = []
        if status != self.errors.status:
            problems.append(f"ERR_STATUS {status:#08x}, expected {self.errors.status:#08x}")
        for error, (got, want) in enumerate(zip(counts, self.errors.counts)):
            if got != want:
                problems.append(f"ERR_COUNT{error} {got}, expected {want}")
        levels = (int(self.dut.err_cor_o.value), int(self.dut.err_nonfatal_o.value),
                  int(self.dut.err_fatal_o.value))
        if levels != self.errors.levels():
            problems.append(f"err_cor/nonfatal/fatal {levels}, expected {self.errors.levels()}")
        for text in problems:
            self.scoreboard.error(f"{what}: {text}")
        self.scoreboard.checks += 1
        return not problems

    async def check_header_log(self, raw, error, what):
        control = await self.read_checked(0x110)
        want = regmap.HDR_LOG_VALID | (error << regmap.HDR_LOG_ERROR_SHIFT)
        if control != want:
            self.scoreboard.error(f"{what}: HDR_LOG_CTRL {control:#x}, expected {want:#x}")
        dws = [await self.read_checked(0x120 + 4 * k) for k in range(4)]
        expected = regmap.header_log_dws(raw)
        if dws != expected:
            self.scoreboard.error(f"{what}: header log {[f'{d:08x}' for d in dws]}, "
                                  f"expected {[f'{d:08x}' for d in expected]}")
        self.scoreboard.checks += 1

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------

    async def send_and_settle(self, raw, cycles=300):
        self.partner.send_tlp(raw)
        await self.wait_for(lambda: not self.partner.tl_queue, 5000, "TLP sent by the partner")
        await self.cycles(cycles)

    async def round_trip(self, address, size, what):
        """An outbound write and read back, and an inbound write, all correct."""
        data = pattern(address & 0xFF, size)
        self.scoreboard.axi_slave_write(address, data)
        write = await self.axi.write(address, data)
        assert write.resp == tl.AXI_OKAY, f"{what}: outbound write response {write.resp}"
        read = await self.axi.read(address, size)
        assert read.resp == tl.AXI_OKAY, f"{what}: outbound read response {read.resp}"
        assert read.data == data, f"{what}: outbound read data differs"
        self.partner.send_tlp(tlpmod.mem_write(0x7_0000 + (address & 0xF00), pattern(size, 128)))
        await self.wait_for(self.inbound_done, 20_000, f"{what}: inbound write on AXI")

    def level_rise(self, index, after):
        for cycle, levels in self.levels:
            if cycle >= after and levels[index]:
                return cycle
        return None

    def level_fall(self, index, after):
        for cycle, levels in self.levels:
            if cycle >= after and not levels[index]:
                return cycle
        return None

    def dl_up_fall_after(self, cycle):
        for when, value in self.dl_up_events:
            if when >= cycle and not value:
                return when
        return None

    def link_event_after(self, cycle, up):
        for when, event in self.lphy.link_events:
            if when >= cycle and event is up:
                return when
        return None

    def link_up_at(self, cycle):
        level = False
        for when, event in self.lphy.link_events:
            if when > cycle:
                break
            if isinstance(event, bool):
                level = event
        return level


def malformed_write(address):
    """A memory write of 129 DWs, one more than the 512-byte MPS allows."""
    return tlpmod.mem_write(address, pattern(3, 4 * (MPS_DWS + 1)), requester_id=REQUESTER)


def io_read(address, tag):
    return tlpmod.encode_request(tlpmod.FMT_3DW, tlpmod.TYPE_IO, REQUESTER, tag, address,
                                 1, 0xF, 0)


def cfg_read(register, tag):
    return tlpmod.encode_request(tlpmod.FMT_3DW, tlpmod.TYPE_CFG0, REQUESTER, tag, register,
                                 1, 0xF, 0, completer_id=0x0000)


# =============================================================================
# Register access
# =============================================================================

@cocotb.test()
async def regs_reset_values(dut):
    """Every register reads its documented reset value, and the levels are low."""
    tb = RegsTb(dut, seed=701, budget=40_000)
    await tb.reset()
    await tb.cycles(20)
    for reg in regmap.REGISTERS:
        value = await tb.read_checked(reg.offset)
        want = reg.reset
        if reg.name == "LINK_STATUS":
            # LinkUp has been low since reset, which link_idle reports.
            want |= regmap.LS_LINK_IDLE
        if value != want:
            tb.scoreboard.error(f"{reg.name} ({reg.offset:#05x}) reads {value:#010x}, "
                                f"reset {want:#010x}")
        tb.scoreboard.checks += 1
    for name in ("err_cor_o", "err_nonfatal_o", "err_fatal_o", "contain_o", "pme_o",
                 "lphy_link_disable_o", "dl_up_o", "intx_o"):
        if int(getattr(dut, name).value):
            tb.scoreboard.error(f"{name} is high after reset")
    tb.final_check()


@cocotb.test()
async def regs_write_strobes(dut):
    """Random writes under random byte strobes read back by access type."""
    tb = RegsTb(dut, seed=702, budget=80_000)
    rng = random.Random(702)
    await tb.reset()
    await tb.cycles(20)
    shadow = {reg.offset: reg.reset for reg in regmap.REGISTERS}
    shadow[0x018] |= regmap.LS_LINK_IDLE
    vc_ctrl = regmap.BY_NAME["VC_CTRL"].offset
    vc_status = regmap.BY_NAME["VC_STATUS"].offset
    for rounds in range(3):
        for reg in regmap.REGISTERS:
            value = rng.getrandbits(32)
            strobe = 0xF if rounds == 0 else rng.randrange(16)
            if reg.name == "CTRL" and (value >> 8 & 7) >= 6:
                value &= ~0x200

            # A map change while vc1_en is set gets pslverr (Register Map, section 8.1)
            if regmap.write_error(reg, shadow[reg.offset], value, strobe):
                await tb.apb.write(reg.offset, value, strb=strobe, error_expected=True)
                await tb._expect_slverr(reg.offset, 1, 1)
            else:
                await tb.write_checked(reg.offset, value, strobe)
            if reg.writable or reg.clear or reg.read_clear:
                shadow[reg.offset] = regmap.after_write(reg, shadow[reg.offset], value, strobe)

            # The link stays down, so VC_STATUS follows vc1_en alone
            shadow[vc_status] = regmap.vc_status(shadow[vc_ctrl])
            got = await tb.read_checked(reg.offset)
            if got != shadow[reg.offset]:
                tb.scoreboard.error(f"{reg.name}: wrote {value:#010x} strobe {strobe:#x}, read "
                                    f"{got:#010x}, expected {shadow[reg.offset]:#010x}")
            tb.scoreboard.checks += 1

    # each byte lane alone
    for name in ("ROOT_ID", "MEM_BASE_LO", "FW5_LIMIT_HI", "ERR_MASK", "INIT_TIMEOUT"):
        reg = regmap.BY_NAME[name]
        for lane in range(4):
            value = rng.getrandbits(32)
            await tb.write_checked(reg.offset, value, 1 << lane)
            shadow[reg.offset] = regmap.after_write(reg, shadow[reg.offset], value, 1 << lane)
            got = await tb.read_checked(reg.offset)
            if got != shadow[reg.offset]:
                tb.scoreboard.error(f"{name} lane {lane}: read {got:#010x}, "
                                    f"expected {shadow[reg.offset]:#010x}")
    tb.final_check()


@cocotb.test()
async def regs_unmapped_pslverr(dut):
    """Unmapped and unaligned addresses give pslverr, read zero and change nothing."""
    tb = RegsTb(dut, seed=703, budget=120_000)
    await tb.reset()
    await tb.cycles(20)
    for offset in regmap.unmapped_offsets():
        value = await tb.unmapped_read(offset)
        if value != 0:
            tb.scoreboard.error(f"unmapped {offset:#05x} reads {value:#010x}")
        await tb.unmapped_write(offset, 0xFFFF_FFFF)
    for reg in regmap.REGISTERS[::7]:
        for skew in (1, 2, 3):
            value = await tb.unmapped_read(reg.offset + skew)
            if value != 0:
                tb.scoreboard.error(f"unaligned {reg.offset + skew:#05x} reads {value:#010x}")
            await tb.unmapped_write(reg.offset + skew, 0xFFFF_FFFF)
    for reg in regmap.REGISTERS:
        want = reg.reset | (regmap.LS_LINK_IDLE if reg.name == "LINK_STATUS" else 0)
        value = await tb.read_checked(reg.offset)
        if value != want:
            tb.scoreboard.error(f"{reg.name} changed to {value:#010x} after unmapped writes")
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# Errors
# =============================================================================

@cocotb.test()
async def err_bad_lcrc_correctable(dut):
    """Bad LCRC: Bad TLP status, counter, err_cor_o, W1C, RC and the mask."""
    tb = RegsTb(dut, seed=711, budget=120_000)
    await tb.reset()
    await tb.bring_up()
    await tb.check_errors("after bring-up")

    tb.partner.corrupt_next_tlps = 1
    await tb.send_and_settle(tlpmod.mem_write(0x1_0000, pattern(1, 64)))
    await tb.quiesce()
    tb.errors.report(0)
    await tb.check_errors("one bad LCRC")
    control = await tb.read_checked(0x110)
    assert not control & regmap.HDR_LOG_VALID, "a data link error loaded the header log"

    # write-1-to-clear leaves the counter, a write to the counter clears it
    await tb.write_checked(0x100, 1 << 0)
    tb.errors.clear_status(1 << 0)
    await tb.check_errors("status cleared")
    await tb.write_checked(0x180, 0x1234, 0x1)
    tb.errors.counts[0] = 0
    await tb.check_errors("counter cleared")

    # masked: status and counter, no output, then unmasking raises the output
    await tb.write_mask(1 << 0)
    tb.partner.corrupt_next_tlps = 1
    await tb.send_and_settle(tlpmod.mem_write(0x1_1000, pattern(2, 64)))
    await tb.quiesce()
    tb.errors.report(0)
    await tb.check_errors("masked bad LCRC")
    await tb.write_mask(0)
    await tb.check_errors("unmasked with status set")

    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def err_bad_dllp_and_nullified(dut):
    """Bad DLLP CRC is a correctable error, a nullified TLP is counted only."""
    tb = RegsTb(dut, seed=712, budget=120_000)
    await tb.reset()
    await tb.bring_up()
    for n in range(3):
        tb.partner.send_raw_dllp(Dllp.create_ack((tb.partner.next_rcv_seq - 1) % 4096), bad_crc=True)
        await tb.cycles(100)
        tb.errors.report(1)
    await tb.check_errors("three bad DLLPs")

    await tb.clear_errors()
    tb.partner.nullify_count = 1
    await tb.send_and_settle(tlpmod.mem_write(0x1_2000, pattern(3, 64)))
    await tb.quiesce()
    tb.errors.report(22)
    await tb.check_errors("nullified TLP")
    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def err_status_clear_strobes(dut):
    """Ones written to ERR_STATUS clear only the bits of the byte lanes strobed."""
    tb = RegsTb(dut, seed=717, budget=120_000)
    await tb.reset()
    await tb.bring_up()
    await tb.check_errors("after bring-up")

    # one error in each of bytes 0, 1 and 2
    tb.partner.send_raw_dllp(Dllp.create_ack((tb.partner.next_rcv_seq - 1) % 4096), bad_crc=True)
    await tb.cycles(100)
    tb.errors.report(1)
    await tb.send_and_settle(tlpmod.mem_write(0x2_0000, pattern(6, 64), requester_id=REQUESTER,
                                              ep=True))
    tb.errors.report(12)
    tb.partner.nullify_count = 1
    await tb.send_and_settle(tlpmod.mem_write(0x1_2000, pattern(7, 64)))
    await tb.quiesce()
    tb.errors.report(22)
    await tb.check_errors("errors in three bytes")
    assert tb.errors.status == (1 << 1) | (1 << 12) | (1 << 22), \
        f"model status {tb.errors.status:#08x} before the clears"

    # all ones under each single lane and under none
    for strobe in (0x2, 0x0, 0x8, 0x1, 0x4):
        before = tb.errors.status
        await tb.write_checked(0x100, 0xFFFF_FFFF, strobe)
        tb.errors.clear_status(0xFFFF_FFFF, strobe)
        await tb.check_errors(f"ones under strobe {strobe:#x} with status {before:#08x}")
    assert tb.errors.status == 0, f"model status {tb.errors.status:#08x} after every lane"

    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def err_poisoned_write(dut):
    """Poisoned posted writes: non-fatal, never in memory, first header logged, credits back."""
    tb = RegsTb(dut, seed=713, budget=300_000)
    await tb.reset()
    await tb.bring_up()
    first = tlpmod.mem_write(0x2_0000, pattern(4, 64), requester_id=REQUESTER, ep=True)
    await tb.send_and_settle(first)
    tb.errors.report(12)
    await tb.check_errors("one poisoned write")
    await tb.check_header_log(first, 12, "poisoned write")
    assert tb.dl_up and not int(dut.contain_o.value), "a non-fatal error started containment"

    # more than the advertised posted credits, then a good write
    for n in range(70):
        tb.partner.send_tlp(tlpmod.mem_write(0x2_1000 + 0x100 * n, pattern(n, 256),
                                             requester_id=REQUESTER, ep=True))
    tb.partner.send_tlp(tlpmod.mem_write(0x3_0000, pattern(9, 256)))
    await tb.wait_for(tb.inbound_done, 40_000, "good write after the poisoned ones")
    await tb.quiesce()
    tb.errors.report(12, 70)
    await tb.check_errors("71 poisoned writes")
    await tb.check_header_log(first, 12, "header log still holds the first")
    memory = tb.ram.read(0x2_0000, 0x6000)
    assert memory == bytes(len(memory)), "a poisoned write reached memory"

    # masked
    await tb.clear_errors()
    await tb.write_mask(1 << 12)
    await tb.send_and_settle(tlpmod.mem_write(0x2_8000, pattern(5, 64), ep=True))
    tb.errors.report(12)
    await tb.check_errors("masked poisoned write")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def err_unsupported_request(dut):
    """I/O and configuration reads from below get UR completions and log UR."""
    tb = RegsTb(dut, seed=714, budget=120_000)
    await tb.reset()
    await tb.write_checked(0x014, 0x0010)
    tb.cfg.root_id = 0x0010
    await tb.bring_up()

    first = io_read(0x1000, 0x21)
    await tb.send_and_settle(first)
    await tb.wait_for(lambda: len(tb.captured) >= 1, 5000, "UR completion")
    tb.errors.report(13)
    await tb.check_errors("I/O read")
    await tb.check_header_log(first, 13, "I/O read")

    second = cfg_read(0x10, 0x22)
    await tb.send_and_settle(second)
    await tb.wait_for(lambda: len(tb.captured) >= 2, 5000, "second UR completion")
    tb.errors.report(13)
    await tb.check_errors("configuration read")
    await tb.check_header_log(first, 13, "log holds the first header")

    # re-arm: the DWs stay until the next capture
    await tb.write_checked(0x110, regmap.HDR_LOG_VALID)
    assert not await tb.read_checked(0x110) & regmap.HDR_LOG_VALID, "HDR_LOG_CTRL not re-armed"
    kept = [await tb.read_checked(0x120 + 4 * k) for k in range(4)]
    assert kept == regmap.header_log_dws(first), "header DWs changed on re-arm"
    third = cfg_read(0x14, 0x23)
    await tb.send_and_settle(third)
    await tb.wait_for(lambda: len(tb.captured) >= 3, 5000, "third UR completion")
    tb.errors.report(13)
    await tb.check_header_log(third, 13, "after re-arm")

    for request, completion in zip((first, second, third), tb.captured):
        head = tlpmod.decode(request)
        assert completion.is_cpl and not completion.has_data, f"UR answer {completion}"
        assert completion.status == tlpmod.CPL_UR, f"status {completion.status}, expected UR"
        assert completion.requester_id == REQUESTER and completion.tag == head.tag, \
            f"completion {completion.requester_id:#06x}/{completion.tag:#x} for tag {head.tag:#x}"
        assert completion.completer_id == 0x0010, \
            f"completer ID {completion.completer_id:#06x}, ROOT_ID is 0x0010"
    await tb.check_errors("three URs")
    tb.final_check()


@cocotb.test()
async def err_unexpected_completion(dut):
    """A completion with no outstanding tag is dropped and logged as non-fatal."""
    tb = RegsTb(dut, seed=715, budget=120_000)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(5)
    stray = tl.completion(0x0100, tlpmod.CPL_SC, 4, tb.cfg.root_id, 0x105, 0, bytes(4))
    responses = len(tb.s_r_last)
    await tb.send_and_settle(stray)
    tb.errors.report(14)
    await tb.check_errors("unexpected completion")
    await tb.check_header_log(stray, 14, "unexpected completion")
    assert len(tb.s_r_last) == responses, "the stray completion produced an AXI response"
    assert tb.dl_up and not int(dut.contain_o.value), "an advisory error started containment"
    read = await tb.axi.read(EP_BAR32 + 0x40, 64)
    assert read.resp == tl.AXI_OKAY and read.data == tb.endpoint_bytes(EP_BAR32 + 0x40, 64), \
        "read after the stray completion"
    tb.final_check()


@cocotb.test()
async def err_masked_fatal(dut):
    """A masked malformed TLP is recorded and counted but starts no containment."""
    tb = RegsTb(dut, seed=716, budget=120_000)
    await tb.reset()
    await tb.bring_up()
    await tb.write_mask(1 << 10)
    bad = malformed_write(0x4_0000)
    await tb.send_and_settle(bad)
    tb.errors.report(10)
    await tb.check_errors("masked malformed TLP")
    await tb.check_header_log(bad, 10, "masked malformed TLP")
    assert not int(dut.contain_o.value) and tb.dl_up, "a masked fatal error started containment"
    await tb.write_mask(0)
    await tb.check_errors("unmasked with status set")
    assert not int(dut.contain_o.value), "unmasking a set status started containment"
    await tb.round_trip(EP_BAR32 + 0x300, 96, "after the masked error")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


# =============================================================================
# Containment
# =============================================================================

async def outstanding_reads(tb, count):
    """AXI reads that the partner swallows, so they stay outstanding."""
    tb.swallow_reads = True
    start = len(tb.partner_log)
    tasks = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x1000 * n, 64)) for n in range(count)]
    await tb.wait_for(lambda: sum(1 for _, raw in tb.partner_log[start:]
                                  if tlpmod.decode(raw).is_mem
                                  and not tlpmod.decode(raw).has_data) >= count,
                      5000, "reads at the partner")
    return tasks


async def requests_in_containment(tb, what):
    """New AXI requests while contained: SLVERR before containment ends."""
    read = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x8000, 32))
    write = cocotb.start_soon(tb.axi.write(EP_BAR32 + 0x8000, bytes(32)))
    read_result = await read
    write_result = await write
    assert read_result.resp == tl.AXI_SLVERR, f"{what}: new read got {read_result.resp}"
    assert write_result.resp == tl.AXI_SLVERR, f"{what}: new write got {write_result.resp}"
    assert int(tb.dut.contain_o.value), f"{what}: new requests waited for containment to end"


async def containment_entry(tb, start, what):
    """contain_o, link-disable and DL_Up at entry; returns the cycle contain_o rose."""
    await tb.wait_for(lambda: tb.level(CONTAIN), 5000, f"{what}: contain_o")
    rise = tb.level_rise(CONTAIN, start)
    await tb.cycles(DL_UP_FALL_MAX_CYCLES + 2)
    fall = tb.dl_up_fall_after(start)
    assert fall is not None and fall - rise <= DL_UP_FALL_MAX_CYCLES, \
        f"{what}: DL_Up fell at {fall}, contain_o rose at {rise}"
    tb.log.info("%s: contain_o rose at cycle %d, DL_Up fell at %d", what, rise, fall)
    disable = tb.level_rise(DISABLE, start)
    assert disable is not None, f"{what}: link-disable did not rise"
    return rise


async def check_link_held(tb, rise, what):
    """LinkUp falls while contained, link-disable falls only with LinkUp low."""
    await tb.wait_for(lambda: tb.link_event_after(rise, False) is not None, 2000,
                      f"{what}: LinkUp low")
    down = tb.link_event_after(rise, False)
    assert tb.level_at(down, CONTAIN), f"{what}: containment ended before LinkUp fell"
    assert tb.level_at(down, DISABLE), f"{what}: link-disable fell before LinkUp"
    assert down - rise >= SLOW_LINK_DROP[0] - 10, f"{what}: LinkUp fell early"
    return down


async def check_disable_release(tb, down, what):
    await tb.wait_for(lambda: tb.level_fall(DISABLE, down) is not None, 5000,
                      f"{what}: link-disable falling")
    release = tb.level_fall(DISABLE, down)
    assert not tb.link_up_at(release - 1), f"{what}: link-disable fell with LinkUp high"


@cocotb.test()
async def ctm_malformed_auto_restart(dut):
    """Malformed TLP: fatal, header log, containment, SLVERR, slow LinkUp drop, restart."""
    tb = RegsTb(dut, seed=721, budget=200_000)
    tb.lphy.down_delay = SLOW_LINK_DROP
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(6)
    await tb.round_trip(EP_BAR32 + 0x100, 64, "before containment")
    await tb.quiesce()

    tasks = await outstanding_reads(tb, 8)
    start = tb.cycle
    bad = malformed_write(0x5_0000)
    tb.partner.send_tlp(bad)
    rise = await containment_entry(tb, start, "malformed TLP")

    # outstanding reads end in SLVERR
    for task in tasks:
        result = await task
        assert result.resp == tl.AXI_SLVERR, f"outstanding read got {result.resp}"
    last = max(cycle for cycle, _, _ in tb.s_r_last[-len(tasks):])
    tb.log.info("%d outstanding reads answered by cycle %d, %d after contain_o",
                len(tasks), last, last - rise)
    assert last - rise <= CONTAINMENT_ERRORS_MAX_CYCLES, \
        f"outstanding reads answered {last - rise} cycles after containment started"
    await requests_in_containment(tb, "malformed TLP")

    status = await tb.read_checked(0x018)
    assert status & regmap.LS_CTM_ACTIVE and not status & (regmap.LS_DL_UP | regmap.LS_CTM_WAIT), \
        f"LINK_STATUS {status:#x} in containment"
    tb.errors.report(10)
    await tb.check_errors("malformed TLP")
    await tb.check_header_log(bad, 10, "malformed TLP")

    down = await check_link_held(tb, rise, "malformed TLP")
    await tb.wait_for(lambda: not tb.level(CONTAIN), 5000, "containment end")
    await check_disable_release(tb, down, "malformed TLP")

    # restart by itself, then traffic
    tb.swallow_reads = False
    tb.tags = tl.TagModel(tb.cfg.tag10)
    await tb.bring_up(limit=20_000)
    assert (await tb.read_checked(0x018)) & 0x3F == regmap.DL_ACTIVE | regmap.LS_DL_UP, \
        "LINK_STATUS after restart"
    await tb.round_trip(EP_BAR32 + 0x200, 128, "after containment")
    assert tb.ram.read(0x5_0000, 4 * (MPS_DWS + 1)) == bytes(4 * (MPS_DWS + 1)), \
        "the malformed write reached memory"
    counts = await tb.read_checked(0x01C)
    assert counts == 1, f"CTM_COUNT {counts:#x}, expected one containment"
    await tb.write_checked(0x01C, 0, 0x1)
    assert await tb.read_checked(0x01C) == 0, "CTM_COUNT not cleared by a write"
    await tb.check_errors("after restart")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def ctm_manual_release(dut):
    """Auto-restart cleared and poisoned set fatal: containment waits for release."""
    tb = RegsTb(dut, seed=722, budget=200_000)
    tb.lphy.down_delay = SLOW_LINK_DROP
    await tb.reset()
    ctrl = regmap.BY_NAME["CTRL"].reset & ~regmap.CTRL_AUTO_RESTART
    await tb.write_checked(0x010, ctrl)
    await tb.write_severity(regmap.SEVERITY_RESET | (1 << 12))
    await tb.bring_up()
    tb.fill_endpoint(7)
    await tb.round_trip(EP_BAR32 + 0x100, 64, "before containment")
    await tb.quiesce()

    start = tb.cycle
    bad = tlpmod.mem_write(0x6_0000, pattern(8, 64), requester_id=REQUESTER, ep=True)
    tb.partner.send_tlp(bad)
    rise = await containment_entry(tb, start, "fatal poisoned write")
    await requests_in_containment(tb, "fatal poisoned write")
    tb.errors.report(12)
    await tb.check_errors("fatal poisoned write")
    down = await check_link_held(tb, rise, "fatal poisoned write")

    # drained and LinkUp low: it waits
    await tb.cycles(3000)
    status = await tb.read_checked(0x018)
    assert status & regmap.LS_CTM_ACTIVE and status & regmap.LS_CTM_WAIT, \
        f"LINK_STATUS {status:#x} while waiting for release"
    assert int(dut.contain_o.value) and not tb.dl_up, "containment ended without release"

    await tb.write_checked(0x010, ctrl | regmap.CTRL_RELEASE)
    await tb.wait_for(lambda: not tb.level(CONTAIN), 200, "containment end after release")
    await check_disable_release(tb, down, "fatal poisoned write")
    tb.tags = tl.TagModel(tb.cfg.tag10)
    await tb.bring_up(limit=20_000)
    await tb.round_trip(EP_BAR32 + 0x200, 64, "after release")
    assert await tb.read_checked(0x010) == ctrl, "CTRL changed by the release write"
    assert tb.ram.read(0x6_0000, 64) == bytes(64), "the poisoned write reached memory"
    await tb.write_checked(0x100, 1 << 12)
    tb.errors.clear_status(1 << 12)
    await tb.check_errors("status cleared")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def ctm_surprise_down_masked(dut):
    """Surprise Down starts containment even while masked."""
    tb = RegsTb(dut, seed=723, budget=120_000)
    await tb.reset()
    await tb.write_mask(1 << 6)
    await tb.bring_up()
    start = tb.cycle
    tb.lphy.drop_link(300)
    await tb.wait_for(lambda: tb.level(CONTAIN), 100, "contain_o on Surprise Down")
    tb.errors.report(6)
    await tb.check_errors("masked Surprise Down")
    await tb.wait_for(lambda: not tb.level(CONTAIN), 5000, "containment end")
    tb.tags = tl.TagModel(tb.cfg.tag10)
    await tb.bring_up(limit=20_000)
    counts = await tb.read_checked(0x01C)
    assert counts & 0xFFFF == 1, f"CTM_COUNT {counts:#x}"
    assert tb.level_rise(CONTAIN, start) is not None
    await tb.round_trip(EP_BAR32 + 0x400, 64, "after Surprise Down")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


# =============================================================================
# Timers
# =============================================================================

@cocotb.test()
async def timer_completion_timeout(dut):
    """CPL_TIMEOUT of 2 ticks: a swallowed read gets SLVERR after about 2048 cycles."""
    tb = RegsTb(dut, seed=731, budget=120_000)
    await tb.reset()
    ticks = 2
    await tb.write_checked(0x034, ticks)
    await tb.bring_up()
    tb.swallow_reads = True
    start = tb.cycle
    result = await tb.axi.read(EP_BAR32 + 0x100, 64)
    took = tb.cycle - start
    assert result.resp == tl.AXI_SLVERR, f"timed-out read got {result.resp}"
    low = (ticks - 1) * tl.TICK_CYCLES
    high = (ticks + 1) * tl.TICK_CYCLES + 512
    assert low <= took <= high, f"timeout after {took} cycles, expected {low} to {high}"
    tb.log.info("completion timeout after %d cycles with CPL_TIMEOUT %d", took, ticks)
    tb.errors.report(15)
    await tb.check_errors("completion timeout")
    tb.swallow_reads = False
    tb.tags = tl.TagModel(tb.cfg.tag10)
    tb.fill_endpoint(8)
    read = await tb.axi.read(EP_BAR32 + 0x200, 64)
    assert read.resp == tl.AXI_OKAY and read.data == tb.endpoint_bytes(EP_BAR32 + 0x200, 64)
    tb.final_check()


@cocotb.test()
async def timer_replay_timeout(dut):
    """REPLAY_TIMEOUT of 200 cycles: a TLP left unacknowledged is replayed before 1024."""
    tb = RegsTb(dut, seed=732, budget=120_000)
    await tb.reset()
    timeout = 200
    await tb.write_checked(0x024, timeout)
    await tb.bring_up()
    await tb.quiesce()
    tb.partner.ack_extra_delay = 3000
    first = len(tb.tx_tlps)
    data = pattern(2, 64)
    tb.scoreboard.axi_slave_write(EP_BAR32 + 0x500, data)
    write = await tb.axi.write(EP_BAR32 + 0x500, data)
    assert write.resp == tl.AXI_OKAY
    await tb.wait_for(lambda: tb.partner.stats["rx_tlp_duplicate"] >= 1, 3000, "replayed TLP")
    sent = tb.tx_tlps[first:]
    seq = sent[0][1]
    times = [cycle for cycle, dw in sent if dw == seq]
    assert len(times) >= 2, "replay not seen on the LPHY"
    gap = times[1] - times[0]
    assert timeout <= gap < 1024, f"replay {gap} cycles after the first send, timeout {timeout}"
    tb.log.info("replay %d cycles after the first send with REPLAY_TIMEOUT %d", gap, timeout)
    tb.partner.ack_extra_delay = 0
    await tb.quiesce()
    status, counts = await tb.error_state()
    assert status & (1 << 2) and counts[2] >= 1, f"REPLAY_TO not recorded: {status:#x} {counts[2]}"
    assert int(dut.err_cor_o.value), "err_cor_o low after a replay timeout"
    tb.scoreboard.check_outbound_writes()
    tb.final_check()


# =============================================================================
# Firewall, MSI window and INTx status
# =============================================================================

FW_WINDOWS = (
    (1, 0x10_0000, 0x10_FFFF, 0x7),   # read and write
    (2, 0x20_0000, 0x20_3FFF, 0x5),   # write only
    (3, 0x30_0000, 0x30_0FFF, 0x3),   # read only
)


@cocotb.test()
async def firewall_windows(dut):
    """Windows 1 to 3 with window 0 off: misses are dropped or answered UR."""
    tb = RegsTb(dut, seed=741, budget=200_000)
    await tb.reset()
    for index, base, limit, control in FW_WINDOWS:
        await tb.set_firewall(index, base, limit, control)
        tb.firewall.program(index, base, limit, control)
    await tb.write_checked(0x210, 0)
    tb.firewall.program(0, 0, (1 << 64) - 1, 0)
    await tb.bring_up()
    tb.ram.write(0, pattern(12, 1 << 22))

    writes = [
        (0x10_0100, 256),   # inside window 1
        (0x20_1000, 512),   # inside window 2
        (0x50_0000, 64),    # outside every window
        (0x30_0000, 64),    # window 3 does not allow writes
        (0x20_3F00, 256),   # last page of window 2
        (0x20_4000, 64),    # first page past window 2
        (0x10_8000, 4),     # inside window 1
    ]
    before = {address: tb.ram.read(address, size) for address, size in writes}
    misses = 0
    first_miss = None
    for n, (address, size) in enumerate(writes):
        raw = tlpmod.mem_write(address, pattern(40 + n, size), requester_id=REQUESTER)
        if not tb.firewall.allows(address, size, write=True):
            misses += 1
            first_miss = first_miss or raw
        await tb.send_and_settle(raw, 200)
    await tb.wait_for(tb.inbound_done, 20_000, "allowed writes on AXI")
    for n, (address, size) in enumerate(writes):
        got = tb.ram.read(address, size)
        if tb.firewall.allows(address, size, write=True):
            assert got == pattern(40 + n, size), f"allowed write at {address:#x} not in memory"
        else:
            assert got == before[address], f"write at {address:#x} passed the firewall"
    tb.errors.report(13, misses)
    await tb.check_errors("write misses")
    await tb.check_header_log(first_miss, 13, "first write miss")

    reads = [(0x10_0200, 64), (0x20_0000, 64), (0x30_0100, 128), (0x60_0000, 32)]
    tags = []
    for n, (address, size) in enumerate(reads):
        tag = 0x40 + n
        tb.partner.send_tlp(tl.mem_read(address, size, REQUESTER, tag))
        tags.append(tag)
        await tb.wait_for(lambda: any(c.tag == tag for c in tb.captured), 5000,
                          f"completion of the read at {address:#x}")
        completions = [c for c in tb.captured if c.tag == tag]
        if tb.firewall.allows(address, size, write=False):
            assert all(c.status == tlpmod.CPL_SC for c in completions)
            await tb.wait_for(lambda: sum(len(c.data) for c in tb.captured if c.tag == tag)
                              >= size, 5000, "read data")
            data = b"".join(c.data for c in tb.captured if c.tag == tag)[:size]
            assert data == tb.ram.read(address, size), f"read at {address:#x}: data differs"
        else:
            assert len(completions) == 1 and completions[0].status == tlpmod.CPL_UR \
                and not completions[0].has_data, f"read miss at {address:#x}: {completions}"
            tb.errors.report(13)
    await tb.check_errors("read misses")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def msi_window_programmed(dut):
    """A programmed MSI window: a write in it waits for the B of earlier writes."""
    tb = RegsTb(dut, seed=742, budget=120_000)
    await tb.reset()
    msi_base, msi_limit = 0x60_0000, 0x60_0FFF
    await tb.set_msi_window(msi_base, msi_limit)
    await tb.bring_up()
    for round_index in range(3):
        tb.hold_b(True)
        first_b = len(tb.m_b)
        first_aw = len(tb.m_aw)
        tb.partner.send_tlp(tlpmod.mem_write(0x8_0000 + 0x1000 * round_index, pattern(round_index, 512)))
        tb.partner.send_tlp(tlpmod.mem_write(msi_base + 4 * round_index, bytes([round_index + 1]) * 4))
        await tb.wait_for(lambda: len(tb.m_aw) > first_aw and not tb.partner.tl_queue, 5000,
                          "data write on AXI")
        await tb.cycles(300)
        early = [aw for aw in tb.m_aw[first_aw:] if msi_base <= aw[1] <= msi_limit]
        assert not early, f"MSI issued at cycle {early[0][0]} before the data write's B"
        tb.hold_b(False)
        await tb.wait_for(lambda: any(msi_base <= aw[1] <= msi_limit for aw in tb.m_aw[first_aw:]),
                          5000, "MSI write on AXI")
        msi_cycle = [aw[0] for aw in tb.m_aw[first_aw:] if msi_base <= aw[1] <= msi_limit][0]
        assert tb.m_b[first_b] < msi_cycle, "MSI issued before the earlier B"
        await tb.wait_for(lambda: len(tb.m_b) == len(tb.m_aw), 5000, "every B response")
    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def intx_status_register(dut):
    """INTX_STATUS follows the INTx messages and ignores writes."""
    tb = RegsTb(dut, seed=743, budget=100_000)
    await tb.reset()
    await tb.bring_up()
    expected = 0
    for pin, assert_pin in ((1, True), (3, True), (1, False), (0, True)):
        code = (tl.MSG_ASSERT_INTA if assert_pin else tl.MSG_DEASSERT_INTA) + pin
        expected = expected | (1 << pin) if assert_pin else expected & ~(1 << pin)
        tb.partner.send_tlp(tl.message(code, tl.MSG_ROUTE_LOCAL))
        await tb.wait_for(lambda: int(dut.intx_o.value) == expected, 5000, f"intx_o {expected:#x}")
        assert await tb.read_checked(0x118) == expected, "INTX_STATUS differs from intx_o"
        await tb.write_checked(0x118, ~expected & 0xF)
        assert await tb.read_checked(0x118) == expected, "a write changed INTX_STATUS"
    tb.scoreboard.checks += 1
    tb.final_check()


# =============================================================================
# Control and data link timers
# =============================================================================

@cocotb.test()
async def ctrl_retrain_request(dut):
    """CTRL.retrain pulses lphy_retrain_o for one cycle in DL_Active only."""
    tb = RegsTb(dut, seed=751, budget=60_000)
    await tb.reset()
    ctrl = regmap.BY_NAME["CTRL"].reset
    await tb.write_checked(0x010, ctrl | regmap.CTRL_RETRAIN)
    await tb.cycles(20)
    assert not tb.retrain_pulses, "retrain requested with the link down"
    await tb.bring_up()
    await tb.write_checked(0x010, ctrl | regmap.CTRL_RETRAIN)
    await tb.wait_for(lambda: tb.retrain_pulses, 50, "lphy_retrain_o after the CTRL write")
    await tb.cycles(10)
    assert len(tb.retrain_pulses) == 1, f"lphy_retrain_o high in cycles {tb.retrain_pulses}"
    assert await tb.read_checked(0x010) == ctrl, "CTRL.retrain reads back as 1"
    await tb.cycles(200)
    assert tb.dl_up, "DL_Up fell across the retrain"
    tb.fill_endpoint(10)
    await tb.round_trip(EP_BAR32 + 0x600, 64, "after the retrain")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def timer_ack_latency(dut):
    """ACK_LATENCY of 32 cycles: the Ack for a lone TLP comes before the default 128."""
    tb = RegsTb(dut, seed=752, budget=60_000)
    await tb.reset()
    latency = 32
    await tb.write_checked(0x020, latency)
    await tb.bring_up()
    acks = []
    receive = tb.partner._receive_acknak

    def spy(dllp):
        acks.append((tb.cycle, dllp.type.name))
        receive(dllp)
    tb.partner._receive_acknak = spy
    samples = []
    for n in range(3):
        await tb.quiesce()
        await tb.cycles(300)
        ends = len(tb.rx_tlp_ends)
        first = len(acks)
        tb.partner.send_tlp(tlpmod.mem_write(0x9_0000 + 0x100 * n, pattern(n, 32)))
        await tb.wait_for(lambda: len(tb.rx_tlp_ends) > ends and len(acks) > first
                          and acks[-1][0] > tb.rx_tlp_ends[ends], 2000, "Ack for the TLP")
        ack = [cycle for cycle, kind in acks[first:] if cycle > tb.rx_tlp_ends[ends]][0]
        samples.append(ack - tb.rx_tlp_ends[ends])
    tb.log.info("Ack after %s cycles with ACK_LATENCY %d", samples, latency)
    assert all(latency <= gap < 128 for gap in samples), \
        f"Ack {samples} cycles after the TLP with ACK_LATENCY {latency}"
    await tb.wait_for(tb.inbound_done, 10_000, "inbound writes on AXI")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def timer_init_timeout(dut):
    """INIT_TIMEOUT of 3000 cycles: a retrain, then link-disable, when the partner's InitFC never arrives."""
    tb = RegsTb(dut, seed=753, budget=80_000)
    await tb.reset()
    timeout = 3000
    await tb.write_checked(0x02C, timeout)
    tb.partner.tx_filter = lambda packet, partner: [] if packet.kind == "dllp" else [packet]
    tb.lphy.start_link(20)
    await tb.wait_for(lambda: tb.level_rise(DISABLE, tb.link_event_after(0, True) or tb.cycle) is not None,
                      4 * timeout, "link-disable after the second DL_Init timeout")
    await tb.cycles(2)
    model = link_control.pin_schedule(timeout, tb.lphy.link_events, tb.dl_up_events, tb.cycle)
    expected = link_control.pin_events(model)
    up = tb.link_event_after(0, True)
    seen = sorted([(cycle, link_control.RETRAIN) for cycle in tb.lphy.retrain_requests]
                  + [(cycle, link_control.DISABLE) for cycle, event in tb.lphy.link_events
                     if event == "disable" and cycle > up])
    tb.log.info("retrain and link-disable %s cycles after LinkUp with INIT_TIMEOUT %d",
                [cycle - up for cycle, _ in seen], timeout)
    assert seen == expected, f"retrain and link-disable at {seen}, model {expected}"
    for _ in range(model.error_count()):
        tb.errors.report(link_control.ERR_INIT_TO)
    await tb.check_errors("DL_Init timeout")
    tb.partner.tx_filter = None
    await tb.bring_up(limit=20_000)
    tb.fill_endpoint(11)
    await tb.round_trip(EP_BAR32 + 0x700, 64, "after the DL_Init timeout")
    tb.scoreboard.check_inbound_writes()
    tb.final_check()


@cocotb.test()
async def outbound_window_offset(dut):
    """A moved memory window with MEM_OFFSET reaches the endpoint, misses get DECERR."""
    tb = RegsTb(dut, seed=754, budget=80_000)
    await tb.reset()
    base, limit, offset = 0x7000_0000, 0x7FFF_FFFF, 0x1000_0000
    for register, value in ((0x040, base), (0x044, 0), (0x048, limit), (0x04C, 0),
                            (0x050, offset), (0x054, 0)):
        await tb.write_checked(register, value)
    await tb.bring_up()
    tb.fill_endpoint(12)
    address = EP_BAR32 - offset + 0x400
    data = pattern(13, 256)
    write = await tb.axi.write(address, data)
    assert write.resp == tl.AXI_OKAY, f"write in the moved window got {write.resp}"
    await tb.wait_for(lambda: any(tlpmod.decode(raw).has_data for _, raw in tb.partner_log),
                      5000, "write TLP at the partner")
    await tb.quiesce()
    sent = [hex(tlpmod.decode(raw).address) for _, raw in tb.partner_log
            if tlpmod.decode(raw).is_mem and tlpmod.decode(raw).has_data]
    assert tb.endpoint_bytes(EP_BAR32 + 0x400, 256) == data, \
        f"AXI write at {address:#x} not at {EP_BAR32 + 0x400:#x}, TLPs at {sent}"
    read = await tb.axi.read(address, 256)
    assert read.resp == tl.AXI_OKAY and read.data == data, "read in the moved window"
    sent = len(tb.partner_log)
    for outside in (limit + 1, EP_BAR64, base - 0x1000):
        result = await tb.axi.read(outside, 64)
        assert result.resp == tl.AXI_DECERR, f"read at {outside:#x} got {result.resp}"
    assert len(tb.partner_log) == sent, "a request outside every window reached the link"
    tb.scoreboard.checks += 1
    tb.final_check()
