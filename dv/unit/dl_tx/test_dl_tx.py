# =============================================================================
# test_dl_tx.py : transmit data link unit tests
# =============================================================================

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cocotbext.pcie.core.dllp import DllpType

from dl_packets import DL_ACTIVE, DL_INACTIVE, DL_INIT1, DL_INIT2, SEQ_MOD, tlp_body
from frp_types import package
from tx_model import ADVERTISED, LphyParser, ReplayModel, aligned_beats, beat_fields, expected_framing

PKG = package()
BEAT = PKG["tx_tlp_beat_t"]
ACKNAK = PKG["dl_acknak_t"]
CREDIT = PKG["fc_credit_t"]
CFG = PKG["frp_cfg_t"]
CTM = PKG["ctm_t"]
WATCHDOG_CYCLES = 30000
MAX_ERRORS = 12

# A 3-DW read accepted with the beat queue empty and the LPHY ready is driven
# to the LPHY after the third edge (unit document, section 2), and taken at
# the fourth
READ_EDGES = 3

LINK_SHARE = 0.684
POSTED_256_DWS = 70
THROUGHPUT_TARGET = 0.95 * LINK_SHARE * 32 / POSTED_256_DWS

ACKNAK_TYPES = {DllpType.ACK, DllpType.NAK}
UPDATE_TYPES = {DllpType.UPDATE_FC_P: 0, DllpType.UPDATE_FC_NP: 1, DllpType.UPDATE_FC_CPL: 2}
INIT_TYPES = {DllpType.INIT_FC1_P: (0, 0), DllpType.INIT_FC1_NP: (0, 1), DllpType.INIT_FC1_CPL: (0, 2),
              DllpType.INIT_FC2_P: (1, 0), DllpType.INIT_FC2_NP: (1, 1), DllpType.INIT_FC2_CPL: (1, 2)}


# =============================================================================
# Bench
# =============================================================================

class TxBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = []
        self.replay = ReplayModel(self.rng)
        self.parser = LphyParser(self.errors)
        self.cycle = 0
        # transmit queue side
        self.queue = []
        self.bodies = []
        self.taken_at = []
        self.offer = None
        self.beats = []
        self.tx_chance = 1.0
        # link side
        self.ready_at = lambda cycle: 1
        self.state_at = lambda cycle: DL_ACTIVE
        self.ctm_at = lambda cycle: 0
        # DLLP requests
        self.acknak = {"valid": 0, "nak": 0, "seq": 0}
        self.acknak_chance = 0.0
        self.updfc_req = [0, 0, 0]
        self.updfc_chance = [0.0, 0.0, 0.0]
        self.credit = [(0, 0), (0, 0), (0, 0)]
        self.vc1_updfc_req = [0, 0, 0]
        self.vc1_updfc_chance = [0.0, 0.0, 0.0]
        self.vc1_credit = [(0, 0), (0, 0), (0, 0)]
        self.initfc_req = 0
        self.initfc_phase2 = 0
        self.initfc_vc = 0
        self.initfc_phase_at = None
        self.initfc_enable = False
        self.initfc_resend = 12
        self.initfc_wait = 0
        self.requests_until = None
        self.events = []
        self.driven = None
        self.sample = None
        self.on_first_drive = None
        # VC of each TLP taken, and the VC1 idle model
        self.vc_pick = lambda: 0
        self.pending_vc = 0
        self.tlp_vcs = []
        self.ackd_seq = SEQ_MOD - 1
        self.vc1_unacked = False
        self.vc1_last_seq = 0
        self.vc1_idle_seen = []
        self.raised = {}

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        dut.cfg_i.value = CFG.pack({"fc_resend": self.initfc_resend})
        dut.ctm_i.value = 0
        dut.dl_state_i.value = DL_ACTIVE
        dut.dl_up_fall_i.value = 0
        dut.tx_tlp_valid_i.value = 0
        dut.tx_tlp_i.value = 0
        dut.tx_tlp_vc_i.value = 0
        dut.ackd_seq_i.value = SEQ_MOD - 1
        dut.store_ready_i.value = 0
        dut.replay_valid_i.value = 0
        dut.replay_beat_i.value = 0
        dut.replay_active_i.value = 0
        dut.acknak_req_i.value = 0
        dut.initfc_req_i.value = 0
        dut.initfc_phase2_i.value = 0
        dut.initfc_vc_i.value = 0
        dut.updfc_req_i.value = 0
        dut.updfc_credit_i.value = 0
        dut.lphy_tx_ready_i.value = 0
        # Inputs come out of time zero with random values, so the clock
        # starts only once reset is driven.
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------

    def _account(self):
        """Transfers made at the rising edge that ended the last cycle."""
        s, d, cycle = self.sample, self.driven, self.cycle - 1
        if s is None:
            return
        flush = (self.state_at(cycle) == DL_ACTIVE and self.state_at(cycle + 1) != DL_ACTIVE
                 or bool(self.ctm_at(cycle) >> 1 & 1))
        vc1_start = False
        if d["tx_valid"] and s["tx_ready"]:
            words, sop, eop, _ = self.offer
            if sop:
                self.bodies.append(self.pending_body)
                self.taken_at.append(cycle)
                self.tlp_vcs.append(self.pending_vc)
                vc1_start = self.pending_vc == 1
            self.offer = None
        # A VC1 TLP is unacknowledged from its first beat until ACKD_SEQ
        # reaches its sequence number, within half the sequence space.
        if flush:
            self.vc1_unacked = False
        elif vc1_start:
            self.vc1_unacked = True
            self.vc1_last_seq = (len(self.bodies) - 1) % SEQ_MOD
        elif (d["ackd_seq"] - self.vc1_last_seq) % SEQ_MOD < SEQ_MOD // 2:
            self.vc1_unacked = False
        if s["store_valid"] and d["store_ready"]:
            self.replay.take_store(s["store_beat"], cycle, self.errors)
        if d["replay_valid"] and s["replay_ready"]:
            self.replay.took_replay()
        if s["lphy_valid"] and d["lphy_ready"]:
            self.parser.beat(cycle, *s["lphy"])
        if s["acknak_sent"]:
            if not d["acknak"]["valid"]:
                self.errors.append(f"cycle {cycle}: acknak_sent without a request")
            self.events.append(("acknak", cycle, d["acknak"]["nak"], d["acknak"]["seq"]))
            self.acknak = {"valid": 0, "nak": 0, "seq": 0}
        for vc, requests in enumerate((self.updfc_req, self.vc1_updfc_req)):
            for fc_type in range(3):
                if s["updfc_sent"] >> (3 * vc + fc_type) & 1:
                    if not d["updfc_req"][vc][fc_type]:
                        self.errors.append(f"cycle {cycle}: updfc_sent[{vc}][{fc_type}] without a request")
                    self.events.append(("updfc", cycle, (vc, fc_type), d["credit"][vc][fc_type]))
                    requests[fc_type] = 0
        if s["initfc_sent"]:
            if not d["initfc_req"]:
                self.errors.append(f"cycle {cycle}: initfc_sent without a request")
            self.events.append(("initfc", cycle, d["initfc_phase2"], d["initfc_vc"]))
            self.initfc_req = 0
            self.initfc_wait = self.initfc_resend

    def _next_offer(self):
        if self.offer is not None:
            return
        if not self.beats and self.queue and self.rng.random() < self.tx_chance:
            self.pending_body = self.queue.pop(0)
            self.pending_vc = self.vc_pick()
            self.beats = aligned_beats(self.pending_body)
        if self.beats and self.rng.random() < self.tx_chance:
            self.offer = self.beats.pop(0)

    def _requests(self, cycle):
        allowed = self.requests_until is None or cycle < self.requests_until
        if self.acknak["valid"]:
            if self.rng.random() < 0.1:
                self.acknak["seq"] = (self.acknak["seq"] + 1) % SEQ_MOD
            if self.rng.random() < 0.05:
                self.acknak["nak"] = 1
        elif allowed and self.rng.random() < self.acknak_chance:
            self.acknak = {"valid": 1, "nak": int(self.rng.random() < 0.3), "seq": self.rng.getrandbits(12)}
        self.credit = [(self.rng.getrandbits(8), self.rng.getrandbits(12)) for _ in range(3)]
        self.vc1_credit = [(self.rng.getrandbits(8), self.rng.getrandbits(12)) for _ in range(3)]
        for vc, (requests, chances) in enumerate(((self.updfc_req, self.updfc_chance),
                                                  (self.vc1_updfc_req, self.vc1_updfc_chance))):
            for fc_type in range(3):
                if not requests[fc_type] and allowed and self.rng.random() < chances[fc_type]:
                    requests[fc_type] = 1
                    self.raised.setdefault((vc, fc_type), []).append(cycle)
        if self.initfc_enable and not self.initfc_req and allowed:
            if self.initfc_wait > 0:
                self.initfc_wait -= 1
            else:
                self.initfc_req = 1
        # The phase moves only between requests. What a set that straddles
        # FC_INIT1 and FC_INIT2 should carry is left open by the specification.
        if not self.initfc_req or not self.initfc_enable:
            if self.initfc_phase_at is not None:
                self.initfc_phase2 = self.initfc_phase_at(cycle)
            else:
                self.initfc_phase2 = int(self.state_at(cycle) == DL_INIT2)

    def _drive(self, cycle):
        dut = self.dut
        if self.on_first_drive is not None:
            self.on_first_drive()
            self.on_first_drive = None
        self._next_offer()
        self._requests(cycle)
        replay_beat = self.replay.replay_beat()
        d = {
            "tx_valid": int(self.offer is not None),
            "store_ready": self.replay.store_ready(),
            "replay_valid": int(replay_beat is not None),
            "replay_active": int(self.replay.active),
            "lphy_ready": self.ready_at(cycle),
            "acknak": dict(self.acknak),
            "updfc_req": [list(self.updfc_req), list(self.vc1_updfc_req)],
            "credit": [list(self.credit), list(self.vc1_credit)],
            "initfc_req": self.initfc_req,
            "initfc_phase2": self.initfc_phase2,
            "initfc_vc": self.initfc_vc,
            "ackd_seq": self.ackd_seq,
        }
        dut.dl_state_i.value = self.state_at(cycle)
        # link control warns one cycle ahead of DL_Up falling
        dut.dl_up_fall_i.value = int(self.state_at(cycle) == DL_ACTIVE
                                     and self.state_at(cycle + 1) != DL_ACTIVE)
        ctm = self.ctm_at(cycle)
        dut.ctm_i.value = CTM.pack({"active": ctm & 1, "clear": ctm >> 1 & 1})
        dut.tx_tlp_valid_i.value = d["tx_valid"]
        # The VC is valid with every beat, so an idle cycle carries a random one
        dut.tx_tlp_vc_i.value = self.pending_vc if self.offer is not None else self.rng.getrandbits(1)
        dut.ackd_seq_i.value = self.ackd_seq
        if self.offer is not None:
            dut.tx_tlp_i.value = BEAT.pack(beat_fields(*self.offer))
        else:
            dut.tx_tlp_i.value = BEAT.pack({"data": self.rng.getrandbits(1024)})
        dut.store_ready_i.value = d["store_ready"]
        dut.replay_valid_i.value = d["replay_valid"]
        if replay_beat is not None:
            dut.replay_beat_i.value = BEAT.pack(beat_fields(*replay_beat))
        dut.replay_active_i.value = d["replay_active"]
        dut.acknak_req_i.value = ACKNAK.pack(self.acknak)
        dut.updfc_req_i.value = sum(bit << i for i, bit in enumerate(self.updfc_req + self.vc1_updfc_req))
        dut.updfc_credit_i.value = sum(CREDIT.pack({"hdr": hdr, "data": data}) << (CREDIT.width * i)
                                       for i, (hdr, data) in enumerate(self.credit + self.vc1_credit))
        dut.initfc_req_i.value = self.initfc_req
        dut.initfc_phase2_i.value = self.initfc_phase2
        dut.initfc_vc_i.value = self.initfc_vc
        dut.lphy_tx_ready_i.value = d["lphy_ready"]
        self.driven = d

    def _sample(self):
        dut = self.dut
        s = {
            "tx_ready": int(dut.tx_tlp_ready_o.value),
            "store_valid": int(dut.store_valid_o.value),
            "replay_ready": int(dut.replay_ready_o.value),
            "acknak_sent": int(dut.acknak_sent_o.value),
            "initfc_sent": int(dut.initfc_sent_o.value),
            "updfc_sent": dut.updfc_sent_o.value.to_unsigned(),
            "lphy_valid": int(dut.lphy_tx_valid_o.value),
            "vc1_idle": int(dut.vc1_idle_o.value),
        }
        if s["store_valid"]:
            s["store_beat"] = BEAT.unpack(dut.store_beat_o.value.to_unsigned())
        if s["lphy_valid"]:
            s["lphy"] = (dut.lphy_tx_data_o.value.to_unsigned(), dut.lphy_tx_sop_o.value.to_unsigned(),
                         dut.lphy_tx_sop_pos_o.value.to_unsigned(), dut.lphy_tx_sop_dllp_o.value.to_unsigned(),
                         dut.lphy_tx_eop_o.value.to_unsigned(), dut.lphy_tx_eop_pos_o.value.to_unsigned())
        return s

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self._account()
        self._drive(self.cycle)
        await ReadOnly()
        self.sample = self._sample()
        if self.sample["vc1_idle"] == int(self.vc1_unacked):
            self.errors.append(f"cycle {self.cycle}: vc1_idle_o {self.sample['vc1_idle']}, expected "
                               f"{int(not self.vc1_unacked)} (last VC1 TLP seq {self.vc1_last_seq}, "
                               f"ACKD_SEQ {self.ackd_seq})")
        self.vc1_idle_seen.append(self.sample["vc1_idle"])
        self.cycle += 1

    async def run(self, cycles=None, drain=True, quiet=20):
        """Run a number of cycles, or until everything queued has left."""
        calm = 0
        start = self.cycle
        while True:
            assert self.cycle < WATCHDOG_CYCLES, \
                f"cycle watchdog: {len(self.bodies)} TLPs taken, {len(self.parser.packets)} packets out"
            await self.step()
            if cycles is not None and self.cycle - start >= cycles:
                return
            if cycles is None and drain:
                calm = calm + 1 if self.idle_now() else 0
                if calm >= quiet:
                    return

    def idle_now(self):
        tlps = [p for p in self.parser.packets if not p["dllp"]]
        seqs = {p["seq"] for p in tlps}
        sent_all = all((i % SEQ_MOD) in seqs for i in range(max(0, len(self.bodies) - 8), len(self.bodies)))
        return (not self.queue and not self.beats and self.offer is None and not self.replay.active
                and self.parser.open is None and not self.acknak["valid"] and not any(self.updfc_req)
                and not any(self.vc1_updfc_req) and not self.initfc_req and sent_all)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def check(self, drained=True):
        errors = self.errors
        bodies = self.bodies
        history = self.replay.history
        for index, item in enumerate(history):
            if index >= len(bodies):
                errors.append(f"store TLP {index} with no TLP taken on tx_tlp")
                break
            want = expected_framing(index, bodies[index])
            if item["dws"] != want:
                errors.append(f"store TLP {index} (seq {index % SEQ_MOD}) differs from the expected framing: "
                              f"first DWs {[hex(d) for d in item['dws'][:3]]}, expected "
                              f"{[hex(d) for d in want[:3]]}, length {len(item['dws'])} vs {len(want)}")
                break
        if drained and len(history) != len(bodies):
            errors.append(f"{len(history)} TLPs stored, {len(bodies)} taken")
        self.tlp_order = []
        new_index = 0
        for packet in self.parser.packets:
            if packet["dllp"]:
                continue
            if (new_index < len(bodies) and packet["seq"] == new_index % SEQ_MOD
                    and packet["body"] == bodies[new_index]):
                if new_index < len(history) and packet["cycle"] < history[new_index]["cycle"]:
                    errors.append(f"cycle {packet['cycle']}: TLP seq {packet['seq']} on the LPHY before "
                                  f"it was stored in cycle {history[new_index]['cycle']}")
                self.tlp_order.append(("new", new_index, packet))
                new_index += 1
                continue
            match = [item for item in history[:new_index]
                     if item["seq"] == packet["seq"] and item["dws"][1:-1] == packet["body"]]
            if not match:
                errors.append(f"cycle {packet['cycle']}: TLP seq {packet['seq']} is neither the next new TLP "
                              f"(seq {new_index % SEQ_MOD}) nor a stored one")
            self.tlp_order.append(("replay", packet["seq"], packet))
        if drained and new_index != len(bodies):
            errors.append(f"{new_index} of {len(bodies)} TLPs reached the LPHY")
        self._check_dllps()
        assert not errors, "\n".join(errors[:MAX_ERRORS])

    def _check_dllps(self):
        errors = self.errors
        acknaks, updates, inits = [], [], []
        for packet in self.parser.packets:
            if not packet["dllp"] or "value" not in packet:
                continue
            dllp = packet["value"]
            if dllp.type in ACKNAK_TYPES:
                acknaks.append((int(dllp.type == DllpType.NAK), dllp.seq, packet["cycle"]))
            elif dllp.type in UPDATE_TYPES:
                updates.append((UPDATE_TYPES[dllp.type], (dllp.hdr_fc, dllp.data_fc), dllp.vc, packet))
            elif dllp.type in INIT_TYPES:
                inits.append((INIT_TYPES[dllp.type], (dllp.hdr_fc, dllp.data_fc), dllp.vc, packet))
            else:
                errors.append(f"cycle {packet['cycle']}: unexpected DLLP {dllp}")
        sent = [(e[2], e[3]) for e in self.events if e[0] == "acknak"]
        if [(a[0], a[1]) for a in acknaks] != sent:
            errors.append(f"Ack/Nak DLLPs {[(a[0], a[1]) for a in acknaks][:8]} differ from the requests "
                          f"sent {sent[:8]} ({len(acknaks)} vs {len(sent)})")
        groups = {}
        for event in self.events:
            if event[0] == "updfc":
                groups.setdefault(event[1], []).append((event[2], event[3]))
        position = 0
        for cycle in sorted(groups):
            want = sorted(groups[cycle])
            got = sorted(((u[2], u[0]), u[1]) for u in updates[position:position + len(want)])
            if got != want:
                errors.append(f"UpdateFC built in cycle {cycle}: {want}, LPHY carries {got}")
                break
            position += len(want)
        if position != len(updates):
            errors.append(f"{len(updates)} UpdateFC DLLPs for {position} updfc_sent pulses")
        want = []
        for event in self.events:
            if event[0] == "initfc":
                for fc_type in range(3):
                    want.append(((event[2], fc_type), ADVERTISED[event[3]][fc_type], event[3]))
        got = [(i[0], i[1], i[2]) for i in inits]
        if got != want:
            first = next((i for i, pair in enumerate(zip(got, want)) if pair[0] != pair[1]), min(len(got), len(want)))
            errors.append(f"InitFC DLLP {first} in cycle {inits[first][3]['cycle'] if first < len(inits) else '-'}: "
                          f"{got[first:first + 3]}, expected {want[first:first + 3]} "
                          f"({len(got)} InitFC DLLPs, {len(want)} expected)")


