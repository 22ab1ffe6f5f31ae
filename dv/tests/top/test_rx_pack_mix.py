# =============================================================================
# test_rx_pack_mix.py : receive buffer accounting under mixed packed traffic
# =============================================================================

import random

import cocotb

from frp_env.partner import FC_CPL, FC_NP, FC_P, tlp_fc
from frp_env.tb import EP_BAR32, EP_REGION, WatchdogExpired
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model import vc as vcmod
from frp_model.credits import DATA_MOD, HDR_MOD
from test_tl_closure import CONTAIN, FATAL, NONFATAL, SEVERITY, clear_counters, wait_restart
from test_tl_env import hold, pattern, pause
from test_tl_gaps import ERR_RX_OVERFLOW
from test_tl_review import EP_ID
from test_vc_env import VcTb

VC0, VC1 = vcmod.VC0, vcmod.VC1
REQUESTER = 0x0100
STATUS = 0x100

# TCs of each VC under the maps of VcTb.vc1_on
TCS = {VC0: (0, 1, 2), VC1: (3, 5, 6)}

WRITE_BASE = {VC0: 0x10_0000, VC1: 0x30_0000}
WRITE_SPAN = 0x10_0000
READ_BASE = {VC0: 0x60_0000, VC1: 0x70_0000}
READ_SPAN = 0x8_0000
OUT_READ_SPAN = EP_REGION // 2
MAX_PAYLOAD = 512
BEAT_BYTES = 128
CHUNKS = (64, 128, 256, 512)

RX_OVERFLOW_BIT = 1 << ERR_RX_OVERFLOW
SEVERITY_RESET = 0x0104_0760


# =============================================================================
# Credit ledger
# =============================================================================

