# =============================================================================
# test_dl_rx.py : receive data link unit tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cocotbext.pcie.core.dllp import Dllp, DllpType

from dl_packets import (DL_ACTIVE, DL_INACTIVE, DL_INIT1, DL_INIT2, ERR_BAD_DLLP,
                        ERR_BAD_TLP, ERR_DUP_TLP, ERR_NULLIFIED, FC_KIND_INIT1,
                        FC_KIND_INIT2, FC_KIND_UPDATE, SEQ_MOD, ack, fc_dllp, nak,
                        tlp_body)
from frp_types import package
from rx_model import (ERR_CNT_W, ERR_DELAY, RX_SLOTS, SLOTS, VCS, AckNakModel, DllpPacket, Packer,
                      RxModel, Tlp)

PKG = package()
RX_TLP = PKG["rx_tlp_beat_t"]
FC = PKG["dl_fc_t"]
FC_SLOT = PKG["dl_fc_slot_t"]
ACKNAK = PKG["dl_acknak_t"]
CFG = PKG["frp_cfg_t"]
CTM = PKG["ctm_t"]
WATCHDOG_CYCLES = 20000
MAX_ERRORS = 12


# =============================================================================
# Stimulus
# =============================================================================

class Partner:
    """Picks TLP sequence numbers against the receiver's expected one."""

    def __init__(self, rng, expected=0):
        self.rng = rng
        self.expected = expected

    def good(self, body=None):
        tlp = Tlp(self.expected, body or tlp_body(self.rng, self._payload()))
        self.expected = (self.expected + 1) % SEQ_MOD
        return tlp

    def bad(self, crc="bad", flag=False):
        return Tlp(self.expected, tlp_body(self.rng, self._payload()), crc=crc, flag=flag)

    def duplicate(self, distance=None):
        distance = distance or self.rng.choice([1, 2, self.rng.randint(1, 2048), 2048])
        return Tlp((self.expected - distance) % SEQ_MOD, tlp_body(self.rng, self._payload()))

    def ahead(self, distance=None):
        distance = distance or self.rng.choice([1, self.rng.randint(1, 2047), 2047])
        return Tlp((self.expected + distance) % SEQ_MOD, tlp_body(self.rng, self._payload()))

    def _payload(self):
        return self.rng.choice([1, 2, 4, 8, self.rng.randint(1, 24), self.rng.randint(1, 64)])


def random_dllp(rng):
    pick = rng.random()
    if pick < 0.25:
        return DllpPacket(ack(rng.getrandbits(12)))
    if pick < 0.35:
        return DllpPacket(nak(rng.getrandbits(12)))
    if pick < 0.7:
        kind = rng.choice([FC_KIND_INIT1, FC_KIND_INIT2, FC_KIND_UPDATE])
        vc = 0 if rng.random() < 0.85 else rng.randint(1, 7)
        return DllpPacket(fc_dllp(kind, rng.randint(0, 2), rng.getrandbits(8), rng.getrandbits(12), vc))
    if pick < 0.8:
        dllp = Dllp()
        dllp.type = rng.choice([DllpType.NOP, DllpType.PM_ENTER_L1, DllpType.PM_REQ_ACK])
        return DllpPacket(dllp)
    if pick < 0.9:
        return DllpPacket(ack(rng.getrandbits(12)), bad=True)
    return DllpPacket(fc_dllp(FC_KIND_UPDATE, rng.randint(0, 2), rng.getrandbits(8), rng.getrandbits(12)),
                      flag=True)


def random_traffic(rng, packer, partner, count, error_rate=0.1, dllp_rate=0.3):
    for _ in range(count):
        pick = rng.random()
        if pick < dllp_rate:
            packer.add(random_dllp(rng))
            continue
        pick = rng.random()
        if pick >= error_rate:
            packer.add(partner.good())
        else:
            choice = rng.choice(["bad", "null", "flag", "dup", "ahead"])
            if choice == "bad":
                packer.add(partner.bad())
            elif choice == "null":
                packer.add(partner.bad(crc="null", flag=True))
            elif choice == "flag":
                packer.add(partner.bad(crc=rng.choice(["bad", "good"]), flag=True))
            elif choice == "dup":
                packer.add(partner.duplicate())
            else:
                packer.add(partner.ahead())


def spread(rng, beats, start=0, gap_chance=0.3, gap_max=4):
    """Cycle of each beat, with runs of cycles without a valid beat."""
    schedule = {}
    cycle = start
    for index in range(len(beats)):
        if rng.random() < gap_chance:
            cycle += rng.randint(1, gap_max)
        schedule[cycle] = index
        cycle += 1
    return schedule, cycle


# =============================================================================
# Bench
# =============================================================================