def posted_writes(rng, count, payload=64):
    return [tlp_body(rng, payload_dws=payload, kind=rng.choice(["mwr32", "mwr64"])) for _ in range(count)]


def mixed_tlps(rng, count):
    bodies = []
    for _ in range(count):
        kind = rng.choice(["mrd32", "mrd64", "mwr32", "mwr64", "cpl", "cpld", "msg"])
        payload = rng.choice([1, 2, rng.randint(1, 30), 25, 26, 27, 28, 29, 60, 61, 62, rng.randint(1, 128)])
        bodies.append(tlp_body(rng, payload_dws=payload, kind=kind))
    return bodies


def random_ready(rng, share):
    return lambda cycle: int(rng.random() < share)


def regular_ready(share):
    return lambda cycle: int(int((cycle + 1) * share) != int(cycle * share))


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_dl_tx_random_traffic(dut):
    """Mixed TLP sizes, DLLP requests and LPHY and store backpressure."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = mixed_tlps(bench.rng, 300)
    bench.tx_chance = 0.8
    bench.ready_at = random_ready(bench.rng, LINK_SHARE)
    bench.replay = ReplayModel(bench.rng, capacity=24, ready_chance=0.8)
    bench.acknak_chance = 0.05
    bench.updfc_chance = [0.03, 0.03, 0.01]
    purge_every = 40
    while bench.queue or bench.beats or bench.offer is not None:
        await bench.run(cycles=purge_every)
        bench.replay.purge(bench.rng.randint(0, len(bench.replay.stored)))
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    kinds = {e[0] for e in bench.events}
    assert {"acknak", "updfc"} <= kinds, f"DLLP classes seen: {kinds}"


@cocotb.test()
async def test_dl_tx_read_beside_dllp(dut):
    """Single 3-DW reads with an Ack or UpdateFC raised a few cycles before or after each."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    bench.replay = ReplayModel(rng, capacity=2000)
    await bench.run(cycles=10)
    kinds = ("ack", "updfc_p", "updfc_np", "none")
    raised = Counter()
    for _ in range(240):
        kind = rng.choice(kinds)
        offset = rng.randint(-4, 6)
        raised[kind] += 1
        if offset > 0:
            bench.queue.append(tlp_body(rng, kind=rng.choice(["mrd32", "mrd64"])))
            await bench.run(cycles=offset, drain=False)
        if kind == "ack":
            bench.acknak = {"valid": 1, "nak": 0, "seq": rng.getrandbits(12)}
        elif kind != "none":
            bench.updfc_req[0 if kind == "updfc_p" else 1] = 1
        if offset <= 0:
            await bench.run(cycles=-offset, drain=False)
            bench.queue.append(tlp_body(rng, kind=rng.choice(["mrd32", "mrd64"])))
        await bench.run()
    bench.check()
    tlps = [p for p in bench.parser.packets if not p["dllp"]]
    assert len(tlps) == len(bench.taken_at) == 240, f"{len(tlps)} TLPs out, {len(bench.taken_at)} taken"
    edges = [packet["cycle"] - taken - 1 for packet, taken in zip(tlps, bench.taken_at)]
    dut._log.info("reads %d, DLLPs raised %s, edges to the LPHY %s", len(tlps), dict(raised),
                  dict(sorted(Counter(edges).items())))
    slow = [(index, count) for index, count in enumerate(edges) if count != READ_EDGES]
    assert not slow, f"reads not driven {READ_EDGES} edges after acceptance (index, edges): {slow[:12]}"


