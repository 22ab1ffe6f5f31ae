# =============================================================================
# test_crs.py : completions with retry status at the top level
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.tb import EP_BAR32
from frp_model import outcomes, regmap
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model.config import Config
from test_regs_ctm import RegsTb
from test_tl_review import EP_ID

CFG = Config()
CTRL = regmap.BY_NAME["CTRL"].offset
STATUS = 0x100
HDR_LOG_CTRL = regmap.BY_NAME["HDR_LOG_CTRL"].offset
HDR_LOG_DW0 = regmap.BY_NAME["HDR_LOG_DW0"].offset
ERR_CPL_UR_CA = outcomes.ERR_CPL_UR_CA
STRAY_TAG = 0x005

TYPE0_BUS = CFG.secondary_bus
TYPE1_BUS = 3
MEMORY_ADDRESS = EP_BAR32 + 0x3440
READ_SIZE = 64
SPLIT_ADDRESS = EP_BAR32 + 0x5000
SPLIT_SIZE = 256
CHUNK = 64
OUTSTANDING_ADDRESS = EP_BAR32 + 0x6000
OUTSTANDING_READS = 6
OUTSTANDING_SIZE = 128

STATUS_NAME = {tlpmod.CPL_SC: "SC", tlpmod.CPL_UR: "UR", tlpmod.CPL_CRS: "CRS",
               tlpmod.CPL_CA: "CA"}
REQUEST_TYPE = {"cfg0": tlpmod.TYPE_CFG0, "cfg1": tlpmod.TYPE_CFG1, "io": tlpmod.TYPE_IO,
                "mem": tlpmod.TYPE_MEM}


def dw_bytes(address):
    return bytes((address * 7 + 13 * k + 0x5A) & 0xFF for k in range(4))


def memory_bytes(address, length):
    return bytes((address + k) * 29 & 0xFF for k in range(length))


# =============================================================================
# Harness
# =============================================================================

