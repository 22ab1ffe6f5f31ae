# =============================================================================
# test_link_ctrl.py : link control unit tests of the VC1 flow control
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from frp_types import package
from lc_model import (DL_ACTIVE, DL_INACTIVE, FC_KIND_INIT1, FC_KIND_INIT2, FC_KIND_UPDATE, VC_INIT1,
                      VC_INIT2, VC_OFF, VC_READY, Vc1Model)

PKG = package()
CFG = PKG["frp_cfg_t"]
CTM = PKG["ctm_t"]
FC = PKG["dl_fc_t"]
FC_SLOT = PKG["dl_fc_slot_t"]
CREDIT = PKG["fc_credit_t"]
MPS = PKG["tx_mps_t"]
ERR_CNT_W = 3
ERR_FCPE = 9
ERR_VC_DISABLE = 24
SLOTS = 4
WATCHDOG_CYCLES = 40000


# =============================================================================
# Partner and transmit stand-in
# =============================================================================

class Partner:
    """Flow control DLLPs of the far side, as the receive data link reports them.

    Each VC sends InitFC1 sets, then InitFC2 sets, then UpdateFCs, from the
    cycles a test chooses. Later sets carry other values than the first, so
    only the first of each type may be recorded.
    """

    def __init__(self, rng, resend=15):
        self.rng = rng
        self.resend = resend
        self.plan = {0: None, 1: None}
        self.values = {0: self._values(), 1: self._values()}
        self.extra = []

    @staticmethod
    def legal(rng):
        return [(rng.randint(1, 128), rng.choice([0, rng.randint(8, 2048), 8, 16, 31, 32])),
                (rng.randint(1, 128), rng.choice([0, rng.randint(1, 2048)])),
                (rng.choice([0, rng.randint(1, 128)]), rng.choice([0, rng.randint(8, 2048), 15, 16]))]

    def _values(self):
        return self.legal(self.rng)

    def start(self, vc, init1_at, init2_at, update_at=None, init2_only=False):
        self.plan[vc] = (init1_at, init2_at, update_at, init2_only)

    def stop(self, vc):
        self.plan[vc] = None

    def dllps(self, cycle):
        out = []
        for vc, plan in self.plan.items():
            if plan is None:
                continue
            init1_at, init2_at, update_at, init2_only = plan
            if update_at is not None and cycle >= update_at:
                if self.rng.random() < 0.05:
                    out.append((vc, FC_KIND_UPDATE, self.rng.randint(0, 1), self.rng.getrandbits(8),
                                self.rng.getrandbits(12)))
                continue
            if cycle < init1_at:
                continue
            phase = FC_KIND_INIT2 if (cycle >= init2_at or init2_only) else FC_KIND_INIT1
            offset = (cycle - init1_at) % self.resend
            if offset < 3:
                first = cycle - init1_at < self.resend
                hdr, data = self.values[vc][offset] if first else self._values()[offset]
                out.append((vc, phase, offset, hdr, data))
        out += [item for item in self.extra if item[0] == cycle]
        self.extra = [item for item in self.extra if item[0] != cycle]
        return [item if len(item) == 5 else item[1:] for item in out]


class InitFcSink:
    """Takes the three DLLPs of each requested set with random gaps."""

    def __init__(self, rng, gap_max=2):
        self.rng = rng
        self.gap_max = gap_max
        self.left = 0
        self.wait = 0
        self.sets = []

    def step(self, request, cycle, vc, phase2):
        """sent for this cycle, given the request sampled in it."""
        if not request:
            self.left = 0
            return 0
        if self.left == 0:
            self.left = 3
            self.wait = self.rng.randint(0, self.gap_max)
            self.start = cycle
        if self.wait:
            self.wait -= 1
            return 0
        self.left -= 1
        if self.left == 0:
            self.sets.append((self.start, cycle, vc, phase2))
            return 1
        self.wait = self.rng.randint(0, self.gap_max)
        return 0


# =============================================================================
# Bench
# =============================================================================