class CreditLedger:
    """The block's P and NP receive credits of both VCs, charged as the partner sends.

    Every first transmission is charged whether it fits or not, because the
    partner's consumed count moves either way and the block returns the
    credits of a dropped TLP. Each UpdateFC must leave no more available than
    was advertised, and once traffic stops every credit must be back.
    """

    def __init__(self, tb, advertised):
        self.tb = tb
        self.advertised = advertised
        self.errors = []
        self.updates = 0
        self.overflows = {VC0: 0, VC1: 0}
        self.reset()

        partner = tb.partner
        receive_vc0 = partner._receive_updatefc
        receive_vc1 = partner._vc1_receive_updatefc

        def vc0_update(dllp):
            if dllp.vc == 0:
                self.update(VC0, tlp_type_of(dllp), dllp.hdr_fc, dllp.data_fc)
            receive_vc0(dllp)

        def vc1_update(dllp, fc_type):
            self.update(VC1, fc_type, dllp.hdr_fc, dllp.data_fc)
            receive_vc1(dllp, fc_type)
        partner._receive_updatefc = vc0_update
        partner._vc1_receive_updatefc = vc1_update

    def reset(self):
        self.consumed = {(vc, t): [0, 0] for vc in (VC0, VC1) for t in (FC_P, FC_NP)}
        self.limit = {(vc, t): list(self.advertised[vc][t]) for vc in (VC0, VC1) for t in (FC_P, FC_NP)}

    def available(self, vc, fc_type):
        limit = self.limit[(vc, fc_type)]
        used = self.consumed[(vc, fc_type)]
        return (limit[0] - used[0]) % HDR_MOD, (limit[1] - used[1]) % DATA_MOD

    def charge(self, vc, fc_type, header, data):
        """Charge one TLP and return whether it fitted the last advertised limit."""
        if fc_type == FC_CPL:
            return True
        used = self.consumed[(vc, fc_type)]
        limit = self.limit[(vc, fc_type)]
        fits = ((limit[0] - used[0] - header) % HDR_MOD <= HDR_MOD // 2
                and (limit[1] - used[1] - data) % DATA_MOD <= DATA_MOD // 2)
        used[0] = (used[0] + header) % HDR_MOD
        used[1] = (used[1] + data) % DATA_MOD
        if not fits:
            self.overflows[vc] += 1
        return fits

    def update(self, vc, fc_type, header, data):
        if fc_type == FC_CPL:
            if header or data:
                self.error(f"VC{vc} UpdateFC-Cpl with {header}/{data} for infinite credits")
            return
        self.updates += 1
        limit = self.limit[(vc, fc_type)]
        used = self.consumed[(vc, fc_type)]
        name = "P" if fc_type == FC_P else "NP"
        for index, value, mod in ((0, header, HDR_MOD), (1, data, DATA_MOD)):
            if (value - limit[index]) % mod >= mod // 2:
                self.error(f"VC{vc} UpdateFC-{name} moved field {index} back from {limit[index]} to {value}")
            # past a flood the partner has consumed beyond the limit, which
            # reads as a negative count here and is no fault of the block
            available = (value - used[index]) % mod
            if self.advertised[vc][fc_type][index] < available <= mod // 2:
                self.error(f"VC{vc} UpdateFC-{name} field {index} = {value} leaves {available} available, "
                           f"more than the {self.advertised[vc][fc_type][index]} advertised")
            limit[index] = value

    def returned(self):
        """Every field whose credits are not all back, empty when all are."""
        missing = []
        for (vc, fc_type), limit in self.limit.items():
            used = self.consumed[(vc, fc_type)]
            for index, mod in ((0, HDR_MOD), (1, DATA_MOD)):
                want = (used[index] + self.advertised[vc][fc_type][index]) % mod
                if limit[index] != want:
                    missing.append(f"VC{vc} {'P' if fc_type == FC_P else 'NP'}[{index}] "
                                   f"limit {limit[index]}, model {want}")
        return missing

    def error(self, text):
        self.errors.append(f"cycle {self.tb.cycle}: {text}")


def tlp_type_of(dllp):
    from frp_env.partner import UPDATE_TYPES
    return UPDATE_TYPES.index(dllp.type)


# =============================================================================
# Traffic
# =============================================================================

class PackMix:
    """Mixed MWr, MRd and completions from the partner, checked at the ports.

    Writes go to the scoreboard's per-VC order when the ledger says they fit.
    The partner's reads are matched with their completions by tag, and the
    block's own reads are held and answered from the endpoint memory in
    completions of random size, queued among the other TLPs.
    """

    def __init__(self, tb, advertised, seed):
        self.tb = tb
        self.rng = random.Random(seed)
        self.ledger = CreditLedger(tb, advertised)
        self.free_tags = list(range(256))
        self.reads = {}
        self.read_done = {}
        self.completions = {}
        self.dropped_reads = 0
        self.held = []
        self.out_reads = []
        self.out_count = 0
        self.write_count = {VC0: 0, VC1: 0}
        self.write_bytes = {VC0: 0, VC1: 0}
        self.cpl_bytes = {VC0: 0, VC1: 0}
        self.kinds = set()
        self.position = {VC0: 0, VC1: 0}
        self.read_position = {VC0: 0, VC1: 0}
        self.flood = False
        tb.request_filter = self._take
        board = tb.scoreboard
        deliver = board.partner_sent

        def sent(raw):
            head = tlpmod.decode(raw)
            vc, _ = vcmod.received_tlp(tb.cfg.tc_map(), head)
            if vc is None:
                return
            fc_type, header, data = tlp_fc(raw)
            fits = self.ledger.charge(vc, fc_type, header, data)
            if head.is_mem and not head.has_data and head.requester_id == REQUESTER:
                if fits:
                    self.reads[head.tag] = head
                else:
                    self.dropped_reads += 1
                    self.free_tags.append(head.tag)
            if fits:
                deliver(raw)
        board.partner_sent = sent

    # -------------------------------------------------------------------------
    # Pin side
    # -------------------------------------------------------------------------

    def _take(self, raw, head):
        if head.is_cpl and head.requester_id == REQUESTER:
            self.completions.setdefault(head.tag, []).append(raw)
            return True
        if head.is_mem and not head.has_data:
            self.held.append(head)
            return True
        return False

    # -------------------------------------------------------------------------
    # TLPs
    # -------------------------------------------------------------------------

    def span(self, vc, position, base, window, size, gap=0):
        offset = self.rng.randrange(min(4, MAX_PAYLOAD + 1 - size))
        start = position[vc]
        if (start + offset) % 0x1000 + size > 0x1000:
            start = (start // 0x1000 + 1) * 0x1000
        if start + offset + size > window:
            start = 0
        end = start + offset + size
        position[vc] = (end + gap + gap - 1) // gap * gap if gap else (end + 3) & ~3
        return base[vc] + start + offset

    def size(self):
        roll = self.rng.random()
        if roll < 0.4:
            return 4 * self.rng.randint(1, MAX_PAYLOAD // 4)
        if roll < 0.5:
            return self.rng.choice((1, 2, 3, 4, 5, 8, 12, 16, 508, 511, 512))
        return self.rng.randint(1, MAX_PAYLOAD - 3)

    def write(self, vc, size=None, note=None):
        size = self.size() if size is None else size
        address = self.span(vc, self.position, WRITE_BASE, WRITE_SPAN, size)
        tc = self.rng.choice(TCS[vc])
        n = sum(self.write_count.values())
        self.write_count[vc] += 1
        self.write_bytes[vc] += size
        raw = tlpmod.mem_write(address, pattern(n, size), tc=tc)
        self.kinds.add(("MWr", vc, (len(raw) - 12) // 4))
        self.tb.partner.send_tlp(raw, note=note, vc=vc)

    def read(self, vc, note=None):
        if not self.free_tags:
            return False
        size = self.size()
        # A read's AR starts at its beat boundary, and the scoreboard takes
        # the TC of the partner read that covers that address, so reads keep
        # a beat apart.
        address = self.span(vc, self.read_position, READ_BASE, READ_SPAN, size, gap=BEAT_BYTES)
        tag = self.free_tags.pop(0)
        tc = self.rng.choice(TCS[vc])
        raw = tl.mem_read(address, size, REQUESTER, tag, tc=tc)
        self.completions.pop(tag, None)
        self.kinds.add(("MRd", vc))
        self.tb.partner.send_tlp(raw, note=note, vc=vc)
        return True

    def answer_held(self):
        """Queue completions for every outbound read TLP the partner holds."""
        held, self.held = self.held, []
        for head in held:
            chunk = self.rng.choice(CHUNKS)
            vc = self.tb.cfg.vc_of(head.tc)
            for raw in tl.completions_for_read(head, self.tb.endpoint_bytes, EP_ID, chunk=chunk):
                self.cpl_bytes[vc] += 4 * tlpmod.decode(raw).dw_length
                self.kinds.add(("Cpl", vc, tlpmod.decode(raw).dw_length))
                self.tb.partner.send_tlp(raw, vc=vc)
        return len(held)

    def outbound_read(self, vc):
        length = self.rng.randint(1, MAX_PAYLOAD)
        offset = self.rng.randrange(OUT_READ_SPAN - 0x1000)
        if offset % 0x1000 + length > 0x1000:
            offset -= length
        address = EP_BAR32 + offset
        tc = self.rng.choice(TCS[vc])
        task = cocotb.start_soon(self.tb.axi.read(address, length, arid=self.out_count % 4, user=tc))
        self.out_count += 1
        self.out_reads.append((address, length, tc, task))

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def reads_open(self):
        return [tag for tag in self.reads if not self._read_complete(tag)]

    def _read_complete(self, tag):
        request = self.reads[tag]
        got = 0
        for raw in self.completions.get(tag, []):
            head = tlpmod.decode(raw)
            got += 4 * head.dw_length - (head.lower_address & 3) if head.dw_length else 0
        return got >= len(tlpmod.requested_bytes(request))

    def check_reads(self):
        """Each complete partner read against the memory, its tag then freed."""
        checked = 0
        for tag in [tag for tag in self.reads if self._read_complete(tag)]:
            request = self.reads.pop(tag)
            try:
                tl.check_completions(self.tb.cfg, request, self.completions.pop(tag, []), self.tb.ram.read)
            except (AssertionError, tl.RuleError) as exc:
                self.tb.scoreboard.error(f"partner read tag {tag} at {request.address:#x}: {exc}")
            self.free_tags.append(tag)
            checked += 1
        return checked

    async def check_outbound_reads(self):
        for address, length, tc, task in self.out_reads:
            result = await task
            if result.resp != tl.AXI_OKAY:
                self.tb.scoreboard.error(f"outbound read {address:#x}+{length} TC{tc}: response {result.resp}")
            elif result.data != self.tb.endpoint_bytes(address, length):
                self.tb.scoreboard.error(f"outbound read {address:#x}+{length} TC{tc}: data differs")
        self.out_reads = []
        self.tb.scoreboard.checks += 1

    def check_ledger(self):
        self.tb.scoreboard.errors.extend(self.ledger.errors)
        self.ledger.errors = []
        self.tb.scoreboard.checks += 1


# =============================================================================
# Master pacing
# =============================================================================

def pace_master(tb, seed, rate, held=False):
    """Random stalls on every AXI master channel, or all address channels held."""
    ram = tb.ram
    channels = (ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                ram.read_if.ar_channel, ram.read_if.r_channel)
    for n, channel in enumerate(channels):
        if held and n in (0, 3):
            channel.set_pause_generator(hold())
        else:
            channel.set_pause_generator(pause(rate, seed + n))


async def partner_steady(tb, quiet=600, limit=40_000):
    """Wait until the partner has sent no TLP for quiet cycles."""
    partner = tb.partner
    start = tb.cycle
    last = (partner.next_transmit_seq, tb.cycle)
    while tb.cycle - start < limit:
        await tb.cycles(50)
        if partner.next_transmit_seq != last[0]:
            last = (partner.next_transmit_seq, tb.cycle)
        elif tb.cycle - last[1] >= quiet:
            return
    raise WatchdogExpired(f"the partner kept sending for {limit} cycles; {tb.describe()}")


async def settle(tb, mix, limit=200_000):
    """Wait until every TLP is sent, every write on AXI and every read answered."""
    partner = tb.partner
    start = tb.cycle
    while True:
        if mix.held:
            mix.answer_held()
        mix.check_reads()
        if (not partner.tl_queue and not partner.vc1.queue and not partner.replay
                and tb.scoreboard.inbound.complete() and tb.scoreboard.inbound_vc1.complete()
                and not mix.reads_open() and not mix.reads
                and all(task.done() for *_, task in mix.out_reads) and not mix.held):
            break
        if tb.cycle - start > limit:
            raise WatchdogExpired(f"traffic not settled in {limit} cycles: queues "
                                  f"{len(partner.tl_queue)}/{len(partner.vc1.queue)}, open reads "
                                  f"{len(mix.reads)}, held {len(mix.held)}; {tb.describe()}")
        await tb.cycles(100)
    await mix.check_outbound_reads()


async def credits_back(tb, mix, limit=20_000):
    """Every credit returned, as the last UpdateFCs show."""
    start = tb.cycle
    while mix.ledger.returned():
        if tb.cycle - start > limit:
            tb.scoreboard.error(f"credits not returned: {mix.ledger.returned()}")
            break
        await tb.cycles(100)
    mix.check_ledger()


async def mix_rounds(tb, mix, rounds, tlps, seed, vcs=(VC0, VC1)):
    """Rounds of random TLPs on the given VCs, with the AXI master paced per round.

    One round in three holds the master's address channels until the partner
    stops on the block's credits, so the buffers fill exactly to them.
    """
    rng = random.Random(seed)
    partner = tb.partner
    for round_number in range(rounds):
        held = round_number % 3 == 1
        overflow_before = await tb.error_count(ERR_RX_OVERFLOW)
        pace_master(tb, seed + 10 * round_number, rng.choice((0.0, 0.2, 0.5, 0.8)), held)
        for _ in range(rng.randint(1, 4)):
            mix.outbound_read(rng.choice(vcs))
        await tb.cycles(rng.randint(0, 40))
        batches = 0
        while True:
            for _ in range(tlps):
                vc = rng.choice(vcs)
                roll = rng.random()
                if roll < 0.55:
                    mix.write(vc)
                elif roll < 0.8:
                    mix.read(vc)
                if rng.random() < 0.2:
                    mix.answer_held()
            mix.answer_held()
            batches += 1
            if not held:
                break
            await partner_steady(tb)
            queues = {VC0: len(partner.tl_queue), VC1: len(partner.vc1.queue)}
            if all(queues[vc] for vc in vcs) or batches == 8:
                break
        if held:
            queued = sum(queues[vc] for vc in vcs)
            overflow = await tb.error_count(ERR_RX_OVERFLOW) - overflow_before
            tb.log.info("round %d: master held, %d TLPs wait on credits, available %s", round_number,
                        queued, {vc: (mix.ledger.available(vc, FC_P), mix.ledger.available(vc, FC_NP))
                                 for vc in vcs})
            assert all(queues[vc] for vc in vcs), \
                f"round {round_number}: the held master never stopped the partner on credits {queues}"
            assert overflow == 0, f"round {round_number}: RX_OVERFLOW {overflow} within the credits"
        pace_master(tb, seed + 10 * round_number + 5, rng.choice((0.0, 0.3)))
        await settle(tb, mix)
        mix.check_ledger()


def wraps(mix, sizes):
    """Posted payload ring wraps per VC, from the bytes written (each TLP rounded to DWs)."""
    return {vc: mix.write_bytes[vc] / sizes[vc] for vc in (VC0, VC1)}


# =============================================================================
# Set-up
# =============================================================================

async def start(dut, seed, budget, advertised=None, vc1_advertised=None, **args):
    tb = VcTb(dut, seed=seed, budget=budget, **args)
    if advertised is not None:
        tb.cfg.advertised = dict(advertised)
        tb.partner.expected_block_credits = dict(advertised)
    if vc1_advertised is not None:
        tb.partner.expected_block_vc1_credits = dict(vc1_advertised)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(seed)
    for vc in (VC0, VC1):
        tb.ram.write(READ_BASE[vc], pattern(seed + vc, READ_SPAN))
    levels = {VC0: tb.cfg.advertised, VC1: vc1_advertised or vcmod.VC1_ADVERTISED}
    return tb, levels


async def pack_mix_traffic(dut, seed, rounds, tlps, advertised=None, vc1_advertised=None):
    """Rounds of mixed traffic within the credits, then the checks of every TLP and credit."""
    tb, levels = await start(dut, seed, 2_000_000, advertised, vc1_advertised)
    mix = PackMix(tb, levels, seed + 3)
    await clear_counters(tb)
    await mix_rounds(tb, mix, rounds, tlps, seed + 5)
    await credits_back(tb, mix)

    sizes = {VC0: 16 * levels[VC0][FC_P][1], VC1: 16 * levels[VC1][FC_P][1]}
    ring_wraps = wraps(mix, sizes)
    beats = tb.lphy.cover
    tb.log.info("writes %s, bytes %s, completion bytes %s, ring wraps %s, dropped reads %d, "
                "UpdateFCs %d, beats with four starts %d, four ends %d", mix.write_count,
                mix.write_bytes, mix.cpl_bytes, ring_wraps, mix.dropped_reads, mix.ledger.updates,
                beats["rx_beat_four_starts"], beats["rx_beat_four_ends"])
    assert min(ring_wraps.values()) >= 4, f"posted rings wrapped only {ring_wraps} times"
    assert beats["rx_beat_four_ends"] > 0, "no receive beat carried four TLP ends"
    assert mix.ledger.overflows == {VC0: 0, VC1: 0}, f"the partner passed the credits {mix.ledger.overflows}"
    counts = await tb.error_counts()
    bad = {e: c for e, c in enumerate(counts) if c}
    assert not bad, f"error counters moved within the credits: {bad}"
    assert not await tb.read_reg(STATUS), "an error status bit is set"
    tb.scoreboard.check_inbound_writes()
    tb.request_filter = None
    tb.check_exactly_one_outcome()
    tb.final_check()


# =============================================================================
# Floods past the credits
# =============================================================================

async def flood(tb, mix, vc, fc_type, extra):
    """Fill one VC's P or NP credits behind a held master, then send past them.

    The TLPs left waiting and the extra ones are all at least as large as the
    first that waits, so each of them is beyond the credits whatever the
    others did, and none can be refused only for sharing a beat with one.
    """
    partner = tb.partner
    queue = partner.vc1.queue if vc == VC1 else partner.tl_queue
    await credits_back(tb, mix)
    pace_master(tb, tb.seed + 77, 0.0, held=True)

    # fill close to the credits with mixed sizes, then the rest with large TLPs
    header, _ = mix.ledger.available(vc, fc_type)
    if fc_type == FC_P:
        for _ in range(max(0, header - 6)):
            mix.write(vc, size=mix.rng.randint(1, 64))
        for _ in range(header + 4):
            mix.write(vc, size=MAX_PAYLOAD)
    else:
        for _ in range(header + 6):
            mix.read(vc)
    await partner_steady(tb)
    waiting = len(queue)
    assert waiting, f"VC{vc} {'P' if fc_type == FC_P else 'NP'}: the fill never met the credits"

    before = mix.ledger.overflows[vc]
    if vc == VC1:
        partner.ignore_vc1_credits = True
    else:
        partner.ignore_vc0_credits = True
    for _ in range(extra):
        if fc_type == FC_P:
            mix.write(vc, size=MAX_PAYLOAD)
        else:
            mix.read(vc)
    await tb.wait_for(lambda: not queue, 20_000, "the flood sent")
    partner.ignore_vc0_credits = partner.ignore_vc1_credits = False
    await tb.cycles(600)
    return mix.ledger.overflows[vc] - before, waiting + extra


async def overflow_floods(dut, seed, severity_fatal, masked):
    tb, levels = await start(dut, seed, 2_000_000)
    mix = PackMix(tb, levels, seed + 3)
    await clear_counters(tb)
    if masked:
        await tb.write_reg(tl.REG_ERR_MASK, RX_OVERFLOW_BIT)
    if not severity_fatal:
        await tb.write_reg(SEVERITY, SEVERITY_RESET & ~RX_OVERFLOW_BIT)
    await mix_rounds(tb, mix, 2, 40, seed + 5)

    for number, (vc, fc_type) in enumerate(((VC0, FC_P), (VC1, FC_NP), (VC1, FC_P), (VC0, FC_NP))):
        name = f"VC{vc} {'P' if fc_type == FC_P else 'NP'}"
        before = await tb.error_count(ERR_RX_OVERFLOW)
        model, flooded = await flood(tb, mix, vc, fc_type, 6 + number)
        count = await tb.error_count(ERR_RX_OVERFLOW) - before
        status = await tb.read_reg(STATUS)
        tb.log.info("%s flood: %d TLPs sent past the gate, %d beyond the credits by the model, RX_OVERFLOW +%d",
                    name, flooded, model, count)
        assert model >= 6 + number, f"{name}: only {model} of {flooded} TLPs beyond the credits"
        assert count == model, f"{name}: RX_OVERFLOW counted {count}, model {model}"
        assert status & RX_OVERFLOW_BIT, f"{name}: ERR_STATUS {status:#x} without RX_OVERFLOW"
        assert tb.level(NONFATAL) == int(not masked), \
            f"{name}: err_nonfatal_o {tb.level(NONFATAL)} for a {'masked' if masked else 'unmasked'} non-fatal error"
        assert not tb.level(FATAL) and not tb.level(CONTAIN) and tb.dl_up, \
            f"{name}: fatal level or containment after a masked or non-fatal overflow"
        pace_master(tb, seed + 90 + number, 0.2)
        await settle(tb, mix)
        await tb.write_reg(STATUS, RX_OVERFLOW_BIT)

    # traffic within the credits after the floods, every credit back
    await mix_rounds(tb, mix, 3, 40, seed + 7)
    await credits_back(tb, mix)
    tb.scoreboard.check_inbound_writes()
    tb.request_filter = None
    tb.check_exactly_one_outcome()
    tb.final_check()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def rx_pack_mix_within_credits(dut):
    """Mixed MWr, MRd and Cpl of every size on both VCs up to the credits, the master stalling at random."""
    await pack_mix_traffic(dut, 7301, 18, 60)


@cocotb.test()
async def rx_pack_mix_overflow_masked(dut):
    """P and NP floods past the credits of each VC with RX_OVERFLOW masked: exact counts, no signal."""
    await overflow_floods(dut, 7311, severity_fatal=True, masked=True)


@cocotb.test()
async def rx_pack_mix_overflow_nonfatal(dut):
    """The same floods with RX_OVERFLOW unmasked and non-fatal: exact counts and err_nonfatal_o."""
    await overflow_floods(dut, 7321, severity_fatal=False, masked=False)


@cocotb.test()
async def rx_pack_mix_overflow_fatal(dut):
    """A posted flood past the VC1 credits with RX_OVERFLOW fatal: containment, then checked traffic."""
    seed = 7331
    tb, levels = await start(dut, seed, 2_000_000, link_loss=True)
    tb.follow_bursts()
    mix = PackMix(tb, levels, seed + 3)
    await clear_counters(tb)
    await mix_rounds(tb, mix, 2, 40, seed + 5)

    partner = tb.partner
    pace_master(tb, seed + 20, 0.0, held=True)
    for _ in range(levels[VC1][FC_P][0] + 4):
        mix.write(VC1, size=MAX_PAYLOAD)
    await partner_steady(tb)
    assert partner.vc1.queue, "the fill never met the VC1 posted credits"
    model_before = mix.ledger.overflows[VC1]
    partner.ignore_vc1_credits = True
    for _ in range(6):
        mix.write(VC1, size=MAX_PAYLOAD)
    await tb.wait_for(lambda: tb.level(CONTAIN), 20_000, "containment after the overflow")
    partner.ignore_vc1_credits = False
    contain_at = tb.cycle
    try:
        await tb.wait_for(lambda: tb.level(FATAL), 64, "err_fatal_o")
        fatal = True
    except WatchdogExpired:
        fatal = False
    tb.log.info("err_fatal_o %s within 64 cycles of containment at cycle %d", fatal, contain_at)
    pace_master(tb, seed + 21, 0.2)
    await tb.wait_for(lambda: not tb.lphy.link_up, 5000, "LinkUp low in containment")
    model = mix.ledger.overflows[VC1] - model_before
    count = await tb.error_count(ERR_RX_OVERFLOW)
    status = await tb.read_reg(STATUS)
    tb.log.info("containment at cycle %d, model %d beyond the credits, RX_OVERFLOW %d", tb.cycle, model, count)
    assert fatal, "err_fatal_o stayed low around the containment of a fatal overflow"
    assert 1 <= count <= model, f"RX_OVERFLOW counted {count} for {model} TLPs beyond the credits"
    assert status & RX_OVERFLOW_BIT, f"ERR_STATUS {status:#x} without RX_OVERFLOW"

    # outbound reads end with data or SLVERR, partner reads of the old link are void
    for address, length, tc, task in mix.out_reads:
        result = await task
        if result.resp == tl.AXI_OKAY:
            assert result.data == tb.endpoint_bytes(address, length), f"read {address:#x}: data differs"
        else:
            assert result.resp == tl.AXI_SLVERR, f"read {address:#x}: response {result.resp} in containment"
    mix.out_reads = []
    for tag in list(mix.reads):
        mix.reads.pop(tag)
        mix.free_tags.append(tag)
    mix.held = []
    mix.ledger.reset()

    await wait_restart(tb, "overflow containment")
    await tb.wait_vc1_negotiated()
    await tb.write_reg(STATUS, RX_OVERFLOW_BIT)
    await mix_rounds(tb, mix, 4, 50, seed + 9)
    await credits_back(tb, mix)
    assert not tb.level(CONTAIN) and tb.dl_up, "containment after the restart"
    tb.scoreboard.check_inbound_writes()
    tb.request_filter = None
    tb.check_exactly_one_outcome()
    tb.final_check()