class CrsTb(RegsTb):
    """The register harness with a partner that answers with a chosen status."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed=seed, budget=150_000)
        self.status = {}
        self.answered = []
        self.held = None
        self.header_log = regmap.HeaderLog()
        self.r_beats = []
        own = self.request_filter

        def answer(raw, head):
            kind = next((name for name, value in REQUEST_TYPE.items() if value == head.kind), None)
            if kind == "mem" and not head.has_data and self.held is not None:
                self.held.append(head)
                return True
            if kind is None or kind not in self.status or (kind == "mem" and head.has_data):
                return own(raw, head)
            status = self.status[kind]
            if kind == "mem":
                wanted = tlpmod.requested_bytes(head)
                if status == tlpmod.CPL_SC:
                    self.answered.append((head.tag, status, memory_bytes(wanted[0], len(wanted)),
                                          None))
                    for completion in tl.completions_for_read(head, memory_bytes, EP_ID):
                        self.partner.send_tlp(completion)
                else:
                    completion = tl.completion(EP_ID, status, len(wanted), head.requester_id,
                                               head.tag, wanted[0] & 0x7F)
                    self.answered.append((head.tag, status, b"", completion))
                    self.send_final(completion)
                return True
            data = b""
            if status == tlpmod.CPL_SC and not head.has_data:
                data = dw_bytes(head.completer_id << 12 | head.address)
            completion = tl.completion(EP_ID, status, 4, head.requester_id, head.tag, 0, data)
            self.answered.append((head.tag, status, data, completion))
            self.send_final(completion)
            return True
        self.request_filter = answer
        cocotb.start_soon(self._watch_r())

    async def _watch_r(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            try:
                if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
                    self.r_beats.append((int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value)))
            except ValueError:
                continue

    def send_final(self, completion):
        """A completion without SC ends its request, so its tag is no longer outstanding."""
        head = tlpmod.decode(completion)
        self.partner.send_tlp(completion)
        if head.status != tlpmod.CPL_SC:
            self.tags.retired(head.tag)

    def beat_responses(self, since, arid):
        return [resp for rid, resp in self.r_beats[since:] if rid == arid]

    async def arm_header_log(self):
        await self.write_checked(HDR_LOG_CTRL, regmap.HDR_LOG_VALID)
        self.header_log.rearm()

    async def check_header_log_model(self, what):
        """HDR_LOG_CTRL and the four DWs against the states the model allows."""
        await self.cycles(8)
        control = await self.read_checked(HDR_LOG_CTRL)
        dws = [await self.read_checked(HDR_LOG_DW0 + 4 * k) for k in range(4)]
        allowed = self.header_log.describe()
        self.scoreboard.checks += 1
        if not self.header_log.matches(control, dws):
            self.scoreboard.error(f"{what}: HDR_LOG_CTRL {control:#x}, DWs "
                                  f"[{' '.join(f'{dw:08x}' for dw in dws)}], expected {allowed}")
        else:
            self.log.info("%s: header log %s", what, self.header_log.describe())

    async def first_error_held(self, cases, what):
        """A stray completion loads the log, and later status completions leave it held.

        An Unexpected Completion is logged in every reading of the documents,
        so it gives a held header whatever the completion statuses do.
        """
        await self.arm_header_log()
        stray = tl.completion(EP_ID, tlpmod.CPL_SC, 4, self.cfg.root_id, STRAY_TAG, 0, bytes(4))
        await self.send_and_settle(stray, 100)
        self.errors.report(tl.ERR_UNEXP_CPL)
        self.header_log.capture(stray, (tl.ERR_UNEXP_CPL,))
        await self.check_header_log_model(f"{what}: stray completion")
        for kind, write, status, ones in cases:
            await self.set_ones(ones)
            await self.exchange(kind, write, status, ones, arm=False)

        # Re-arm clears valid and keeps the DWs
        await self.arm_header_log()
        await self.check_header_log_model(f"{what}: re-armed")

    async def set_ones(self, ones):
        ctrl = tl.CTRL_RESET
        ctrl = (ctrl | regmap.CTRL_CFG_UR_ONES) if ones else (ctrl & ~regmap.CTRL_CFG_UR_ONES)
        await self.write_checked(CTRL, ctrl)

    def check(self, what, got, want):
        self.scoreboard.checks += 1
        if got != want:
            self.scoreboard.error(f"{what}: {got}, expected {want}")

    async def exchange(self, kind, write, status, ones, arm=True):
        """One request answered with status, its AXI result and the header log checked."""
        address, request = request_address(kind, write)
        if arm and status != tlpmod.CPL_SC:
            await self.arm_header_log()
        self.status[kind] = status
        sent = len(self.answered)
        what = (f"{STATUS_NAME.get(status, f'status {status}')} on {request}, "
                f"CFG_UR_ONES {int(ones)}")
        want, all_ones, raised = outcomes.completion_response(status, request, ones)
        if write:
            result = await self.axi.write(address, dw_bytes(address + 4))
        else:
            # A read runs to the end of its beat, so each address ends a beat
            # and the read needs exactly one request.
            size = READ_SIZE if kind == "mem" else 4
            assert len(tl.axi_read_span(address, size)) == size, f"{what}: read crosses a beat end"
            result = await self.axi.read(address, size)
        answered = self.answered[sent:]
        self.log.info("%s: tags %s, response %s, data %s", what,
                      [hex(entry[0]) for entry in answered], int(result.resp),
                      result.data.hex() if not write else "none")
        self.check(f"{what}: requests answered", [entry[1] for entry in answered], [status])
        self.check(f"{what}: response", result.resp, want)

        # Read data is what the partner sent, or all ones
        if not write and want == tl.AXI_OKAY and answered:
            expected = b"\xff" * 4 if all_ones else answered[0][2]
            self.check(f"{what}: data", result.data.hex(), expected.hex())
        if raised:
            self.errors.report(ERR_CPL_UR_CA)

        # A completion that is not SC may load the header log
        if status != tlpmod.CPL_SC and answered and answered[0][3] is not None:
            choices = outcomes.completion_log_choices(status, request)
            self.header_log.capture(answered[0][3], choices)
            await self.check_header_log_model(what)
        return answered[0][0] if answered else None

    async def followed_by_success(self, kind, write, what):
        """A later request on the same path completes normally."""
        tag = await self.exchange(kind, write, tlpmod.CPL_SC, True)
        self.check(f"{what}: later request answered", tag is not None, True)

    async def indices_reused(self, kind, write, what):
        """SC requests until each tag index answered with another status has been issued again.

        The tracker may hand out its 256 indices in any order, so up to two
        rounds of requests are sent before an index counts as never freed.
        """
        waiting = {tag & 0xFF for tag, status, *_ in self.answered if status != tlpmod.CPL_SC}
        self.check(f"{what}: indices to reuse", bool(waiting), True)
        for _ in range(2 * 256):
            if not waiting:
                break
            tag = await self.exchange(kind, write, tlpmod.CPL_SC, True)
            if tag is None:
                break
            waiting.discard(tag & 0xFF)
        self.check(f"{what}: indices never issued again", sorted(waiting), [])


def request_address(kind, write):
    """AXI address of the request and the model's name for it."""
    if kind == "mem":
        return MEMORY_ADDRESS, "mem_read"
    if kind == "io":
        return CFG.io_base + 0x1FC, "io_write" if write else "io_read"
    bus = TYPE0_BUS if kind == "cfg0" else TYPE1_BUS
    device = 0 if kind == "cfg0" else 5
    address = CFG.ecam_base + (bus << 20) + (device << 15) + (2 << 12) + 0x7C
    return address, "cfg_write" if write else "cfg_read"