class RxBench:
    def __init__(self, dut, seed, ack_latency=16, vc1_en=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ack_latency = ack_latency
        self.vc1_en = vc1_en
        self.errors = []

    def _cfg(self, vc1_en):
        return CFG.pack({"ack_latency": self.ack_latency, "vc": {"vc1_en": int(vc1_en)}})

    async def start(self, clock=True):
        self.dut.rst_ni.value = 0
        if clock:
            self.dut.clk_i.value = 0
        self.dut.cfg_i.value = self._cfg(self.vc1_en)
        self.dut.ctm_i.value = 0
        self.dut.dl_state_i.value = DL_ACTIVE
        self.dut.acknak_sent_i.value = 0
        self._idle()
        if clock:
            # Inputs come out of time zero with random values, so the clock
            # starts only once reset and the markers are driven.
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=4):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def _idle(self):
        self.dut.lphy_rx_valid_i.value = 0
        self.dut.lphy_rx_data_i.value = 0
        for name in ("sop", "sop_pos", "sop_dllp", "eop", "eop_pos", "eop_err"):
            getattr(self.dut, f"lphy_rx_{name}_i").value = 0

    def _drive(self, beat):
        if beat is None:
            self._idle()
            self.dut.lphy_rx_data_i.value = self.rng.getrandbits(1024)
            return
        data, sop, sop_pos, sop_dllp, eop, eop_pos, eop_err = beat.ports()
        self.dut.lphy_rx_valid_i.value = 1
        self.dut.lphy_rx_data_i.value = data
        self.dut.lphy_rx_sop_i.value = sop
        self.dut.lphy_rx_sop_pos_i.value = sop_pos
        self.dut.lphy_rx_sop_dllp_i.value = sop_dllp
        self.dut.lphy_rx_eop_i.value = eop
        self.dut.lphy_rx_eop_pos_i.value = eop_pos
        self.dut.lphy_rx_eop_err_i.value = eop_err

    def _sample(self):
        dut = self.dut
        tlp_raw = dut.rx_tlp_o.value.to_unsigned()
        return {
            "tlp": RX_TLP.unpack(tlp_raw) if tlp_raw >> (RX_TLP.width - 1) else None,
            "fc": dut.rx_fc_o.value.to_unsigned(),
            "slots": dut.rx_fc_slots_o.value.to_unsigned(),
            "discard": dut.vc_discard_o.value.to_unsigned(),
            "acknak": ACKNAK.unpack(dut.rx_acknak_o.value.to_unsigned()),
            "seen": int(dut.rx_tlp_seen_o.value),
            "req": ACKNAK.unpack(dut.acknak_req_o.value.to_unsigned()),
            "err": dut.err_o.value.to_unsigned(),
        }

    async def run(self, beats, schedule, end, model, state_at=lambda c: DL_ACTIVE,
                  ctm_at=lambda c: 0, send_chance=0.3, send_delay_max=0, vc1_at=None):
        """Drive the schedule for end cycles and return the samples."""
        assert end < WATCHDOG_CYCLES, "cycle watchdog: schedule longer than the limit"
        samples = {}
        sent = set()
        waiting = 0
        for cycle in range(end):
            state = state_at(cycle)
            self.dut.dl_state_i.value = state
            if vc1_at is not None:
                self.dut.cfg_i.value = self._cfg(vc1_at(cycle))
            self.dut.ctm_i.value = CTM.pack({"active": ctm_at(cycle) & 1, "clear": (ctm_at(cycle) >> 1) & 1})
            index = schedule.get(cycle)
            self._drive(None if index is None else beats[index])
            send = 0
            seen = samples.get(cycle)
            if seen and seen["req"]["valid"] and cycle + 1 not in model.events:
                waiting += 1
                if self.rng.random() < send_chance and waiting > send_delay_max:
                    send = 1
                    waiting = 0
                    sent.add(cycle)
            self.dut.acknak_sent_i.value = send
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            samples[cycle + 1] = self._sample()
            await FallingEdge(self.dut.clk_i)
        self._idle()
        self.dut.acknak_sent_i.value = 0
        return samples, sent

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def error(self, text):
        self.errors.append(text)

    def check(self, samples, sent, model, state_at=lambda c: DL_ACTIVE, skip_req=(), ctm_at=lambda c: 0,
              may_drop=()):
        acknak = AckNakModel(model)
        for cycle in sorted(samples):
            sample = samples[cycle]
            if not (cycle in may_drop and sample["tlp"] is None):
                self._check_output(cycle, sample["tlp"], model.outputs.get(cycle))
            self._check_reports(cycle, sample, model.reports.get(cycle),
                                model.reports.get(cycle - ERR_DELAY))
            active = state_at(cycle - 5) == DL_ACTIVE and not ctm_at(cycle - 5)
            expected = acknak.step(cycle, (cycle - 1) in sent, active)
            if cycle not in skip_req:
                self._check_request(cycle, sample["req"], expected)
            if len(self.errors) >= MAX_ERRORS:
                break
        assert not self.errors, "\n".join(self.errors[:MAX_ERRORS])

    def _check_output(self, cycle, seen, expected):
        if expected is None:
            if seen is not None:
                self.error(f"cycle {cycle}: rx_tlp valid with no beat expected "
                           f"(sop {seen['sop']:05b} eop {seen['eop']:05b})")
            return
        if seen is None:
            self.error(f"cycle {cycle}: rx_tlp beat missing (expected sops {expected['sops']}, "
                       f"eops {[e[0] for e in expected['eops']]})")
            return
        sops = [seen["sop_pos"][i] for i in range(RX_SLOTS) if seen["sop"] >> i & 1]
        if seen["sop"] != (1 << len(sops)) - 1 or sops != expected["sops"]:
            self.error(f"cycle {cycle}: sop {seen['sop']:05b} at {sops}, expected {expected['sops']}")
        eops = [i for i in range(RX_SLOTS) if seen["eop"] >> i & 1]
        want = expected["eops"]
        if seen["eop"] != (1 << len(want)) - 1:
            self.error(f"cycle {cycle}: eop {seen['eop']:05b}, expected at {[e[0] for e in want]}")
        else:
            for slot, (pos, ok, header) in enumerate(want):
                got_ok = seen["eop_ok"] >> slot & 1
                if seen["eop_pos"][slot] != pos or got_ok != int(ok):
                    self.error(f"cycle {cycle}: eop slot {slot} at {seen['eop_pos'][slot]} ok {got_ok}, "
                               f"expected at {pos} ok {int(ok)}")
                words = [(seen["eop_hdr"][slot] >> (32 * i)) & 0xFFFFFFFF for i in range(4)]
                if words != header:
                    self.error(f"cycle {cycle}: eop_hdr slot {slot} {[hex(w) for w in words]}, "
                               f"expected {[hex(w) for w in header]}")
        data = seen["data"]
        for pos, word in expected["owned"].items():
            got = (data >> (32 * pos)) & 0xFFFFFFFF
            if got != word:
                self.error(f"cycle {cycle}: data DW {pos} {got:#010x}, expected {word:#010x}")
                break

    def _check_reports(self, cycle, sample, report, err_report):
        err = err_report["err"] if err_report else 0
        if sample["err"] != err:
            self.error(f"cycle {cycle}: err_o {sample['err']:#x}, expected {err:#x}")
        if report and report["seen"] and not sample["seen"]:
            self.error(f"cycle {cycle}: rx_tlp_seen low after a good TLP")
        if sample["seen"] and not (report and report["seen_maybe"]):
            self.error(f"cycle {cycle}: rx_tlp_seen high with no good TLP")
        want = report["acknak"] if report else None
        got = sample["acknak"]
        if want is None and got["valid"]:
            self.error(f"cycle {cycle}: rx_acknak valid with no Ack or Nak received")
        if want is not None and (not got["valid"] or got["nak"] != int(want[0]) or got["seq"] != want[1]):
            self.error(f"cycle {cycle}: rx_acknak {got}, expected nak {int(want[0])} seq {want[1]}")
        for vc in range(VCS):
            for fc_type in range(3):
                index = vc * 3 + fc_type
                got = FC.unpack((sample["fc"] >> (FC.width * index)) & ((1 << FC.width) - 1))
                want = report["fc"][vc][fc_type] if report else None
                if want is None:
                    if got["valid"]:
                        self.error(f"cycle {cycle}: rx_fc[{vc}][{fc_type}] valid with no DLLP received")
                elif (not got["valid"] or (got["kind"], got["hdr"], got["data"]) != want):
                    self.error(f"cycle {cycle}: rx_fc[{vc}][{fc_type}] {got}, expected kind/hdr/data {want}")
        for slot in range(SLOTS):
            got = FC_SLOT.unpack((sample["slots"] >> (FC_SLOT.width * slot)) & ((1 << FC_SLOT.width) - 1))
            want = report["slots"].get(slot) if report else None
            if want is None:
                if got["valid"]:
                    self.error(f"cycle {cycle}: rx_fc_slots[{slot}] valid with no flow control DLLP there")
            elif (not got["valid"]
                  or (got["vc"], got["kind"], got["fc_type"], got["hdr"], got["data"]) != want):
                self.error(f"cycle {cycle}: rx_fc_slots[{slot}] {got}, expected vc/kind/type/hdr/data {want}")
        discard = err_report["discard"] if err_report else 0
        if sample["discard"] != discard:
            self.error(f"cycle {cycle}: vc_discard_o {sample['discard']}, expected {discard}")

    def _check_request(self, cycle, got, expected):
        valid, nak_owed, seq = expected
        if valid is None:
            return
        if got["valid"] != valid:
            self.error(f"cycle {cycle}: acknak_req valid {got['valid']}, expected {valid}")
        elif valid and (got["nak"] != nak_owed or got["seq"] != seq):
            self.error(f"cycle {cycle}: acknak_req nak {got['nak']} seq {got['seq']}, "
                       f"expected nak {nak_owed} seq {seq}")