@cocotb.test()
async def test_dl_tx_dense_packing(dut):
    """Short TLPs and DLLPs, so beats fill with four starts and four ends."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = [tlp_body(bench.rng, kind=bench.rng.choice(["mrd32", "cpl", "mrd64"])) for _ in range(400)]
    bench.replay = ReplayModel(bench.rng, capacity=2000)
    bench.ready_at = random_ready(bench.rng, 0.5)
    bench.acknak_chance = 0.3
    bench.updfc_chance = [0.2, 0.2, 0.1]
    await bench.run(cycles=300)
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    starts = {}
    for packet in bench.parser.packets:
        starts[packet["cycle"]] = starts.get(packet["cycle"], 0) + 1
    full = sum(1 for count in starts.values() if count == 4)
    assert full > 10, f"only {full} beats with four starts"


@cocotb.test()
async def test_dl_tx_initfc(dut):
    """InitFC1 then InitFC2 sets with this side's advertised credits."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    bench.initfc_resend = 9
    await bench.start()
    phases = {0: DL_INIT1, 200: DL_INIT2, 400: DL_ACTIVE}
    bench.state_at = lambda cycle: phases[max(k for k in phases if k <= cycle)]
    bench.initfc_enable = True
    bench.ready_at = random_ready(bench.rng, 0.8)
    bench.queue = mixed_tlps(bench.rng, 20)
    bench.updfc_chance = [0.0, 0.0, 0.0]
    bench.acknak_chance = 0.02
    # InitFC stops with DL_Active, the other DLLPs and TLPs go on
    await bench.run(cycles=395)
    bench.initfc_enable = False
    await bench.run(cycles=150)
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    sets = [e for e in bench.events if e[0] == "initfc"]
    assert sum(1 for e in sets if e[2] == 0) >= 5 and sum(1 for e in sets if e[2] == 1) >= 5, \
        f"InitFC sets: {len(sets)}"
    early = [p for p in bench.parser.packets if not p["dllp"] and p["cycle"] < 400]
    assert not early, f"TLP on the LPHY in cycle {early[0]['cycle']} before DL_Active"
    late_acks = [e for e in bench.events if e[0] == "acknak" and e[1] < 400]
    assert not late_acks, f"Ack/Nak built outside DL_Active in cycle {late_acks[0][1]}"


@cocotb.test()
async def test_dl_tx_dllp_priority(dut):
    """Ack/Nak before UpdateFC before TLPs, UpdateFC within a bound under load."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = posted_writes(bench.rng, 400)
    bench.replay = ReplayModel(bench.rng, capacity=2000)
    await bench.run(cycles=30)
    # Ack and UpdateFC raised together: the Ack leaves first
    for round_number in range(20):
        bench.acknak = {"valid": 1, "nak": round_number % 2, "seq": round_number}
        bench.updfc_req[round_number % 2] = 1
        raised = bench.cycle
        for _ in range(40):
            await bench.run(cycles=1)
            if not bench.acknak["valid"] and not any(bench.updfc_req):
                break
        acknak = [e for e in bench.events if e[0] == "acknak" and e[1] >= raised]
        update = [e for e in bench.events if e[0] == "updfc" and e[1] >= raised]
        assert acknak and update, f"round {round_number}: Ack or UpdateFC not built within 40 cycles"
        assert acknak[0][1] <= update[0][1], \
            f"round {round_number}: UpdateFC built in cycle {update[0][1]} before the Ack in {acknak[0][1]}"
        assert acknak[0][1] - raised <= 8, \
            f"round {round_number}: Ack built {acknak[0][1] - raised} cycles after the request under TLP load"
        await bench.run(cycles=bench.rng.randint(1, 7))
    # Ack requests back to back must not starve an UpdateFC
    bench.acknak_chance = 1.0
    for round_number in range(10):
        bench.updfc_req[0] = 1
        raised = bench.cycle
        await bench.run(cycles=30)
        update = [e for e in bench.events if e[0] == "updfc" and e[1] >= raised]
        assert update and update[0][1] - raised <= 16, \
            f"UpdateFC waited {update[0][1] - raised if update else 'over 30'} cycles under Ack load and TLPs"
    bench.acknak_chance = 0.0
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()


@cocotb.test()
async def test_dl_tx_replay(dut):
    """Replays go out unchanged and before any new TLP."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    bench.queue = mixed_tlps(rng, 400)
    bench.replay = ReplayModel(rng, capacity=40, ready_chance=0.9)
    bench.ready_at = random_ready(rng, 0.85)
    bench.acknak_chance = 0.03
    windows = []
    for _ in range(12):
        await bench.run(cycles=rng.randint(20, 60))
        if not bench.replay.stored:
            continue
        bench.replay.start()
        start = bench.cycle
        snapshot = list(bench.replay.snapshot)
        # hold replay_active a while before the first beat is offered
        while bench.replay.active:
            await bench.run(cycles=1)
        windows.append((start, bench.cycle, snapshot))
        bench.replay.purge(rng.randint(0, len(bench.replay.stored)))
    bench.requests_until = bench.cycle
    while bench.queue or bench.beats or bench.offer is not None:
        await bench.run(cycles=40)
        bench.replay.purge(len(bench.replay.stored))
    await bench.run()
    bench.check()
    _check_replay_windows(bench, windows)