async def start(dut, seed):
    tb = CrsTb(dut, seed)
    await tb.reset()
    await tb.bring_up()
    return tb


async def finish(tb):
    await tb.check_errors("end of test")
    tb.check_exactly_one_outcome()
    tb.final_check()


# =============================================================================
# Configuration requests
# =============================================================================

@cocotb.test()
async def crs_configuration_reads(dut):
    """CRS on Type 0 and Type 1 reads with CFG_UR_ONES set and clear, then UR and CA."""
    tb = await start(dut, 1501)
    for ones in (True, False):
        await tb.set_ones(ones)
        for kind in ("cfg0", "cfg1"):
            await tb.exchange(kind, False, tlpmod.CPL_CRS, ones)
            await tb.followed_by_success(kind, False, f"{kind} read after CRS")
    await tb.check_errors("CRS configuration reads")
    tb.check("ERR_STATUS after CRS only", await tb.read_checked(STATUS), 0)

    # UR and CA raise CPL_UR_CA where CRS did not
    for ones in (True, False):
        await tb.set_ones(ones)
        for status in (tlpmod.CPL_UR, tlpmod.CPL_CA):
            await tb.exchange("cfg1", False, status, ones)
    await tb.followed_by_success("cfg1", False, "cfg1 read after UR and CA")
    await tb.first_error_held([("cfg0", False, tlpmod.CPL_CRS, False),
                               ("cfg1", False, tlpmod.CPL_UR, True),
                               ("cfg1", False, tlpmod.CPL_CA, False)], "configuration reads")
    await tb.indices_reused("cfg1", False, "configuration reads")
    await finish(tb)


@cocotb.test()
async def crs_configuration_writes(dut):
    """CRS on Type 0 and Type 1 writes gives SLVERR with no error, then UR and CA."""
    tb = await start(dut, 1502)
    for ones in (True, False):
        await tb.set_ones(ones)
        for kind in ("cfg0", "cfg1"):
            await tb.exchange(kind, True, tlpmod.CPL_CRS, ones)
            await tb.followed_by_success(kind, True, f"{kind} write after CRS")
    await tb.check_errors("CRS configuration writes")
    tb.check("ERR_STATUS after CRS only", await tb.read_checked(STATUS), 0)

    for status in (tlpmod.CPL_UR, tlpmod.CPL_CA):
        await tb.exchange("cfg0", True, status, False)
    await tb.followed_by_success("cfg0", True, "cfg0 write after UR and CA")
    await tb.first_error_held([("cfg1", True, tlpmod.CPL_CRS, False),
                               ("cfg0", True, tlpmod.CPL_UR, False),
                               ("cfg0", True, tlpmod.CPL_CA, False)], "configuration writes")
    await tb.indices_reused("cfg0", True, "configuration writes")
    await finish(tb)


