# =============================================================================
# test_dllp_order.py : transmit DLLP order at the LPHY
# =============================================================================

import collections

import cocotb

from frp_env.dl_ports import DlPortMonitor
from frp_env.lphy import BEAT_DWS, POS_W, SLOTS
from frp_env.lphy import TLP as TLP_PACKET
from frp_env.tb import EP_BAR32, EP_REGION
from frp_model import regmap
from frp_model import tlp as tlpmod
from frp_model import vc as vcmod
from frp_model.config import FC_NP, FC_P
from frp_model.dl_transmit import (ACK, FC_NAMES, INITFC, NAK, NEW_TLP, REPLAYED_TLP, RETURN, TLP, UPDATEFC,
                                   DllpSchedule, Owed, classify, seq_after, tlp_credits)
from frp_model.transaction import AXI_OKAY
from test_regs_ctm import RegsTb
from test_tl_env import pattern

REG = {name: regmap.BY_NAME[name].offset for name in ("ACK_LATENCY", "UPDFC_INTERVAL")}

ACK_LATENCY = 4
UPDFC_INTERVAL = 1
STREAM_BYTES = 512
LONG_PAYLOAD = 512


# =============================================================================
# Exercise counts
# =============================================================================

def kinds_of(beats, after):
    return [(edge, {classify(is_dllp, first)[0] for _, is_dllp, first in starts})
            for edge, starts in beats if edge >= after]


def contention(kinds):
    """Ack/Nak beats that share a beat with an UpdateFC or sit between two."""
    shared = 0
    between = 0
    for index in range(1, len(kinds) - 1):
        _, found = kinds[index]
        if not found & {ACK, NAK}:
            continue
        if UPDATEFC in found:
            shared += 1
        elif UPDATEFC in kinds[index - 1][1] and UPDATEFC in kinds[index + 1][1]:
            between += 1
    return shared, between


# =============================================================================
# Replays
# =============================================================================

class ReplayWatch:
    """Block TLPs at the partner: a TLP not later than the newest one seen is a resend."""

    def __init__(self):
        self.highest = None
        self.resending = False
        self.replays = 0
        self.resent = 0
        self.resent_long = 0
        self.lengths = []

    def __call__(self, packet, partner):
        if packet.kind == TLP_PACKET and len(packet.data) >= 16:
            self.seen(((packet.data[0] & 0x0F) << 8) | packet.data[1], packet.data[4:-4])
        return [packet]

    def seen(self, seq, raw):
        if self.highest is None or seq_after(seq, self.highest):
            self.highest = seq
            self.resending = False
            return
        if not self.resending:
            self.resending = True
            self.replays += 1
            self.lengths.append(0)
        self.lengths[-1] += 1
        self.resent += 1
        head = tlpmod.decode(raw)
        if head.has_data and 4 * head.dw_length >= LONG_PAYLOAD:
            self.resent_long += 1
        if seq == self.highest:
            self.resending = False


class ReplayBeats:
    """Transmit beats that carry part of a replayed TLP, and the DLLPs owed across them.

    It runs after the DlPortMonitor of the same schedule, so what is still
    owed after a beat was passed over by that beat.
    """

    def __init__(self, schedule):
        self.schedule = schedule
        self.highest = None
        self.open = False
        self.open_replayed = False
        self.beats = 0
        self.gaps = collections.Counter()
        self.longest_gap = collections.Counter()
        self.open_gaps = 0
        self.owed_beats = collections.Counter()
        self.across = set()
        self.waits = {ACK: [], NAK: [], UPDATEFC: [], RETURN: []}

    def rx_beat(self, edge, beat):
        # receive side unused
        pass

    def tx_edge(self, edge, ready, taken):
        schedule = self.schedule
        pending = set(schedule._pending())
        for item in self.across - pending:
            self.waits[item.what].append(schedule.wait(item.edge, edge))
        self.across &= pending

        # ready cycles with no beat inside an open TLP
        if taken is None:
            if ready and self.open:
                kind = REPLAYED_TLP if self.open_replayed else NEW_TLP
                self.gaps[kind] += 1
                self.open_gaps += 1
                self.longest_gap[kind] = max(self.longest_gap[kind], self.open_gaps)
            return

        data, sop, sop_pos, sop_dllp, eop, _ = taken
        replay = self.open_replayed
        last_replayed = False
        starts = 0
        for slot in range(SLOTS):
            if not (sop >> slot) & 1:
                break
            starts += 1
            position = (sop_pos >> (POS_W * slot)) & (BEAT_DWS - 1)
            last_replayed = False
            if not (sop_dllp >> slot) & 1:
                _, seq = classify(False, (data >> (32 * position)) & 0xFFFF_FFFF)
                if self.highest is None or seq_after(seq, self.highest):
                    self.highest = seq
                else:
                    replay = last_replayed = True

        # packet left open at the end of the beat
        still_open = bin(eop).count("1") < starts + int(self.open)
        if not still_open:
            self.open_replayed = False
        elif starts:
            self.open_replayed = last_replayed
            self.open_gaps = 0
        self.open = still_open
        if not replay:
            return

        self.beats += 1
        for kind in (ACK, NAK, UPDATEFC, RETURN):
            items = [item for item in schedule._pending((kind,)) if not item.late]
            if items:
                self.owed_beats[kind] += 1
            self.across.update(items)