def _check_replay_windows(bench, windows, margin=16):
    order = bench.tlp_order
    for start, end, snapshot in windows:
        seqs = [(kind, ident, packet) for kind, ident, packet in order if packet["cycle"] >= start]
        first = next((i for i, item in enumerate(seqs) if item[2]["seq"] == snapshot[0]), None)
        assert first is not None, f"replay from cycle {start}: seq {snapshot[0]} never went out again"
        got = [item[2]["seq"] for item in seqs[first:first + len(snapshot)]]
        assert got == snapshot, f"replay from cycle {start}: LPHY order {got}, expected {snapshot}"
        for _, _, packet in seqs[:first]:
            assert packet["cycle"] < start + margin, \
                f"replay from cycle {start}: TLP seq {packet['seq']} started in cycle {packet['cycle']} " \
                f"ahead of the replay"


@cocotb.test()
async def test_dl_tx_sequence_wrap(dut):
    """Sequence numbers run through 4095 to 0 and the LCRC follows."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = [tlp_body(bench.rng, kind="mrd32") for _ in range(4200)]
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    bench.ready_at = lambda cycle: 1
    await bench.run()
    bench.check()
    seqs = [p["seq"] for p in bench.parser.packets if not p["dllp"]]
    assert 4095 in seqs and seqs[seqs.index(4095) + 1] == 0, "the sequence did not wrap to 0"


@cocotb.test()
async def test_dl_tx_throughput_regular_ready(dut):
    """256-byte posted writes with the LPHY ready in a regular 0.684 pattern."""
    await _throughput(dut, regular=True)


@cocotb.test()
async def test_dl_tx_throughput_random_ready(dut):
    """256-byte posted writes with the LPHY ready at random, 0.684 on average."""
    await _throughput(dut, regular=False)


async def _throughput(dut, regular):
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = posted_writes(bench.rng, 700)
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    bench.ready_at = regular_ready(LINK_SHARE) if regular else random_ready(bench.rng, LINK_SHARE)
    warmup, window = 100, 1500
    await bench.run(cycles=warmup + window)
    ends = [p["end_cycle"] for p in bench.parser.packets if not p["dllp"] and "end_cycle" in p]
    done = sum(1 for cycle in ends if warmup <= cycle < warmup + window)
    rate = done / window
    dut._log.info(f"{done} TLPs in {window} cycles: {rate:.4f} per cycle, target {THROUGHPUT_TARGET:.4f}")
    bench.queue = []
    await bench.run()
    bench.check()
    assert rate >= THROUGHPUT_TARGET, \
        f"{rate:.4f} TLPs per cycle, below 95% of the link rate ({THROUGHPUT_TARGET:.4f})"


@cocotb.test()
async def test_dl_tx_random_initial_state(dut):
    """From random initial values, reset then mixed traffic with DLLP requests."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = mixed_tlps(bench.rng, 80)
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    bench.ready_at = random_ready(bench.rng, LINK_SHARE)
    bench.acknak_chance = 0.05
    bench.updfc_chance = [0.03, 0.03, 0.0]
    await bench.run(cycles=200)
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()


@cocotb.test()
async def test_dl_tx_reset_mid_traffic(dut):
    """Reset with TLPs in flight, then a TLP in the first cycle after reset gets seq 0."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = mixed_tlps(bench.rng, 40)
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    await bench.run(cycles=37)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    fresh = TxBench(dut, cocotb.RANDOM_SEED + 1)
    fresh.cycle = bench.cycle + 2
    fresh.queue = mixed_tlps(fresh.rng, 30)
    fresh.replay = ReplayModel(fresh.rng, capacity=5000)
    # reset is released together with the first beat
    fresh.on_first_drive = lambda: setattr(dut.rst_ni, "value", 1)
    await fresh.run()
    fresh.check()
    first = fresh.replay.history[0]
    assert first["seq"] == 0 and first["cycle"] <= fresh.cycle, "first TLP after reset is not seq 0"


@cocotb.test()
async def test_dl_tx_dl_up_fall(dut):
    """DL_Up falls with beats queued and a replay running: the LPHY takes nothing after it."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = mixed_tlps(bench.rng, 200)
    bench.tx_chance = 0.9
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    bench.ready_at = random_ready(bench.rng, 0.4)
    bench.acknak_chance = 0.05
    bench.updfc_chance = [0.03, 0.03, 0.01]
    fall = bench.rng.randint(400, 700)
    bench.state_at = lambda cycle: DL_ACTIVE if cycle < fall else DL_INACTIVE
    # DLLPs built shortly before the fall are dropped with it
    bench.requests_until = fall - 150
    taken = []
    parse = bench.parser.beat

    def record(cycle, *fields):
        taken.append(cycle)
        parse(cycle, *fields)
    bench.parser.beat = record

    await bench.run(cycles=fall - 60)
    bench.replay.start()
    await bench.run(cycles=260)
    late = [cycle for cycle in taken if cycle >= fall]
    assert not late, f"DL_Up fell in cycle {fall}, the LPHY took beats in cycles {late[:8]}"
    assert any(cycle >= fall - 10 for cycle in taken), "no beat taken close to the fall"
    bench.check(drained=False)


@cocotb.test()
async def test_dl_tx_dl_up_fall_dllps_due(dut):
    """An Ack and UpdateFCs of both VCs fall due in the last cycle before DL_Up falls: none is reported sent."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = mixed_tlps(bench.rng, 100)
    bench.ready_at = random_ready(bench.rng, 0.8)
    bench.updfc_chance = [0.05, 0.05, 0.0]
    bench.vc1_updfc_chance = [0.05, 0.05, 0.0]
    bench.acknak_chance = 0.05
    fall = bench.rng.randint(300, 500)
    bench.state_at = lambda cycle: DL_ACTIVE if cycle < fall else DL_INACTIVE
    # requests stop long enough before the fall for both slots to empty
    bench.requests_until = fall - 150
    await bench.run(cycles=fall - 1)
    assert bench.cycle == fall - 1, f"bench at cycle {bench.cycle}, expected {fall - 1}"
    bench.acknak = {"valid": 1, "nak": 0, "seq": 5}
    bench.updfc_req = [1, 1, 0]
    bench.vc1_updfc_req = [1, 1, 0]
    await bench.run(cycles=40)
    last = fall - 1
    sent = [e for e in bench.events if e[0] in ("acknak", "updfc") and e[1] >= last]
    assert not sent, f"DL_Up fell after cycle {last}, and these were reported sent from then on: {sent}"
    assert any(e[0] == "updfc" for e in bench.events), "no UpdateFC sent before the flush"
    assert not bench.errors, "\n".join(bench.errors[:MAX_ERRORS])


# =============================================================================
# Beats held by the LPHY
# =============================================================================

# lengths of the ready drops, in cycles
HOLDS = (1, 1, 1, 1, 1, 1, 2, 2, 3, 4, 6, 9, 17)
# cycles with no input after a reset release, and between a DL_Up fall and
# the containment clear
RESET_IDLE = 4
CONTAIN_CYCLES = 8


class ReadyDrops:
    """LPHY ready that falls in the cycle a new beat is offered."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.forced = None
        self.low = 0
        self.skip = 0
        self.last_valid = 0
        self.last_ready = 1
        self.drops = {"one": 0, "several": 0}

    def __call__(self, cycle):
        valid = int(self.dut.lphy_tx_valid_o.value)
        offered = valid and (not self.last_valid or self.last_ready)
        if self.forced is not None:
            ready = self.forced
        elif self.low:
            self.low -= 1
            ready = 0
        elif offered and self.skip == 0:
            hold = self.rng.choice(HOLDS)
            self.drops["one" if hold == 1 else "several"] += 1
            self.low = hold - 1
            self.skip = self.rng.randint(0, 4)
            ready = 0
        else:
            self.skip -= int(offered)
            ready = 1
        self.last_valid, self.last_ready = valid, ready
        return ready