# =============================================================================
# Other requests
# =============================================================================

@cocotb.test()
async def crs_memory_and_io(dut):
    """CRS on a memory read, an I/O read and an I/O write is handled as UR."""
    tb = await start(dut, 1503)
    for ones in (True, False):
        await tb.set_ones(ones)
        for kind, write in (("mem", False), ("io", False), ("io", True)):
            await tb.exchange(kind, write, tlpmod.CPL_CRS, ones)
            await tb.followed_by_success(kind, write, f"{kind} request after CRS")
    await tb.check_errors("CRS on memory and I/O requests")
    await tb.first_error_held([("mem", False, tlpmod.CPL_CRS, False),
                               ("io", True, tlpmod.CPL_CRS, True),
                               ("mem", False, tlpmod.CPL_UR, False)], "memory and I/O requests")
    await tb.indices_reused("mem", False, "memory and I/O requests")
    await finish(tb)


@cocotb.test()
async def reserved_completion_status(dut):
    """Reserved statuses are handled as UR, all ones included, and raise CPL_UR_CA."""
    tb = await start(dut, 1504)
    for ones in (True, False):
        await tb.set_ones(ones)
        for status, kind in ((3, "cfg0"), (6, "cfg1"), (5, "mem"), (7, "io")):
            await tb.exchange(kind, False, status, ones)
            await tb.followed_by_success(kind, False, f"{kind} read after status {status}")
    await tb.first_error_held([(kind, False, status, False)
                               for status, kind in ((3, "cfg0"), (5, "mem"), (7, "io"))],
                              "reserved statuses")
    await tb.indices_reused("io", False, "reserved statuses")
    await finish(tb)


# =============================================================================
# Memory reads with CRS among other completions
# =============================================================================

def split_answer(head, crs_chunk, rest_sent):
    """SC completions of 64 bytes with CRS in place of one, and the SC chunks that follow it."""
    wanted = tlpmod.requested_bytes(head)
    chunks = tl.completions_for_read(head, memory_bytes, EP_ID, chunk=CHUNK)
    address = wanted[0] + CHUNK * crs_chunk
    crs = tl.completion(EP_ID, tlpmod.CPL_CRS, len(wanted) - CHUNK * crs_chunk, head.requester_id,
                        head.tag, address & 0x7F)
    after = chunks[crs_chunk + 1:] if rest_sent else []
    return chunks[:crs_chunk], crs, after