class LcBench:
    def __init__(self, dut, seed, resend=24, mps=2):
        self.dut = dut
        self.rng = random.Random(seed)
        self.resend = resend
        self.mps = mps
        self.partner = Partner(self.rng)
        self.sink = InitFcSink(self.rng)
        self.cycle = 0
        self.trace = []
        self.vc1_en = 0
        self.vc1_idle = 1
        self.vc1_tlp_chance = 0.0
        self.link_up = 0
        self.ctm = 0
        self.down_for = 0
        self.sample = None

    def _cfg(self):
        return CFG.pack({"fc_resend": self.resend, "init_timeout": 0, "mps": self.mps,
                         "vc": {"vc1_en": self.vc1_en}})

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        dut.cfg_i.value = self._cfg()
        dut.ctm_i.value = 0
        dut.lphy_link_up_i.value = 0
        dut.rx_fc_i.value = 0
        dut.rx_fc_slots_i.value = 0
        dut.rx_tlp_seen_i.value = 0
        dut.vc1_tlp_seen_i.value = 0
        dut.vc1_idle_i.value = 1
        dut.retrain_req_i.value = 0
        dut.initfc_sent_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        cycle = self.cycle
        # The LPHY takes LinkUp low while link-disable is high
        if self.sample is not None and self.sample["disable"]:
            self.down_for = max(self.down_for, 3)
        link_up = int(self.link_up and self.down_for == 0)
        self.down_for = max(0, self.down_for - 1)
        dllps = self.partner.dllps(cycle) if link_up else []
        rx_fc = [[None] * 3 for _ in range(2)]
        slots = []
        fc_word = slot_word = 0
        for slot, (vc, kind, fc_type, hdr, data) in enumerate(dllps[:SLOTS]):
            rx_fc[vc][fc_type] = (kind, hdr, data)
            slots.append((vc, kind, fc_type, hdr, data))
            slot_word |= FC_SLOT.pack({"valid": 1, "vc": vc, "kind": kind, "fc_type": fc_type, "hdr": hdr,
                                       "data": data}) << (FC_SLOT.width * slot)
        for vc in range(2):
            for fc_type in range(3):
                fc = rx_fc[vc][fc_type]
                if fc is not None:
                    fc_word |= FC.pack({"valid": 1, "kind": fc[0], "hdr": fc[1], "data": fc[2]}) \
                        << (FC.width * (3 * vc + fc_type))
        vc1_tlp = int(link_up and self.rng.random() < self.vc1_tlp_chance)
        # The request, its VC and phase are registered, so the set can be
        # answered in the cycle that reads them.
        request = int(dut.initfc_req_o.value)
        sent = self.sink.step(request, cycle, int(dut.initfc_vc_o.value), int(dut.initfc_phase2_o.value))
        dut.initfc_sent_i.value = sent
        dut.cfg_i.value = self._cfg()
        dut.ctm_i.value = CTM.pack({"active": self.ctm & 1, "clear": self.ctm >> 1 & 1})
        dut.lphy_link_up_i.value = link_up
        dut.rx_fc_i.value = fc_word
        dut.rx_fc_slots_i.value = slot_word
        dut.rx_tlp_seen_i.value = 0
        dut.vc1_tlp_seen_i.value = vc1_tlp
        dut.vc1_idle_i.value = self.vc1_idle
        await ReadOnly()
        entry = self._sample()
        entry.update({"vc1_en": self.vc1_en, "vc1_idle": self.vc1_idle, "link_up": link_up, "rx_fc": rx_fc,
                      "slots": slots, "vc1_tlp_seen": vc1_tlp, "initfc_sent": sent, "mps": self.mps})
        self.sample = entry
        self.trace.append(entry)
        self.cycle += 1

    def _sample(self):
        dut = self.dut
        partner = dut.partner_fc_o.value.to_unsigned()
        mps = dut.tx_mps_o.value.to_unsigned()
        err = dut.err_o.value.to_unsigned()
        valid = dut.partner_fc_valid_o.value.to_unsigned()
        fcs = []
        for vc in range(2):
            fcs.append([])
            for fc_type in range(3):
                item = CREDIT.unpack(partner >> (CREDIT.width * (3 * vc + fc_type)) & ((1 << CREDIT.width) - 1))
                fcs[vc].append((item["hdr"], item["data"]))
        limits = [MPS.unpack(mps >> (MPS.width * vc) & ((1 << MPS.width) - 1)) for vc in range(2)]
        return {
            "init_req": int(dut.initfc_req_o.value),
            "initfc_vc": int(dut.initfc_vc_o.value),
            "initfc_phase2": int(dut.initfc_phase2_o.value),
            "dl_state": int(dut.dl_state_o.value),
            "vc1_state": int(dut.vc1_state_o.value),
            "vc1_status": int(dut.vc1_status_o.value),
            "disable": int(dut.lphy_link_disable_o.value),
            "partner_valid": [valid & 1, valid >> 1 & 1],
            "partner_fc": fcs,
            "tx_mps": [(item["posted"], item["cpl"]) for item in limits],
            "err_fcpe": err >> (ERR_CNT_W * ERR_FCPE) & 7,
            "err_vc_disable": err >> (ERR_CNT_W * ERR_VC_DISABLE) & 7,
        }

    async def reset(self):
        """Reset between rounds of a test, with a fresh trace."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.dut.lphy_link_up_i.value = 0
        await FallingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def run(self, cycles):
        for _ in range(cycles):
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog"
            await self.step()

    async def until(self, predicate, limit, what):
        start = self.cycle
        while self.sample is None or not predicate(self.sample):
            assert self.cycle - start < limit, f"cycle {self.cycle}: {what} not reached in {limit} cycles"
            await self.step()

    def check(self):
        model = Vc1Model()
        errors = model.check(self.trace)
        errors += self._check_sets()
        assert not errors, "\n".join(errors[:12])
        return model

    def _check_sets(self):
        """Sets of one VC1 phase start FC_RESEND cycles apart, or one cycle after a longer set."""
        errors = []
        starts = [t for t in range(1, len(self.trace))
                  if self.trace[t]["init_req"] and not self.trace[t - 1]["init_req"]]
        for first, second in zip(starts, starts[1:]):
            a, b = self.trace[first], self.trace[second]
            if a["initfc_vc"] != 1 or b["initfc_vc"] != 1 or a["vc1_state"] != b["vc1_state"]:
                continue
            if any(self.trace[t]["vc1_state"] != a["vc1_state"] for t in range(first, second + 1)):
                continue
            ends = [t for t in range(first, second) if self.trace[t]["initfc_sent"]]
            if not ends:
                errors.append(f"cycle {second}: a VC1 set started before the one from cycle {first} ended")
                continue
            want = max(self.resend, ends[0] - first + 2)
            if second - first != want:
                errors.append(f"cycle {second}: VC1 set {second - first} cycles after the one from cycle {first}, "
                              f"expected {want}")
        return errors


# =============================================================================
# Steps
# =============================================================================

async def bring_up_vc0(bench):
    """LinkUp, the partner's VC0 InitFC exchange, and DL_Active."""
    bench.link_up = 1
    await bench.until(lambda s: s["dl_state"] != DL_INACTIVE, 40, "DL_Init")
    now = bench.cycle
    bench.partner.values[0] = Partner.legal(bench.rng)
    bench.partner.start(0, now + bench.rng.randint(0, 10), now + bench.rng.randint(20, 60))
    await bench.until(lambda s: s["dl_state"] == DL_ACTIVE, 600, "DL_Active")
    bench.partner.start(0, 0, 0, update_at=bench.cycle)