class HoldBench(TxBench):
    """TxBench with the hold, quiet and opening rules of the LPHY transmit interface."""

    def __init__(self, dut, seed, lphy):
        super().__init__(dut, seed)
        self.ready_at = lphy
        self.replay = ReplayModel(self.rng, capacity=5000)
        self.quiet = lambda cycle: False
        self.opening = True
        self.stopped = False
        self.cut = False
        self.withdrawn = []
        self.held = None
        self.held_age = 0
        self.withdraw = False
        self.held_kinds = {"dllp": 0, "tlp": 0, "middle": 0}
        parse = self.parser.beat

        def beat(cycle, *fields):
            self._opening(cycle, fields)
            parse(cycle, *fields)
        self.parser.beat = beat

    def _opening(self, cycle, fields):
        _, sop, sop_pos, sop_dllp, _, _ = fields
        if fields in self.withdrawn:
            self.errors.append(f"cycle {cycle}: a beat withdrawn at the DL_Up fall was sent again")
        if self.parser.open is None and not sop & 1:
            self.errors.append(f"cycle {cycle}: beat taken with no packet open and no start marker")
        if self.opening:
            if sop & 1 and sop_pos & 31:
                self.errors.append(f"cycle {cycle}: first beat opens with a start at DW {sop_pos & 31}")
            self.opening = False

    def _withdraws(self, cycle):
        fall = self.state_at(cycle) == DL_ACTIVE and self.state_at(cycle + 1) != DL_ACTIVE
        return fall or bool(self.ctm_at(cycle) >> 1 & 1)

    def _account(self):
        super()._account()
        s, d, cycle = self.sample, self.driven, self.cycle - 1
        if s is None:
            return
        beat = s["lphy"] if s["lphy_valid"] else None
        if self.held is not None and beat != self.held and not self.withdraw:
            self.errors.append(f"cycle {cycle}: the beat offered in cycle {cycle - 1} changed or was "
                               f"withdrawn before the LPHY took it")
        if beat is not None and self.quiet(cycle):
            self.errors.append(f"cycle {cycle}: lphy_tx_valid_o high where nothing may be offered")
        if beat is not None and not d["lphy_ready"]:
            self.held_age = self.held_age + 1 if beat == self.held else 1
            self.held = beat
            if self.held_age == 2:
                _, sop, _, sop_dllp, _, _ = beat
                kind = "dllp" if sop_dllp else "tlp" if sop else "middle"
                self.held_kinds[kind] += 1
        else:
            self.held, self.held_age = None, 0
        self.withdraw = self._withdraws(cycle)

    def _next_offer(self):
        if self.stopped:
            self.offer = None
            self.beats = []
            return
        super()._next_offer()

    def finish(self):
        """Account the last sampled cycle without stepping."""
        self._account()
        self.sample = None

    def _check_dllps(self):
        again = [item[2] for item in self.tlp_order if item[0] == "replay"]
        if again:
            self.errors.append(f"cycle {again[0]['cycle']}: TLP seq {again[0]['seq']} sent twice "
                               f"with no replay requested")
        if not self.cut:
            super()._check_dllps()
            return
        self._check_dllp_prefix()

    def _check_dllp_prefix(self):
        """DLLPs on the LPHY are those built, in order, up to the ones withdrawn at a cut."""
        errors = self.errors
        acknaks, updates, inits = [], [], []
        for packet in self.parser.packets:
            if not packet["dllp"] or "value" not in packet:
                continue
            dllp = packet["value"]
            if dllp.type in ACKNAK_TYPES:
                acknaks.append((int(dllp.type == DllpType.NAK), dllp.seq))
            elif dllp.type in UPDATE_TYPES and dllp.vc in (0, 1):
                updates.append(((dllp.vc, UPDATE_TYPES[dllp.type]), (dllp.hdr_fc, dllp.data_fc)))
            elif dllp.type in INIT_TYPES and dllp.vc in (0, 1):
                inits.append((INIT_TYPES[dllp.type], (dllp.hdr_fc, dllp.data_fc), dllp.vc))
            else:
                errors.append(f"cycle {packet['cycle']}: unexpected DLLP {dllp}")
        built = [(e[2], e[3]) for e in self.events if e[0] == "acknak"]
        if acknaks != built[:len(acknaks)]:
            errors.append(f"Ack/Nak DLLPs {acknaks[:8]} are not the first of those built {built[:8]}")
        groups = {}
        for event in self.events:
            if event[0] == "updfc":
                groups.setdefault(event[1], []).append((event[2], event[3]))
        position = 0
        for cycle in sorted(groups):
            want = Counter(groups[cycle])
            got = Counter(updates[position:position + len(groups[cycle])])
            if got - want:
                errors.append(f"UpdateFC built in cycle {cycle}: {sorted(want)}, LPHY carries {sorted(got)}")
                break
            position += sum(got.values())
            if got != want:
                break
        if position != len(updates):
            errors.append(f"{len(updates)} UpdateFC DLLPs, {position} of them built before the cut")
        want = [((e[2], fc_type), ADVERTISED[e[3]][fc_type], e[3]) for e in self.events if e[0] == "initfc"
                for fc_type in range(3)]
        if inits != want[:len(inits)]:
            errors.append(f"InitFC DLLPs {inits[:6]} are not the first of those built {want[:6]}")


def idle_inputs(dut):
    dut.tx_tlp_valid_i.value = 0
    dut.replay_valid_i.value = 0
    dut.replay_active_i.value = 0
    dut.acknak_req_i.value = 0
    dut.updfc_req_i.value = 0
    dut.initfc_req_i.value = 0
    dut.lphy_tx_ready_i.value = 1


async def idle_after_reset(bench, lphy):
    """Nothing is requested after the release, so nothing may be offered."""
    release = bench.cycle
    bench.quiet = lambda cycle: cycle < release + RESET_IDLE
    lphy.forced = 1
    await bench.run(cycles=RESET_IDLE)
    lphy.forced = None
    bench.finish()
    assert not bench.errors, "\n".join(bench.errors[:MAX_ERRORS])