@cocotb.test()
async def crs_split_read(dut):
    """CRS in place of one of four completions of a memory read: DECERR, later ones unexpected."""
    tb = await start(dut, 1505)
    tb.held = []
    cases = [(chunk, False) for chunk in range(4)] + [(0, True), (2, True)]
    for number, (crs_chunk, rest_sent) in enumerate(cases):
        ones = number % 2 == 0
        await tb.set_ones(ones)
        what = f"CRS on completion {crs_chunk} of 4{', later ones sent' if rest_sent else ''}"
        await tb.arm_header_log()
        since = len(tb.r_beats)
        task = cocotb.start_soon(tb.axi.read(SPLIT_ADDRESS, SPLIT_SIZE, arid=1))
        await tb.wait_for(lambda: tb.held, 5000, f"{what}: read request at the partner")
        head = tb.held.pop()
        tb.check(f"{what}: one request", len(tlpmod.requested_bytes(head)), SPLIT_SIZE)
        before, crs, after = split_answer(head, crs_chunk, rest_sent)
        for completion in before:
            tb.partner.send_tlp(completion)
        tb.send_final(crs)
        for completion in after:
            tb.partner.send_tlp(completion)
        result = await task
        await tb.wait_for(lambda: not tb.partner.tl_queue, 5000, f"{what}: completions sent")
        await tb.cycles(200)

        # Every beat of the read carries the outcome of its one request
        want, _, raised = outcomes.completion_response(tlpmod.CPL_CRS, "mem_read", ones)
        beats = SPLIT_SIZE // tl.BEAT_BYTES
        tb.check(f"{what}: response", result.resp, want)
        tb.check(f"{what}: beat responses", tb.beat_responses(since, 1), [want] * beats)
        tb.check(f"{what}: no request left", tb.held, [])
        if raised:
            tb.errors.report(ERR_CPL_UR_CA)
        tb.header_log.capture(crs, outcomes.completion_log_choices(tlpmod.CPL_CRS, "mem_read"))
        for stray in after:
            tb.errors.report(tl.ERR_UNEXP_CPL)
            tb.header_log.capture(stray, (tl.ERR_UNEXP_CPL,))
        await tb.check_errors(what)
        await tb.check_header_log_model(what)
    tb.held = None
    await tb.followed_by_success("mem", False, "memory read after split CRS reads")
    await finish(tb)


@cocotb.test()
async def crs_reads_outstanding(dut):
    """CRS for one of six outstanding memory reads: DECERR for it, data for the others."""
    tb = await start(dut, 1506)
    rng = random.Random(1506)
    tb.held = []
    for crs_read, ones in ((0, True), (3, False), (5, True)):
        await tb.set_ones(ones)
        what = f"CRS for read {crs_read} of {OUTSTANDING_READS}"
        await tb.arm_header_log()
        since = len(tb.r_beats)
        reads = []
        for number in range(OUTSTANDING_READS):
            address = OUTSTANDING_ADDRESS + 0x200 * number
            reads.append((address, cocotb.start_soon(tb.axi.read(address, OUTSTANDING_SIZE,
                                                                 arid=1 + number))))
        await tb.wait_for(lambda: len(tb.held) == OUTSTANDING_READS, 10_000,
                          f"{what}: read requests at the partner")
        by_address = {tlpmod.requested_bytes(head)[0]: head for head in tb.held}
        tb.held.clear()
        tb.check(f"{what}: one request per read", sorted(by_address),
                 [address for address, _ in reads])

        # Answer in a random order, each SC read in two completions
        order = list(range(OUTSTANDING_READS))
        rng.shuffle(order)
        crs = None
        for number in order:
            head = by_address[reads[number][0]]
            if number == crs_read:
                crs = tl.completion(EP_ID, tlpmod.CPL_CRS, OUTSTANDING_SIZE, head.requester_id,
                                    head.tag, head.address & 0x7F)
                tb.send_final(crs)
            else:
                for completion in tl.completions_for_read(head, memory_bytes, EP_ID, chunk=CHUNK):
                    tb.partner.send_tlp(completion)
        results = [await task for _, task in reads]
        await tb.cycles(100)

        for number, ((address, _), result) in enumerate(zip(reads, results)):
            status = tlpmod.CPL_CRS if number == crs_read else tlpmod.CPL_SC
            want, _, raised = outcomes.completion_response(status, "mem_read", ones)
            label = f"{what}: read {number} ({STATUS_NAME[status]})"
            tb.check(f"{label} response", result.resp, want)
            tb.check(f"{label} beat responses", tb.beat_responses(since, 1 + number), [want])
            if want == tl.AXI_OKAY:
                tb.check(f"{label} data", result.data.hex(),
                         memory_bytes(address, OUTSTANDING_SIZE).hex())
            if raised:
                tb.errors.report(ERR_CPL_UR_CA)
        tb.header_log.capture(crs, outcomes.completion_log_choices(tlpmod.CPL_CRS, "mem_read"))
        await tb.check_errors(what)
        await tb.check_header_log_model(what)
    tb.held = None
    await tb.followed_by_success("mem", False, "memory read after outstanding CRS reads")
    await finish(tb)