def start_vc1_partner(bench, delay=(0, 40), init1=(15, 80), **kwargs):
    now = bench.cycle
    init1_at = now + bench.rng.randint(*delay)
    bench.partner.values[1] = Partner.legal(bench.rng)
    bench.partner.start(1, init1_at, init1_at + bench.rng.randint(*init1), **kwargs)


async def vc1_ready(bench, limit=1500):
    await bench.until(lambda s: s["vc1_state"] == VC_READY, limit, "VC_READY")
    bench.partner.start(1, 0, 0, update_at=bench.cycle)


async def link_lost(bench):
    bench.link_up = 0
    bench.partner.stop(0)
    bench.partner.stop(1)
    await bench.run(bench.rng.randint(3, 12))


async def containment(bench):
    bench.ctm = 1
    bench.partner.stop(0)
    bench.partner.stop(1)
    await bench.run(bench.rng.randint(4, 10))
    bench.ctm = 2
    await bench.run(1)
    bench.ctm = 0
    await bench.until(lambda s: not s["disable"], 60, "link-disable release")


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_link_ctrl_vc1_bringup(dut):
    """VC1 negotiates after DL_Active, enabled before LinkUp, in DL_Init or in DL_Active."""
    rng = random.Random(cocotb.RANDOM_SEED)
    for number, when in enumerate(("before", "init", "active", "active")):
        bench = LcBench(dut, rng.getrandbits(32), resend=rng.choice([9, 16, 24]), mps=rng.randint(0, 2))
        if number == 0:
            await bench.start()
        else:
            await bench.reset()
        bench.vc1_en = int(when == "before")
        await bench.run(3)
        if when == "init":
            bench.link_up = 1
            await bench.run(rng.randint(2, 10))
            bench.vc1_en = 1
        await bring_up_vc0(bench)
        await bench.run(rng.randint(0, 60))
        start_vc1_partner(bench, delay=(0, 80))
        await bench.run(rng.randint(0, 30))
        bench.vc1_en = 1
        await vc1_ready(bench)
        await bench.run(200)
        model = bench.check()
        assert model.ready_entries == 1, f"{when}: {model.ready_entries} entries to VC_READY"
        vc1_sets = [item for item in bench.sink.sets if item[2] == 1]
        assert any(item[3] == 0 for item in vc1_sets) and any(item[3] == 1 for item in vc1_sets), vc1_sets