async def run_traffic(bench, packer, state_at=lambda c: DL_ACTIVE, gap_chance=0.3,
                      send_chance=0.3, send_delay_max=0, tail=60):
    packer.pad_to_beat()
    beats = packer.beats()
    schedule, end = spread(bench.rng, beats, gap_chance=gap_chance)
    model = RxModel(bench.ack_latency, vc1_en=bench.vc1_en)
    model.run(schedule, beats, state_at)
    samples, sent = await bench.run(beats, schedule, end + tail, model, state_at=state_at,
                                    send_chance=send_chance, send_delay_max=send_delay_max)
    bench.check(samples, sent, model, state_at=state_at)
    return model, samples, sent


def outcomes(packer):
    counts = {}
    for packet in packer.packets:
        if packet.is_tlp:
            counts[packet.outcome] = counts.get(packet.outcome, 0) + 1
    return counts


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_dl_rx_random_traffic(dut):
    """Random TLPs and DLLPs with errors, idle DWs and gaps between beats."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=24)
    await bench.start()
    packer = Packer(bench.rng)
    random_traffic(bench.rng, packer, Partner(bench.rng), 600)
    await run_traffic(bench, packer)
    counts = outcomes(packer)
    dut._log.info(f"TLP outcomes {counts}")
    for outcome in ("accept", "bad", "nullified", "duplicate", "gap"):
        assert counts.get(outcome, 0) > 0, f"no TLP with outcome {outcome} was generated"


@cocotb.test()
async def test_dl_rx_dense_beats(dut):
    """Short packets back to back, so beats carry four starts and four ends."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=8)
    await bench.start()
    packer = Packer(bench.rng, idle_chance=0.05, idle_max=1)
    partner = Partner(bench.rng)
    for _ in range(500):
        pick = bench.rng.random()
        if pick < 0.3:
            packer.add(random_dllp(bench.rng))
        elif pick < 0.85:
            packer.add(partner.good(tlp_body(bench.rng, kind=bench.rng.choice(["mrd32", "cpl", "mrd64"]))))
        else:
            packer.add(partner.bad(crc=bench.rng.choice(["bad", "null"]), flag=bench.rng.random() < 0.5))
    await run_traffic(bench, packer, gap_chance=0.1, send_chance=0.5)
    full = sum(1 for beat in packer.beats() if len(beat.eops) == 4)
    assert full > 20, f"only {full} beats with four ends"