def hold_traffic(bench, count):
    bench.queue = mixed_tlps(bench.rng, count) + posted_writes(bench.rng, count // 4)
    bench.tx_chance = 1.0
    bench.acknak_chance = 0.08
    bench.updfc_chance = [0.04, 0.04, 0.01]
    bench.requests_until = None


async def hold_then_cut(bench, lphy, low):
    """Hold a beat on the port for a number of cycles under a full pipeline."""
    hold_traffic(bench, 30)
    await bench.run(cycles=40)
    lphy.forced = 0
    start = bench.cycle
    await bench.run(cycles=1)
    while not bench.sample["lphy_valid"]:
        assert bench.cycle - start < 20, f"cycle {start}: no beat offered in 20 cycles of traffic"
        await bench.run(cycles=1)
    await bench.run(cycles=low - 1)


async def reset_while_held(dut, bench, lphy, low, reset_cycles=3):
    await hold_then_cut(bench, lphy, low)
    await FallingEdge(dut.clk_i)
    bench.finish()
    dut.rst_ni.value = 0
    idle_inputs(dut)
    bench.cut = True
    bench.check(drained=False)

    fresh = HoldBench(dut, bench.rng.getrandbits(32), lphy)
    start = bench.cycle
    for offset in range(reset_cycles):
        if offset:
            await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.lphy_tx_valid_o.value):
            fresh.errors.append(f"cycle {start + offset}: lphy_tx_valid_o high during reset")

    # reset is released with the first drive of the fresh bench
    fresh.cycle = start + reset_cycles
    fresh.on_first_drive = lambda: setattr(dut.rst_ni, "value", 1)
    await idle_after_reset(fresh, lphy)
    hold_traffic(fresh, 40)
    await fresh.run(cycles=80)
    return fresh


async def fall_while_held(dut, bench, lphy, low, last_ready):
    await hold_then_cut(bench, lphy, low)
    fall = bench.cycle + 1
    clear = fall + 1 + CONTAIN_CYCLES
    before = bench.state_at
    bench.state_at = lambda cycle: before(cycle) if cycle < fall else DL_INACTIVE
    bench.ctm_at = lambda cycle: 2 if cycle == clear else int(fall < cycle < clear)
    bench.quiet = lambda cycle: cycle >= fall
    lphy.forced = last_ready
    await bench.run(cycles=1)
    assert bench.sample["lphy_valid"], f"cycle {fall - 1}: no beat on the port as DL_Up falls"
    if not last_ready:
        bench.withdrawn.append(bench.sample["lphy"])

    # requests end with DL_Up and the transmit queue stops at containment
    bench.queue = []
    bench.acknak = {"valid": 0, "nak": 0, "seq": 0}
    bench.updfc_req = [0, 0, 0]
    bench.vc1_updfc_req = [0, 0, 0]
    bench.requests_until = fall
    lphy.forced = 1
    await bench.run(cycles=1)
    bench.stopped = True
    await bench.run(cycles=clear - fall)
    bench.finish()
    bench.cut = True
    bench.check(drained=False)

    fresh = HoldBench(dut, bench.rng.getrandbits(32), lphy)
    fresh.cycle = bench.cycle
    fresh.withdrawn = bench.withdrawn
    init = fresh.cycle + 6
    phases = {0: DL_INACTIVE, init: DL_INIT1, init + 40: DL_INIT2, init + 80: DL_ACTIVE}
    fresh.state_at = lambda cycle: phases[max(k for k in phases if k <= cycle)]
    fresh.quiet = lambda cycle: cycle <= init
    await fresh.run(cycles=init - fresh.cycle)
    lphy.forced = None
    fresh.initfc_enable = True
    await fresh.run(cycles=75)
    fresh.initfc_enable = False
    await fresh.run(cycles=5)
    assert fresh.parser.packets and fresh.parser.packets[0]["dllp"], \
        f"DL_Init from cycle {init}: no DLLP opened the first beat after the fall in cycle {fall}"
    hold_traffic(fresh, 40)
    await fresh.run(cycles=80)
    return fresh