@cocotb.test()
async def test_link_ctrl_vc1_partner_in_init2(dut):
    """A partner already in its FC_INIT2 sends only InitFC2, which counts for FI1 and FI2."""
    bench = LcBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.vc1_en = 1
    await bring_up_vc0(bench)
    start_vc1_partner(bench, init2_only=True)
    await vc1_ready(bench)
    await bench.run(100)
    assert bench.check().ready_entries == 1


@cocotb.test()
async def test_link_ctrl_vc1_fi2_by_tlp(dut):
    """With InitFC1 only from the partner, a VC1 TLP ends FC_INIT2."""
    bench = LcBench(dut, cocotb.RANDOM_SEED, resend=12)
    await bench.start()
    bench.vc1_en = 1
    await bring_up_vc0(bench)
    start_vc1_partner(bench, init1=(100000, 100000))
    await bench.until(lambda s: s["vc1_state"] == VC_INIT2, 800, "VC_INIT2")
    await bench.run(150)
    assert bench.sample["vc1_state"] == VC_INIT2, "VC_READY with no FI2 event"
    bench.vc1_tlp_chance = 0.02
    await vc1_ready(bench)
    await bench.run(50)
    assert bench.check().ready_entries == 1


@cocotb.test()
async def test_link_ctrl_vc1_no_partner(dut):
    """A partner that never enables VC1 leaves VC1 in FC_INIT1 with no timeout and VC0 untouched."""
    bench = LcBench(dut, cocotb.RANDOM_SEED, resend=10)
    await bench.start()
    bench.vc1_en = 1
    await bring_up_vc0(bench)
    await bench.run(3000)
    states = {entry["vc1_state"] for entry in bench.trace[-2900:]}
    assert states == {VC_INIT1}, f"VC1 states {states}"
    assert all(entry["dl_state"] == DL_ACTIVE for entry in bench.trace[-2900:])
    bench.check()
    assert sum(1 for item in bench.sink.sets if item[2] == 1) >= 250


@cocotb.test()
async def test_link_ctrl_vc1_disabled(dut):
    """With VC1 disabled its DLLPs change nothing and VC1 stays out of use."""
    bench = LcBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    await bring_up_vc0(bench)
    start_vc1_partner(bench)
    bench.vc1_tlp_chance = 0.05
    await bench.run(600)
    assert all(entry["vc1_state"] == VC_OFF and not entry["partner_valid"][1] for entry in bench.trace)
    assert not any(entry["init_req"] for entry in bench.trace if entry["dl_state"] == DL_ACTIVE)
    bench.check()