@cocotb.test()
async def test_dl_rx_five_markers(dut):
    """Output beats with five ends and five starts, mixed good and bad TLPs."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=12)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng, idle_chance=0.0)
    partner = Partner(rng)

    def body(size):
        if size == 3:
            return tlp_body(rng, kind="mrd32")
        if size == 4:
            return tlp_body(rng, kind="mrd64")
        return tlp_body(rng, payload_dws=size - 4, kind="mwr64")

    for repeat in range(6):
        # Four LCRCs in one beat at DWs 1, 9, 17 and 25, and a fifth TLP whose
        # LCRC is DW 0 of the next beat, so its end moves back to DW 31.
        packer.pad_to_beat()
        packer.position += 32 - 9
        packer.add(partner.good(body(9)), gap=0)
        sizes = [6, 6, 6, 5]
        for size in sizes:
            if rng.random() < 0.4 + 0.1 * repeat:
                packer.add(Tlp(partner.expected, body(size), crc=rng.choice(["bad", "null"]),
                               flag=rng.random() < 0.5), gap=0)
            else:
                packer.add(partner.good(body(size)), gap=0)
        # A sequence DW at DW 31 puts the start at DW 0 of the next beat, which
        # then holds four more starts.
        packer.pad_to_beat()
        packer.position += 31
        packer.add(partner.good(body(4)), gap=0)
        for _ in range(3):
            packer.add(partner.good(body(4)), gap=0)
        packer.add(partner.good(body(20)), gap=0)
        packer.pad_to_beat()
        packer.add(DllpPacket(ack(repeat)), gap=0)
    await run_traffic(bench, packer, gap_chance=0.2, send_chance=0.5)
    beats = packer.beats()
    five_eops = sum(1 for index in range(len(beats)) if _output_ends(beats, index) == 5)
    five_sops = sum(1 for index in range(len(beats)) if _output_starts(beats, index) == 5)
    assert five_eops >= 6 and five_sops >= 6, f"five-end beats {five_eops}, five-start beats {five_sops}"


def _output_ends(beats, index):
    count = 0
    for beat in beats:
        for _, packet in beat.eops:
            if packet.is_tlp and (packet.end[0] * 32 + packet.end[1] - 1) // 32 == index:
                count += 1
    return count


def _output_starts(beats, index):
    count = 0
    for beat in beats:
        for _, packet in beat.sops:
            if packet.is_tlp and (packet.start[0] * 32 + packet.start[1] + 1) // 32 == index:
                count += 1
    return count


@cocotb.test()
async def test_dl_rx_four_ends_mixed(dut):
    """Four TLPs ending in one beat, every mix of good, bad, nullified and duplicate."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=10)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng, idle_chance=0.0)
    partner = Partner(rng)
    for mask in range(81):
        packer.pad_to_beat()
        packer.position += rng.randint(0, 3)
        code = mask
        for _ in range(4):
            kind = code % 3
            code //= 3
            body = tlp_body(rng, kind=rng.choice(["mrd32", "mrd64", "cpl"]))
            if kind == 0:
                packer.add(partner.good(body), gap=0)
            elif kind == 1:
                packer.add(Tlp(partner.expected, body, crc=rng.choice(["bad", "null"]), flag=rng.random() < 0.5),
                           gap=0)
            else:
                packer.add(rng.choice([partner.duplicate(), partner.ahead()]), gap=0)
    await run_traffic(bench, packer, gap_chance=0.3, send_chance=0.4)
    counts = outcomes(packer)
    dut._log.info(f"TLP outcomes {counts}")