@cocotb.test()
async def test_dl_tx_ready_held_over_beats(dut):
    """LPHY ready dropped as beats are offered, then a reset and DL_Up falls with beats held."""
    rng = random.Random(cocotb.RANDOM_SEED)
    lphy = ReadyDrops(dut, rng)
    bench = HoldBench(dut, rng.getrandbits(32), lphy)
    await bench.start()
    await idle_after_reset(bench, lphy)

    # drops at every kind of beat, with the queue RAM both full and empty
    hold_traffic(bench, 2400)
    shares = (1.0, 0.5, 0.9, 0.3, 1.0, 0.7)
    while bench.queue or bench.beats or bench.offer is not None:
        bench.tx_chance = shares[bench.cycle // 250 % len(shares)]
        await bench.run(cycles=50)
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    drops, kinds = dict(lphy.drops), dict(bench.held_kinds)
    dut._log.info(f"ready drops on a new beat {drops}, beats held two cycles or more {kinds}")
    assert drops["one"] >= 300 and drops["several"] >= 300, f"ready drops on a new beat: {drops}"
    assert min(kinds.values()) >= 100, f"beats held two cycles or more: {kinds}"

    for low in (1, 2, 3, 4, 7):
        bench = await reset_while_held(dut, bench, lphy, low)
    falls = [(low, last_ready) for low in (1, 2, 3, 4, 6) for last_ready in (0, 1)]
    for low, last_ready in falls:
        bench = await fall_while_held(dut, bench, lphy, low, last_ready)

    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    withdrawn = sum(1 for _, last_ready in falls if not last_ready)
    assert len(bench.withdrawn) == withdrawn, f"{len(bench.withdrawn)} beats withdrawn at {len(falls)} falls"


# =============================================================================
# Second virtual channel
# =============================================================================

def fc_stream(bench):
    """Flow control DLLPs on the LPHY in order: (class, VC, type)."""
    out = []
    for packet in bench.parser.packets:
        if not packet["dllp"] or "value" not in packet:
            continue
        dllp = packet["value"]
        if dllp.type in UPDATE_TYPES:
            out.append(("update", dllp.vc, UPDATE_TYPES[dllp.type]))
        elif dllp.type in INIT_TYPES:
            out.append(("init", dllp.vc, INIT_TYPES[dllp.type][1]))
    return out


@cocotb.test()
async def test_dl_tx_vc1_initfc(dut):
    """VC1 InitFC1 and InitFC2 sets in DL_Active with VC ID 1, taking turns with VC0 UpdateFCs."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    bench.initfc_resend = 14
    await bench.start()
    bench.initfc_vc = 1
    bench.initfc_phase_at = lambda cycle: int(cycle >= 300)
    bench.initfc_enable = True
    bench.ready_at = random_ready(bench.rng, 0.8)
    bench.queue = mixed_tlps(bench.rng, 60)
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    bench.acknak_chance = 0.05
    # VC0 asks for an UpdateFC in every cycle
    bench.updfc_chance = [1.0, 1.0, 0.0]
    await bench.run(cycles=600)
    bench.initfc_enable = False
    await bench.run(cycles=60)
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    sets = [e for e in bench.events if e[0] == "initfc"]
    assert all(e[3] == 1 for e in sets)
    phase1 = sum(1 for e in sets if e[2] == 0)
    phase2 = sum(1 for e in sets if e[2] == 1)
    assert phase1 >= 8 and phase2 >= 8, f"VC1 InitFC sets: {phase1} InitFC1, {phase2} InitFC2"
    stream = fc_stream(bench)
    # Inside a VC1 set each InitFC is followed by at most one VC0 UpdateFC
    gaps = _vc0_between_set_members(stream)
    assert gaps and max(gaps) <= 1, f"VC0 UpdateFCs between the DLLPs of one VC1 set: {sorted(set(gaps))}"
    updates = sum(1 for kind, vc, _ in stream if kind == "update" and vc == 0)
    assert updates >= 200, f"only {updates} VC0 UpdateFCs beside the VC1 sets"


def _vc0_between_set_members(stream):
    """VC0 DLLPs between InitFC-P and InitFC-NP, and InitFC-NP and InitFC-Cpl, of each VC1 set."""
    gaps = []
    last_init = None
    count = 0
    for kind, vc, fc_type in stream:
        if kind == "init" and vc == 1:
            if last_init is not None and fc_type == last_init + 1:
                gaps.append(count)
            last_init = fc_type
            count = 0
        elif vc == 0:
            count += 1
    return gaps


@cocotb.test()
async def test_dl_tx_updfc_round_robin(dut):
    """UpdateFCs of both VCs requested in every cycle alternate, under Acks and TLP load."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = mixed_tlps(bench.rng, 200)
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    bench.ready_at = random_ready(bench.rng, 0.7)
    bench.acknak_chance = 0.2
    bench.updfc_chance = [1.0, 1.0, 0.0]
    bench.vc1_updfc_chance = [1.0, 1.0, 0.0]
    await bench.run(cycles=800)
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    stream = [vc for kind, vc, _ in fc_stream(bench) if kind == "update"]
    # The first DLLP may meet the other VC's request still rising
    repeats = [i for i in range(2, len(stream)) if stream[i] == stream[i - 1]]
    assert len(stream) >= 300, f"only {len(stream)} UpdateFCs"
    assert not repeats, f"UpdateFCs of one VC back to back at positions {repeats[:8]} of {len(stream)}"
    per_vc = Counter((e[2][0], e[2][1]) for e in bench.events if e[0] == "updfc")
    assert min(per_vc[(vc, t)] for vc in (0, 1) for t in (0, 1)) >= 60, f"UpdateFCs per VC and type {per_vc}"


@cocotb.test()
async def test_dl_tx_updfc_vc_mix(dut):
    """Random UpdateFC requests of both VCs under TLP and Ack load, each within the two-VC bound."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    bench.queue = mixed_tlps(bench.rng, 150) + posted_writes(bench.rng, 60, payload=128)
    bench.replay = ReplayModel(bench.rng, capacity=5000)
    ready = random_ready(bench.rng, LINK_SHARE)
    ready_log = []

    def log_ready(cycle):
        ready_log.append(ready(cycle))
        return ready_log[-1]
    bench.ready_at = log_ready
    bench.acknak_chance = 0.1
    bench.updfc_chance = [0.1, 0.1, 0.02]
    bench.vc1_updfc_chance = [0.1, 0.1, 0.02]
    while bench.queue or bench.beats or bench.offer is not None:
        await bench.run(cycles=40)
    bench.requests_until = bench.cycle
    await bench.run()
    bench.check()
    vcs = Counter(e[2][0] for e in bench.events if e[0] == "updfc")
    assert vcs[0] >= 40 and vcs[1] >= 40, f"UpdateFCs per VC {dict(vcs)}"
    # Request to the LPHY beat that carries the UpdateFC, in ready cycles
    # after the request, against the two-VC bound of the Interface
    # Specification, section 4.4 (243). The request rises after the credit
    # return, so the bound holds here with room to spare.
    taken = {}
    for packet in bench.parser.packets:
        if packet["dllp"] and "value" in packet and packet["value"].type in UPDATE_TYPES:
            key = (packet["value"].vc, UPDATE_TYPES[packet["value"].type])
            taken.setdefault(key, []).append(packet["cycle"])
    waits = []
    for key, starts in bench.raised.items():
        for start, end in zip(starts, taken.get(key, [])):
            waits.append(sum(ready_log[start + 1:end + 1]))
    dut._log.info(f"longest UpdateFC request to LPHY {max(waits)} ready cycles over {len(waits)} requests")
    assert len(waits) == sum(vcs.values()), f"{len(waits)} waits for {sum(vcs.values())} UpdateFCs"
    assert max(waits) <= 243, f"an UpdateFC took {max(waits)} ready cycles from its request to the LPHY"


@cocotb.test()
async def test_dl_tx_vc1_idle(dut):
    """vc1_idle_o follows the last VC1 TLP against ACKD_SEQ, through the sequence wrap."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    bench.queue = [tlp_body(rng, kind=rng.choice(["mrd32", "mwr32", "cpl"]), payload_dws=rng.randint(1, 4))
                   for _ in range(4600)]
    bench.replay = ReplayModel(rng, capacity=900)
    bench.ready_at = random_ready(rng, 0.9)
    share = [0.5]
    bench.vc_pick = lambda: int(rng.random() < share[0])
    shares = (0.5, 0.0, 0.02, 1.0, 0.1)
    step = 0
    while bench.queue or bench.beats or bench.offer is not None:
        share[0] = shares[step // 8 % len(shares)]
        step += 1
        await bench.run(cycles=rng.randint(3, 40))
        stored = bench.replay.stored
        if stored and rng.random() < 0.8:
            count = rng.randint(1, len(stored))
            bench.ackd_seq = stored[count - 1]["seq"]
            bench.replay.purge(count)
    bench.ackd_seq = (len(bench.bodies) - 1) % SEQ_MOD
    await bench.run()
    bench.check()
    changes = sum(1 for a, b in zip(bench.vc1_idle_seen, bench.vc1_idle_seen[1:]) if a != b)
    assert sum(bench.tlp_vcs) >= 500 and changes >= 40, \
        f"{sum(bench.tlp_vcs)} VC1 TLPs, vc1_idle_o changed {changes} times"
    assert bench.vc1_idle_seen[-1] == 1, "VC1 not idle with every TLP acknowledged"


@cocotb.test()
async def test_dl_tx_vc1_idle_link_down(dut):
    """A VC1 TLP left unacknowledged when DL_Up falls no longer holds vc1_idle_o low."""
    bench = TxBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    bench.queue = mixed_tlps(rng, 120)
    bench.replay = ReplayModel(rng, capacity=5000)
    bench.vc_pick = lambda: int(rng.random() < 0.6)
    fall = rng.randint(300, 400)
    clear = fall + 12
    bench.state_at = lambda cycle: DL_ACTIVE if cycle < fall else DL_INACTIVE
    bench.ctm_at = lambda cycle: 2 if cycle == clear else int(fall < cycle < clear)
    await bench.run(cycles=fall - 5)
    assert bench.vc1_unacked, "no VC1 TLP unacknowledged before the fall"
    bench.queue = []
    bench.requests_until = fall
    await bench.run(cycles=40)
    assert bench.vc1_idle_seen[-1] == 1, "vc1_idle_o low after DL_Up fell"
    bench.check(drained=False)