@cocotb.test()
async def test_link_ctrl_vc1_teardown(dut):
    """LinkUp loss, containment and a cleared enable in each VC1 state, then negotiation again."""
    bench = LcBench(dut, cocotb.RANDOM_SEED, resend=14)
    await bench.start()
    rng = bench.rng
    events = [(cause, state) for cause in ("link", "ctm", "disable") for state in (VC_INIT1, VC_INIT2, VC_READY)]
    events += [(rng.choice(("link", "ctm", "disable")), rng.choice((VC_INIT1, VC_INIT2, VC_READY)))
               for _ in range(6)]
    rng.shuffle(events)
    bench.vc1_en = 1
    readies = 0
    disables = 0
    for cause, state in events:
        if bench.sample is None or bench.sample["dl_state"] != DL_ACTIVE:
            await bring_up_vc0(bench)
        bench.vc1_en = 1
        await bench.until(lambda s: s["vc1_state"] == VC_INIT1, 20, "VC_INIT1")
        start_vc1_partner(bench, delay=(0, 20), init1=(15, 40))
        await bench.until(lambda s: s["vc1_state"] >= state, 1500, f"VC1 state {state}")
        if state == VC_READY:
            bench.partner.start(1, 0, 0, update_at=bench.cycle)
            readies += 1
        await bench.run(rng.randint(0, 20))
        if cause == "link":
            await link_lost(bench)
        elif cause == "ctm":
            await containment(bench)
        else:
            bench.vc1_idle = rng.randint(0, 1)
            disables += 1 - bench.vc1_idle
            await bench.run(rng.randint(0, 3))
            bench.vc1_en = 0
            await bench.run(rng.randint(2, 30))
            bench.vc1_idle = 1
            bench.partner.stop(1)
    await bench.run(20)
    model = bench.check()
    assert model.ready_entries >= readies, f"{model.ready_entries} entries to VC_READY, {readies} planned"
    counted = sum(entry["err_vc_disable"] for entry in bench.trace)
    assert counted == disables, f"VC_DISABLE counted {counted}, {disables} disables while not idle"


@cocotb.test()
async def test_link_ctrl_vc1_fcpe(dut):
    """Bad VC1 initial credits are FCPE in VC1 FC_INIT only, one count each, several per beat."""
    bench = LcBench(dut, cocotb.RANDOM_SEED, resend=20)
    await bench.start()
    rng = bench.rng
    bench.vc1_en = 1
    await bring_up_vc0(bench)

    def bad_values():
        return [(rng.choice([129, 255, rng.randint(1, 128)]), rng.choice([1, 7, 2049, 4095, 64])),
                (rng.choice([129, rng.randint(1, 128)]), rng.choice([2049, 4095, 1])),
                (rng.choice([200, 0]), rng.choice([3, 0, 3000]))]

    def burst(at):
        for slot in range(rng.randint(2, 4)):
            fc_type = rng.randint(0, 2)
            hdr, data = bad_values()[fc_type]
            bench.partner.extra.append((at, 1, rng.choice([FC_KIND_INIT1, FC_KIND_INIT2]), fc_type, hdr, data))

    for _ in range(4):
        burst(bench.cycle + rng.randint(1, 5))
    await bench.run(12)
    start_vc1_partner(bench)
    bench.partner.values[1] = bad_values()
    for offset in range(3, 40, 9):
        burst(bench.cycle + offset)
    await vc1_ready(bench)
    for offset in range(2, 40, 7):
        burst(bench.cycle + offset)
    await bench.run(60)
    bench.check()
    counted = sum(entry["err_fcpe"] for entry in bench.trace)
    assert counted >= 8, f"only {counted} FCPE counted"
    assert any(entry["err_fcpe"] >= 2 for entry in bench.trace), "no beat with two FCPE"


@cocotb.test()
async def test_link_ctrl_vc1_payload_limit(dut):
    """The VC1 payload limit follows its own initial data credits and the setting."""
    rng = random.Random(cocotb.RANDOM_SEED)
    for number, mps in enumerate((2, 1, 0, 2, 2, 1)):
        bench = LcBench(dut, rng.getrandbits(32), mps=mps)
        if number == 0:
            await bench.start()
        else:
            await bench.reset()
        bench.vc1_en = 1
        await bring_up_vc0(bench)
        start_vc1_partner(bench)
        bench.partner.values[1][0] = (8, rng.choice([0, 8, 15, 16, 31, 32, 600]))
        bench.partner.values[1][2] = (0, rng.choice([0, 8, 15, 16, 31, 32, 600]))
        await vc1_ready(bench)
        await bench.run(30)
        bench.check()