# =============================================================================
# Shared body
# =============================================================================

def stream_bytes(n):
    return STREAM_BYTES


async def run_order(dut, seed, tx_rate, writes, stream=0, sizes=stream_bytes, block_error_rate=0.0,
                    partner_ack_latency=None):
    tb = RegsTb(dut, seed=seed, budget=200_000, tx_rate=tx_rate)
    schedule = DllpSchedule(ACK_LATENCY, UPDFC_INTERVAL, tb.cfg.advertised)
    monitor = DlPortMonitor(schedule)
    replay_beats = ReplayBeats(schedule)
    tb.lphy.monitors += [monitor, replay_beats]
    resends = ReplayWatch()
    written = tb.scoreboard.axi_master_write

    def axi_written(pairs, *fields):
        schedule.posted_written(tb.cycle, pairs)
        written(pairs, *fields)
    tb.scoreboard.axi_master_write = axi_written
    partner = tb.partner
    partner.rx_filter = resends
    if partner_ack_latency is not None:
        partner.ack_latency = partner_ack_latency
    await tb.reset()

    # frequent Acks and UpdateFCs
    await tb.write_checked(REG["ACK_LATENCY"], ACK_LATENCY)
    await tb.write_checked(REG["UPDFC_INTERVAL"], UPDFC_INTERVAL)
    tb.cfg.updfc_interval = UPDFC_INTERVAL
    await tb.bring_up()
    start = tb.cycle
    schedule.dl_active(start)

    # outbound writes, so that TLP starts share beats with DLLPs
    async def outbound(count):
        for n in range(count):
            size = 4 * (1 + (n * 11) % 64)
            address = EP_BAR32 + 0x400 * (n % 32)
            data = pattern(seed + 5000 + n, size)
            tb.scoreboard.axi_slave_write(address, data)
            write = await tb.axi.write(address, data)
            assert write.resp == AXI_OKAY, f"write {address:#x} response {write.resp}"
            await tb.cycles(30)

    # a steady stream of new TLPs, so that one can start at every boundary
    async def outbound_stream(count, in_flight):
        events = []
        for n in range(count):
            address = EP_BAR32 + 0x400 * (n % 32)
            data = pattern(seed + 5000 + n, sizes(n))
            tb.scoreboard.axi_slave_write(address, data)
            events.append(tb.axi.init_write(address, data))
            while sum(not event.is_set() for event in events) >= in_flight:
                await tb.cycles(1)
        for event in events:
            await event.wait()
            assert event.data.resp == AXI_OKAY, f"write response {event.data.resp}"
    writer = cocotb.start_soon(outbound_stream(stream, 16) if stream else outbound(writes // 4))

    # inbound writes, one in twelve with a bad LCRC, and the block's TLPs given
    # a bad LCRC at the partner at block_error_rate, so that the block replays
    partner.tlp_error_rate = 1 / 12
    partner.rx_tlp_error_rate = block_error_rate
    sent = 0
    while sent < writes:
        for _ in range(4):
            size = 4 * (1 + (sent * 7) % 32)
            partner.send_tlp(tlpmod.mem_write(0x9_0000 + 0x100 * (sent % 256),
                                              pattern(seed + sent, size)))
            sent += 1
        await tb.cycles(20 + (sent * 13) % 40)
    await writer

    # The testbench's own predicate decodes every outbound TLP again at each
    # poll, which is too slow while replays hold back the last writes.
    carried = {"bytes": 0, "tlps": 0}

    def outbound_done():
        tlps = tb.scoreboard.outbound_tlps
        for raw in tlps[carried["tlps"]:]:
            if raw[0] >> 5 & 0b010 and raw[0] & 0x1F == 0:
                carried["bytes"] += len(tlpmod.enabled_bytes(tlpmod.decode(raw)))
        carried["tlps"] = len(tlps)
        return carried["bytes"] >= len(tb.scoreboard.expected_write_bytes)

    # A late DLLP ends the waits at once, with its own message.
    def faults():
        return "; ".join(schedule.errors[:5])

    async def settle(predicate, what):
        await tb.wait_for(lambda: schedule.errors or predicate(), 50_000, what)
        assert not schedule.errors, f"{len(schedule.errors)} DLLP schedule faults: {faults()}"
    await settle(tb.inbound_done, "inbound writes on AXI")
    await settle(outbound_done, "outbound writes at the partner")
    partner.tlp_error_rate = 0.0
    partner.rx_tlp_error_rate = 0.0
    await settle(lambda: partner.idle() and not partner.replay, "partner idle")
    problems = schedule.finish(tb.cycle)

    kinds = kinds_of(monitor.beats, start)
    shared, between = contention(kinds)
    mixed = sum(1 for _, found in kinds if found & {ACK, NAK, UPDATEFC} and TLP in found)
    counts = schedule.counts
    corrupted = partner.stats["tx_tlp_corrupted"]
    figures = {kind: (schedule.largest(kind), schedule.bounds[kind])
               for kind in (ACK, NAK, UPDATEFC, RETURN)}
    tb.log.info("%d beats, %d with Ack/Nak and UpdateFC, %d Ack/Nak between UpdateFC beats, "
                "%d with a DLLP and a TLP start, %d Naks for %d corrupted TLPs, "
                "%d TLPs accepted, %d Acks, %d UpdateFCs, %s",
                len(kinds), shared, between, mixed, counts[NAK], corrupted,
                counts["rx accepted"], counts[ACK], counts[UPDATEFC], dict(counts))
    tb.log.info("largest wait and bound in ready cycles: %s",
                ", ".join(f"{kind} {wait} of {bound}" for kind, (wait, bound) in figures.items()))
    tb.log.info("smallest Ack gap %s; Ack waits %s; Nak waits %s; UpdateFC waits %s; return waits %s",
                min(schedule.gaps, default=None),
                sorted(collections.Counter(schedule.waits[ACK]).items()),
                sorted(collections.Counter(schedule.waits[NAK]).items()),
                sorted(collections.Counter(schedule.waits[UPDATEFC]).items()),
                sorted(collections.Counter(schedule.waits[RETURN]).items()))
    tb.log.info("%d replays seen by the partner, %d TLPs resent (%d of %d bytes or more), "
                "replay lengths %s; %d replay beats, with an Ack %d, a Nak %d, an UpdateFC %d, "
                "a credit return %d owed; ready cycles with no beat inside a TLP %s, "
                "at most %s in one TLP; "
                "largest wait across a replay beat: %s",
                resends.replays, resends.resent, resends.resent_long, LONG_PAYLOAD,
                sorted(collections.Counter(resends.lengths).items()), replay_beats.beats,
                replay_beats.owed_beats[ACK], replay_beats.owed_beats[NAK],
                replay_beats.owed_beats[UPDATEFC], replay_beats.owed_beats[RETURN],
                dict(replay_beats.gaps), dict(replay_beats.longest_gap),
                ", ".join(f"{kind} {max(waits, default=None)} of {schedule.bounds[kind]}"
                          for kind, waits in replay_beats.waits.items()))
    assert corrupted >= 10 and counts[NAK], f"{corrupted} TLPs corrupted, {counts[NAK]} Naks sent"
    assert shared + between >= 50, \
        f"only {shared} shared and {between} flanked Ack/Nak beats, the rule was not exercised"
    assert mixed >= 20, f"only {mixed} beats hold a DLLP and a TLP start"
    assert all(schedule.waits[kind] for kind in (ACK, NAK, UPDATEFC, RETURN)), \
        f"a kind of DLLP was never measured: {figures}"
    if block_error_rate:
        several = sum(1 for length in resends.lengths if length >= 2)
        assert resends.replays >= 20 and several >= 10 and resends.resent_long >= 20, \
            f"{resends.replays} replays, {several} of two TLPs or more, " \
            f"{resends.resent_long} long TLPs resent"
        assert counts[REPLAYED_TLP] >= resends.resent, \
            f"{counts[REPLAYED_TLP]} replayed TLP starts at the LPHY for {resends.resent} resends"
        owed = replay_beats.owed_beats
        assert owed[ACK] + owed[NAK] >= 50 and owed[NAK] and owed[RETURN] >= 20 \
            and replay_beats.waits[ACK] and replay_beats.waits[UPDATEFC], \
            f"DLLPs owed over too few replay beats: {dict(owed)} of {replay_beats.beats}"
    assert len(schedule.last_update) == 2, f"UpdateFCs seen of types {sorted(schedule.last_update)} only"
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()
    assert not problems, f"{len(problems)} DLLP schedule faults: {faults()}"


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def dllp_order_full_rate(dut):
    """LPHY takes every beat: every owed Ack, Nak and UpdateFC within its bound."""
    await run_order(dut, seed=4401, tx_rate=1.0, writes=600)


@cocotb.test()
async def dllp_order_backpressure(dut):
    """Random LPHY back-pressure: the same bounds in ready cycles."""
    await run_order(dut, seed=4402, tx_rate=0.684, writes=600)


@cocotb.test()
async def dllp_order_tlp_stream(dut):
    """New TLPs of 512 bytes back to back: owed DLLPs still within their bounds."""
    await run_order(dut, seed=4403, tx_rate=1.0, writes=600, stream=800)



def mixed_bytes(n):
    return STREAM_BYTES if n % 3 != 1 else 4 * (1 + (n * 11) % 64)


@cocotb.test()
async def dllp_order_replay(dut):
    """The partner Naks one in ten of the block's TLPs: owed DLLPs within their bounds across replays."""
    await run_order(dut, seed=4404, tx_rate=1.0, writes=1200, stream=1200, sizes=mixed_bytes,
                    block_error_rate=1 / 10, partner_ack_latency=400)


# =============================================================================
# Two VCs
# =============================================================================

# Interface Specification, section 4.4, with VC1 enabled: an owed UpdateFC
# can also wait for two flow control DLLPs of the other VC.
TWO_VC_RETURN_BOUND = 243
TWO_VC_REPEAT_MARGIN = 241

VC0_TCS = 0x0F
VC1_TCS = 0xF0
VC1_TC = 5


class TwoVcSchedule(DllpSchedule):
    """The DLLP schedule with the flow control state of each VC kept apart.

    UpdateFCs are owed per VC and type, and credit returns per VC. A
    received TLP belongs to the VC of its TC, and a posted TLP returns its
    credits with the last byte of its burst on that VC's AXI ID.
    """

    def __init__(self, ack_latency, updfc_interval, advertised, advertised_vc1, tc_map):
        super().__init__(ack_latency, updfc_interval, advertised)
        self.tc_map = tc_map
        self.bounds[UPDATEFC] = updfc_interval + TWO_VC_REPEAT_MARGIN
        self.bounds[RETURN] = TWO_VC_RETURN_BOUND
        self.initial = {}
        for vc, credits in ((0, advertised), (1, advertised_vc1)):
            for fc_type in (FC_P, FC_NP):
                self.initial[(vc, fc_type)] = credits[fc_type]
        self.received = {key: [0, 0] for key in self.initial}
        self.returned = {key: [0, 0] for key in self.initial}
        self.owed[RETURN] = {key: collections.deque() for key in self.initial if key[1] == FC_P}
        self.unwritten_vc = {0: collections.deque(), 1: collections.deque()}
        self.unwritten = self.unwritten_vc[0]
        self.fc_vcs = collections.deque()
        self.vc_counts = collections.Counter()
        self.update_beats = []

    def _received(self, raw):
        head = tlpmod.decode(raw)
        vc = vcmod.received_tlp(self.tc_map(), head)[0]
        fc_type, header, data = tlp_credits(raw)
        if vc is None or (vc, fc_type) not in self.received:
            return
        count = self.received[(vc, fc_type)]
        count[0] += header
        count[1] += data
        if fc_type == FC_P:
            last = max(address for address, _ in tlpmod.enabled_bytes(head))
            self.unwritten_vc[vc].append((last, header, data))

    def posted_written(self, edge, pairs, vc=0):
        unwritten = self.unwritten_vc[vc]
        if not pairs or not unwritten:
            return
        last, header, data = unwritten[0]
        if max(address for address, _ in pairs) != last:
            return
        unwritten.popleft()
        count = self.returned[(vc, FC_P)]
        count[0] += header
        count[1] += data
        self.owed[RETURN][(vc, FC_P)].append(Owed(RETURN, edge, tuple(count)))

    def beat(self, edge, starts):
        # The base schedule reads the type and fields; the VC ID is kept here
        # for _updatefc in the order the starts are taken.
        update_vcs = set()
        for _, is_dllp, first in starts:
            kind, _ = classify(is_dllp, first)
            if kind in (UPDATEFC, INITFC):
                word = int.from_bytes(first.to_bytes(4, "little"), "big")
                vc = (word >> 24) & 0x7
                self.vc_counts[f"{kind} VC{vc}"] += 1
                if kind == UPDATEFC:
                    self.fc_vcs.append(vc)
                    update_vcs.add(vc)
                if vc > 1:
                    self.error(edge, f"{kind} for VC{vc} from the block")
        if update_vcs:
            self.update_beats.append((edge, update_vcs))
        super().beat(edge, starts)

    def vc_turns(self, span=3):
        """UpdateFC beats followed within span edges by an UpdateFC of the other VC."""
        turns = 0
        for (edge, vcs), (later, next_vcs) in zip(self.update_beats, self.update_beats[1:]):
            if later - edge <= span and (vcs | next_vcs) == {0, 1}:
                turns += 1
        return turns

    def _updatefc(self, edge, fc_type, header, data):
        vc = self.fc_vcs.popleft()
        self._check_updatefc(edge, (vc, fc_type), f"VC{vc} UpdateFC-{FC_NAMES[fc_type]}", header, data)

    def finish(self, edge):
        errors = super().finish(edge)
        if self.unwritten_vc[1]:
            self.error(edge, f"{len(self.unwritten_vc[1])} received VC1 posted TLPs never seen whole "
                             f"on the AXI master, so their credit returns went unchecked")
        return errors


@cocotb.test()
async def dllp_order_two_vcs(dut):
    """VC1 enabled, writes both ways on both VCs: UpdateFCs of both VCs and every owed DLLP within the two-VC bounds."""
    seed = 4405
    tb = RegsTb(dut, seed=seed, budget=250_000, tx_rate=1.0)
    schedule = TwoVcSchedule(ACK_LATENCY, UPDFC_INTERVAL, tb.cfg.advertised, tb.cfg.advertised_vc1,
                             tb.cfg.tc_map)
    monitor = DlPortMonitor(schedule)
    tb.lphy.monitors.append(monitor)
    written = tb.scoreboard.axi_master_write

    def axi_written(pairs, axi_id=0, user=0):
        vc = vcmod.VC1 if axi_id == vcmod.AXI_ID[vcmod.VC1] else vcmod.VC0
        schedule.posted_written(tb.cycle, pairs, vc)
        written(pairs, axi_id, user)
    tb.scoreboard.axi_master_write = axi_written
    partner = tb.partner
    await tb.reset()
    await tb.write_checked(REG["ACK_LATENCY"], ACK_LATENCY)
    await tb.write_checked(REG["UPDFC_INTERVAL"], UPDFC_INTERVAL)
    tb.cfg.updfc_interval = UPDFC_INTERVAL
    await tb.bring_up()
    await tb.bring_up_vc1(VC0_TCS, VC1_TCS)
    start = tb.cycle
    schedule.dl_active(start)

    # outbound writes alternating TC0 and the VC1 TC
    async def outbound(count):
        events = []
        for n in range(count):
            tc = VC1_TC if n % 2 else 0
            address = EP_BAR32 + 0x400 * (n % 32) + (EP_REGION // 2 if tc else 0)
            events.append(tb.axi_write(address, pattern(seed + 5000 + n, 4 * (1 + (n * 11) % 64)), tc=tc))
            while sum(not event.is_set() for event in events) >= 8:
                await tb.cycles(1)
            await tb.cycles(10)
        for event in events:
            await event.wait()
            assert event.data.resp == AXI_OKAY, f"write response {event.data.resp}"
    writer = cocotb.start_soon(outbound(300))

    # inbound writes on both VCs, one in twelve with a bad LCRC
    partner.tlp_error_rate = 1 / 12
    sent = 0
    while sent < 800:
        for _ in range(4):
            tc = VC1_TC if sent % 2 else 0
            size = 4 * (1 + (sent * 7) % 32)
            tb.partner_write(0x9_0000 + 0x10_0000 * (tc != 0) + 0x100 * (sent % 256),
                             pattern(seed + sent, size), tc=tc)
            sent += 1
        await tb.cycles(20 + (sent * 13) % 40)
    await writer

    def faults():
        return "; ".join(schedule.errors[:5])

    async def settle(predicate, what):
        await tb.wait_for(lambda: schedule.errors or predicate(), 50_000, what)
        assert not schedule.errors, f"{len(schedule.errors)} DLLP schedule faults: {faults()}"
    await settle(tb.inbound_done, "inbound writes on AXI")
    await settle(tb.outbound_done, "outbound writes at the partner")
    partner.tlp_error_rate = 0.0
    await settle(lambda: partner.idle() and not partner.replay, "partner idle")
    problems = schedule.finish(tb.cycle)

    counts = schedule.counts
    figures = {kind: (schedule.largest(kind), schedule.bounds[kind])
               for kind in (ACK, NAK, UPDATEFC, RETURN)}
    tb.log.info("%d TLPs accepted, %d Acks, %d Naks, flow control DLLPs %s, %s",
                counts["rx accepted"], counts[ACK], counts[NAK], dict(schedule.vc_counts), dict(counts))
    tb.log.info("largest wait and bound in ready cycles: %s",
                ", ".join(f"{kind} {wait} of {bound}" for kind, (wait, bound) in figures.items()))
    assert counts[NAK] and partner.stats["tx_tlp_corrupted"] >= 10, "too few Naks exercised"
    assert all(schedule.waits[kind] for kind in (ACK, NAK, UPDATEFC, RETURN)), \
        f"a kind of DLLP was never measured: {figures}"
    assert sorted(schedule.last_update) == [(0, FC_P), (0, FC_NP), (1, FC_P), (1, FC_NP)], \
        f"UpdateFCs seen of {sorted(schedule.last_update)} only"
    assert schedule.vc_counts["UpdateFC VC1"] >= 20, f"only {schedule.vc_counts['UpdateFC VC1']} VC1 UpdateFCs"

    # the two VCs met at the flow control class, and Acks met UpdateFCs
    turns = schedule.vc_turns()
    shared, between = contention(kinds_of(monitor.beats, start))
    tb.log.info("%d UpdateFC beats with the other VC's UpdateFC within 3 edges, %d Ack/Nak beats "
                "shared with an UpdateFC, %d between two", turns, shared, between)
    assert turns >= 20, f"only {turns} UpdateFCs of one VC close behind the other's"
    assert shared + between >= 20, f"only {shared} shared and {between} flanked Ack/Nak beats"
    tb.scoreboard.check_inbound_writes()
    tb.scoreboard.check_outbound_writes()
    tb.final_check()
    assert not problems, f"{len(problems)} DLLP schedule faults: {faults()}"