def reported(samples, error):
    """Sum of one error kind's counts over every sampled cycle."""
    mask = (1 << ERR_CNT_W) - 1
    return sum((sample["err"] >> (ERR_CNT_W * error)) & mask for sample in samples.values())


@cocotb.test()
async def test_dl_rx_error_counts(dut):
    """Four bad, nullified or duplicate TLPs or four bad DLLPs in one beat count four."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=10)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng, idle_chance=0.0)
    partner = Partner(rng)
    injected = {ERR_BAD_TLP: 0, ERR_NULLIFIED: 0, ERR_DUP_TLP: 0, ERR_BAD_DLLP: 0}

    def beat_of(make, error, count=4):
        packer.pad_to_beat()
        for _ in range(count):
            packer.add(make(), gap=0)
        injected[error] += count

    for repeat in range(6):
        packer.pad_to_beat()
        packer.add(partner.good(tlp_body(rng, kind="mrd32")), gap=0)
        beat_of(lambda: Tlp(partner.expected, tlp_body(rng, kind="mrd32"), crc="bad",
                            flag=rng.random() < 0.3), ERR_BAD_TLP)
        beat_of(lambda: Tlp(partner.expected, tlp_body(rng, kind="mrd32"), crc="null", flag=True),
                ERR_NULLIFIED)
        beat_of(lambda: Tlp((partner.expected - 1) % SEQ_MOD, tlp_body(rng, kind="mrd32")),
                ERR_DUP_TLP)
        beat_of(lambda: DllpPacket(ack(rng.getrandbits(12)), bad=True), ERR_BAD_DLLP)
        beat_of(lambda: DllpPacket(ack(rng.getrandbits(12)), flag=True), ERR_BAD_DLLP,
                count=rng.randint(2, 4))
        # one beat with a mix: two bad TLPs, a duplicate and a bad DLLP
        packer.pad_to_beat()
        packer.add(Tlp(partner.expected, tlp_body(rng, kind="mrd32"), crc="bad"), gap=0)
        packer.add(Tlp((partner.expected - 2) % SEQ_MOD, tlp_body(rng, kind="mrd64")), gap=0)
        packer.add(Tlp(partner.expected, tlp_body(rng, kind="mrd32"), crc="bad"), gap=0)
        packer.add(DllpPacket(ack(repeat), bad=True), gap=0)
        injected[ERR_BAD_TLP] += 2
        injected[ERR_DUP_TLP] += 1
        injected[ERR_BAD_DLLP] += 1
    model, samples, _ = await run_traffic(bench, packer, gap_chance=0.2, send_chance=0.5)
    for error, count in injected.items():
        modelled = sum((report["err"] >> (ERR_CNT_W * error)) & 7 for report in model.reports.values())
        got = reported(samples, error)
        assert modelled == count, f"error {error}: model counts {modelled}, {count} injected"
        assert got == count, f"error {error}: err_o counts {got}, {count} injected"
    full = sum(1 for beat in packer.beats() if len(beat.eops) == 4)
    assert full >= 24, f"only {full} beats with four ends"


@cocotb.test()
async def test_dl_rx_sequence_wrap(dut):
    """NEXT_RCV_SEQ runs through 4095 to 0 with duplicates and gaps around the wrap."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=40)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng, idle_chance=0.0)
    partner = Partner(rng)
    while partner.expected < 4090:
        packer.add(partner.good(tlp_body(rng, kind="mrd32")), gap=0)
    for _ in range(60):
        pick = rng.random()
        if pick < 0.7:
            packer.add(partner.good(tlp_body(rng, kind=rng.choice(["mrd32", "mwr32"]))))
        elif pick < 0.85:
            packer.add(partner.duplicate(rng.choice([1, 2, 5, 2048])))
        else:
            packer.add(partner.ahead(rng.choice([1, 3, 2047])))
    await run_traffic(bench, packer, gap_chance=0.05, send_chance=0.2)
    wrapped = [p for p in packer.packets if p.is_tlp and p.outcome == "accept" and p.seq < 20]
    assert len(wrapped) > 5 and any(p.seq == 4095 and p.outcome == "accept" for p in packer.packets), \
        "the sequence did not wrap"


@cocotb.test()
async def test_dl_rx_nak_scheduled(dut):
    """Bursts of bad TLPs give one Nak each until a TLP is accepted again."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=30)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng)
    partner = Partner(rng)
    for _ in range(40):
        for _ in range(rng.randint(1, 4)):
            packer.add(partner.good())
        for _ in range(rng.randint(1, 5)):
            packer.add(rng.choice([partner.bad(), partner.ahead(), partner.bad(crc="bad", flag=True)]),
                       gap=rng.randint(0, 40))
        if rng.random() < 0.3:
            packer.add(partner.duplicate())
        packer.position += rng.randint(0, 200)
    await run_traffic(bench, packer, gap_chance=0.3, send_chance=0.15, send_delay_max=3)


@cocotb.test()
async def test_dl_rx_ack_latency(dut):
    """Accepted TLPs are Acked only when the latency timer expires, then coalesced."""
    for number, latency in enumerate((5, 37, 200)):
        bench = RxBench(dut, cocotb.RANDOM_SEED + latency, ack_latency=latency)
        await bench.start(clock=number == 0)
        packer = Packer(bench.rng, idle_chance=0.5, idle_max=64)
        partner = Partner(bench.rng)
        for _ in range(120):
            packer.add(partner.good())
            if bench.rng.random() < 0.1:
                packer.position += bench.rng.randint(latency, 3 * latency)
        _, samples, sent = await run_traffic(bench, packer, gap_chance=0.4, send_chance=0.7,
                                             tail=latency + 40)
        accepted = outcomes(packer).get("accept", 0)
        assert 0 < len(sent) < accepted // 2, f"{len(sent)} Acks for {accepted} TLPs"


@cocotb.test()
async def test_dl_rx_link_states(dut):
    """Outside DL_Active TLPs are not accepted, DLLPs are still decoded."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=16)
    await bench.start()
    rng = bench.rng
    phases = [(DL_INACTIVE, 0), (DL_INIT1, 0), (DL_INIT2, 0), (DL_ACTIVE, 0), (DL_INIT1, 0), (DL_ACTIVE, 0)]
    packer = Packer(rng)
    marks = []
    for state, _ in phases:
        packer.pad_to_beat()
        marks.append((packer.position // 32, state))
        partner = Partner(rng)
        for _ in range(40):
            if rng.random() < 0.4:
                packer.add(random_dllp(rng))
            else:
                packer.add(rng.choice([partner.good, partner.good, partner.bad, partner.ahead,
                                       lambda: partner.bad(crc="null", flag=True)])())
        packer.pad_to_beat()
        packer.position += 32 * 8
    packer.pad_to_beat()
    beats = packer.beats()
    schedule, end = spread(rng, beats, gap_chance=0.2)
    beat_state = {}
    current = DL_INACTIVE
    bounds = dict(marks)
    for index in range(len(beats)):
        current = bounds.get(index, current)
        beat_state[index] = current
    cycle_state = {}
    state = DL_INACTIVE
    for cycle in range(end + 60):
        if cycle in schedule:
            state = beat_state[schedule[cycle]]
        cycle_state[cycle] = state
    state_at = lambda c: cycle_state.get(c, DL_INACTIVE)
    # The state changes after eight idle beats, so no TLP is in flight.
    model = RxModel(bench.ack_latency)
    model.run(schedule, beats, state_at)
    samples, sent = await bench.run(beats, schedule, end + 60, model, state_at=state_at, send_chance=0.3)
    changes = [c for c in range(1, end + 60) if state_at(c) != state_at(c - 1)]
    skip = {c + d for c in changes for d in range(0, 8)}
    bench.check(samples, sent, model, state_at=state_at, skip_req=skip)
    counts = outcomes(packer)
    assert counts.get("inactive", 0) > 50 and counts.get("accept", 0) > 20, counts


@cocotb.test()
async def test_dl_rx_containment(dut):
    """ctm active stops accepts and clears the sequence state, as does a clear pulse."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=16)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng)
    partner = Partner(rng)
    for _ in range(30):
        packer.add(partner.good())
    packer.pad_to_beat()
    packer.position += 32 * 8
    active_from = packer.position // 32
    for _ in range(20):
        packer.add(partner.good())
    packer.pad_to_beat()
    packer.position += 32 * 8
    active_to = packer.position // 32
    partner = Partner(rng)
    for _ in range(30):
        packer.add(partner.good())
    packer.pad_to_beat()
    packer.position += 32 * 8
    clear_at = packer.position // 32 - 4
    partner = Partner(rng)
    for _ in range(30):
        packer.add(partner.good())
    packer.pad_to_beat()
    beats = packer.beats()
    schedule = {index: index for index in range(len(beats))}
    end = len(beats) + 60

    def ctm_at(cycle):
        if active_from <= cycle < active_to:
            return 1
        return 2 if cycle == clear_at else 0

    model = RxModel(bench.ack_latency)
    model.run(schedule, beats, lambda c: DL_ACTIVE, ctm_at=ctm_at)
    samples, sent = await bench.run(beats, schedule, end, model, ctm_at=ctm_at, send_chance=0.5)
    # The specification does not say whether beats still reach rx_tlp during
    # containment, so a beat may be missing there. One that appears must
    # carry no accept.
    skip = set(range(active_from, active_to + 8)) | set(range(clear_at, clear_at + 8))
    bench.check(samples, sent, model, skip_req=skip, ctm_at=ctm_at, may_drop=skip)
    for cycle in range(active_from + 8, active_to):
        if samples[cycle]["req"]["valid"]:
            bench.error(f"cycle {cycle}: acknak_req valid during containment")
    assert not bench.errors, "\n".join(bench.errors[:MAX_ERRORS])
    counts = outcomes(packer)
    assert counts.get("accept", 0) == 90 and counts.get("inactive", 0) == 20, counts


@cocotb.test()
async def test_dl_rx_nak_owed_at_teardown(dut):
    """A Nak still owed when containment starts, or when DL_Active is left, is withdrawn without being sent."""
    for number, teardown in enumerate(("containment", "state")):
        bench = RxBench(dut, cocotb.RANDOM_SEED + number, ack_latency=16)
        await bench.start(clock=number == 0)
        packer = Packer(bench.rng, idle_chance=0.0)
        partner = Partner(bench.rng)
        for _ in range(8):
            packer.add(partner.good())
        packer.add(partner.bad())
        packer.pad_to_beat()
        bad_beat = packer.position // 32
        packer.position += 32 * 40
        packer.pad_to_beat()
        beats = packer.beats()
        schedule = {index: index for index in range(len(beats))}
        # the Nak is offered six cycles after its beat and never sent
        down = bad_beat + 20
        ctm_at = (lambda c: int(c >= down)) if teardown == "containment" else (lambda c: 0)
        state_at = (lambda c: DL_ACTIVE if c < down else DL_INACTIVE) if teardown == "state" \
            else (lambda c: DL_ACTIVE)
        model = RxModel(bench.ack_latency)
        model.run(schedule, beats, state_at, ctm_at=ctm_at)
        samples, _ = await bench.run(beats, schedule, len(beats) + 20, model, state_at=state_at,
                                     ctm_at=ctm_at, send_chance=0.0)
        owed = [c for c in range(down - 8, down + 1) if samples[c]["req"]["valid"] and samples[c]["req"]["nak"]]
        assert owed == list(range(down - 8, down + 1)), \
            f"{teardown}: Nak not owed up to the teardown at cycle {down}, owed in {owed}"
        late = [c for c in range(down + 2, len(beats) + 20) if samples[c]["req"]["valid"]]
        assert not late, f"{teardown}: Ack or Nak still requested after the teardown, in cycles {late[:8]}"


@cocotb.test()
async def test_dl_rx_random_initial_state(dut):
    """From random initial values, reset then traffic as in the random test."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=20)
    await bench.start()
    packer = Packer(bench.rng)
    random_traffic(bench.rng, packer, Partner(bench.rng), 200)
    await run_traffic(bench, packer)


@cocotb.test()
async def test_dl_rx_latency(dut):
    """A TLP alone reaches rx_tlp exactly six cycles after its beat."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=16)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng, idle_chance=0.0)
    partner = Partner(rng)
    packer.add(partner.good(tlp_body(rng, kind="mrd32")), gap=3)
    packer.pad_to_beat()
    beats = packer.beats()
    schedule = {2: 0}
    model = RxModel(bench.ack_latency)
    model.run(schedule, beats, lambda c: DL_ACTIVE)
    samples, sent = await bench.run(beats, schedule, 40, model, send_chance=1.0)
    bench.check(samples, sent, model)
    valid = [c for c, s in samples.items() if s["tlp"] is not None]
    assert valid == [8], f"rx_tlp valid in cycles {valid}, expected only cycle 8 (beat in cycle 2)"


@cocotb.test()
async def test_dl_rx_reset_mid_traffic(dut):
    """Reset in the middle of a TLP, then a TLP in the first cycle after reset."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=16)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng)
    partner = Partner(rng)
    for _ in range(40):
        packer.add(partner.good(tlp_body(rng, payload_dws=40, kind="mwr32")))
    beats = packer.beats()
    schedule = {index: index for index in range(len(beats))}
    model = RxModel(bench.ack_latency)
    model.run(schedule, beats, lambda c: DL_ACTIVE)
    await bench.run(beats, schedule, len(beats) // 2, model, send_chance=0.0)
    bench.dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    bench.dut.rst_ni.value = 1
    packer = Packer(rng, idle_chance=0.2)
    partner = Partner(rng)
    packer.add(partner.good(), gap=0)
    for _ in range(60):
        packer.add(rng.choice([partner.good, partner.good, partner.bad, lambda: random_dllp(rng)])())
    await run_traffic(bench, packer, gap_chance=0.0)
    assert packer.packets[0].outcome == "accept", "the TLP in the first cycle after reset was not accepted"


# =============================================================================
# VC IDs of flow control DLLPs
# =============================================================================

# Type bytes next to the flow control encodings that are not flow control
# DLLPs: bit 3 set, or type 11
NOT_FC_TYPES = (0x48, 0x4F, 0x58, 0x68, 0x70, 0x71, 0xB0, 0xB1, 0xC8, 0xF0, 0xF7)


def vc_dllp(rng, vc=None):
    kind = rng.choice([FC_KIND_INIT1, FC_KIND_INIT2, FC_KIND_UPDATE])
    if vc is None:
        vc = rng.choice([0, 0, 0, 1, 1, 1, 2, 3, 4, 5, 6, 7])
    return DllpPacket(fc_dllp(kind, rng.randint(0, 2), rng.getrandbits(8), rng.getrandbits(12), vc)), vc


def not_fc_dllp(rng):
    raw = bytes([rng.choice(NOT_FC_TYPES), rng.getrandbits(8), rng.getrandbits(8), rng.getrandbits(8)])
    return DllpPacket(raw=raw)


def vc_traffic(rng, packer, partner, count):
    """TLPs, Acks and flow control DLLPs of every VC ID; returns good ones per VC ID."""
    per_vc = [0] * 8
    for _ in range(count):
        pick = rng.random()
        if pick < 0.45:
            packet, vc = vc_dllp(rng)
            per_vc[vc] += 1
            packer.add(packet)
        elif pick < 0.5:
            packer.add(not_fc_dllp(rng))
        elif pick < 0.55:
            packer.add(DllpPacket(fc_dllp(FC_KIND_UPDATE, rng.randint(0, 2), 1, 1, rng.randint(0, 7)),
                                  bad=True))
        elif pick < 0.65:
            packer.add(DllpPacket(rng.choice([ack, nak])(rng.getrandbits(12))))
        else:
            packer.add(partner.good())
    return per_vc


def discards(samples):
    return sum(sample["discard"] for sample in samples.values())


def fc_reports(model, vc):
    return sum(1 for report in model.reports.values() for item in report["slots"].values() if item[0] == vc)


@cocotb.test()
async def test_dl_rx_vc1_enabled(dut):
    """With VC1 enabled, VC0 and VC1 flow control DLLPs pass with their VC, VC 2 to 7 are counted."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=20, vc1_en=True)
    await bench.start()
    packer = Packer(bench.rng, idle_chance=0.1, idle_max=3)
    per_vc = vc_traffic(bench.rng, packer, Partner(bench.rng), 700)
    model, samples, _ = await run_traffic(bench, packer, gap_chance=0.2)
    want = sum(per_vc[2:])
    modelled = sum(report["discard"] for report in model.reports.values())
    assert modelled == want, f"model discards {modelled}, {want} DLLPs of VC 2 to 7 sent"
    assert discards(samples) == want, f"vc_discard_o sums to {discards(samples)}, {want} DLLPs of VC 2 to 7 sent"
    assert fc_reports(model, 1) >= 20 and fc_reports(model, 0) >= 20, \
        f"VC0 reports {fc_reports(model, 0)}, VC1 reports {fc_reports(model, 1)}"


@cocotb.test()
async def test_dl_rx_vc1_disabled(dut):
    """With VC1 disabled, flow control DLLPs of VC 1 to 7 are all discarded and counted."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=20, vc1_en=False)
    await bench.start()
    packer = Packer(bench.rng, idle_chance=0.1, idle_max=3)
    per_vc = vc_traffic(bench.rng, packer, Partner(bench.rng), 700)
    model, samples, _ = await run_traffic(bench, packer, gap_chance=0.2)
    want = sum(per_vc[1:])
    assert per_vc[1] >= 20, f"only {per_vc[1]} DLLPs of VC1 sent"
    assert discards(samples) == want, f"vc_discard_o sums to {discards(samples)}, {want} DLLPs of VC 1 to 7 sent"
    assert fc_reports(model, 1) == 0


@cocotb.test()
async def test_dl_rx_vc_discard_dense(dut):
    """Four discarded DLLPs in one beat count four, beside passed ones and Acks."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=12, vc1_en=True)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng, idle_chance=0.0)
    sent = 0
    for _ in range(40):
        packer.pad_to_beat()
        count = rng.randint(1, 4)
        for slot in range(4):
            if slot < count:
                packet, _ = vc_dllp(rng, vc=rng.randint(2, 7))
                sent += 1
            else:
                packet = rng.choice([vc_dllp(rng, vc=rng.randint(0, 1))[0], DllpPacket(ack(rng.getrandbits(12)))])
            packer.add(packet, gap=0)
    model, samples, _ = await run_traffic(bench, packer, gap_chance=0.3)
    assert discards(samples) == sent, f"vc_discard_o sums to {discards(samples)}, {sent} sent"
    fours = sum(1 for sample in samples.values() if sample["discard"] == 4)
    assert fours >= 3, f"only {fours} beats with four discards"


@cocotb.test()
async def test_dl_rx_vc1_enable_changes(dut):
    """The VC1 enable set and cleared between bursts decides each VC1 DLLP."""
    bench = RxBench(dut, cocotb.RANDOM_SEED, ack_latency=16)
    await bench.start()
    rng = bench.rng
    packer = Packer(rng)
    partner = Partner(rng)
    marks = []
    for enable in (0, 1, 0, 1, 1, 0):
        packer.pad_to_beat()
        marks.append((packer.position // 32, enable))
        vc_traffic(rng, packer, partner, 80)
        packer.pad_to_beat()
        packer.position += 32 * 8
    packer.pad_to_beat()
    beats = packer.beats()
    schedule, end = spread(rng, beats, gap_chance=0.2)
    bounds = dict(marks)
    beat_enable = {}
    current = 0
    for index in range(len(beats)):
        current = bounds.get(index, current)
        beat_enable[index] = current
    cycle_enable = {}
    enable = 0
    for cycle in range(end + 60):
        if cycle in schedule:
            enable = beat_enable[schedule[cycle]]
        cycle_enable[cycle] = enable
    vc1_at = lambda c: cycle_enable.get(c, 0)
    # The enable changes after eight idle beats, so no DLLP is in flight.
    model = RxModel(bench.ack_latency)
    model.run(schedule, beats, lambda c: DL_ACTIVE, vc1_at=vc1_at)
    samples, sent = await bench.run(beats, schedule, end + 60, model, send_chance=0.3, vc1_at=vc1_at)
    bench.check(samples, sent, model)
    passed = fc_reports(model, 1)
    dropped = sum(report["discard"] for report in model.reports.values())
    assert passed >= 20 and dropped >= 40, f"VC1 passed {passed}, discards {dropped}"
