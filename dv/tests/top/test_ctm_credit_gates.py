# =============================================================================
# test_ctm_credit_gates.py : containment against requests held at credit gates
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from frp_env.partner import FC_CPL, FC_NP, FC_P
from frp_env.tb import EP_BAR32
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from frp_model import vc as vcmod
from test_tl_closure import CONTAIN, wait_restart
from test_tl_env import markers, pattern
from test_vc_env import TC_VC0, TC_VC1, VcTb, with_tc

VC0, VC1 = vcmod.VC0, vcmod.VC1
TC_OF = {VC0: TC_VC0, VC1: TC_VC1}
UNMAPPED_TC = 4

# partner credits small enough that a few requests fill them
SMALL = {FC_P: (4, 48), FC_NP: (2, 2), FC_CPL: (0, 0)}
ROOMY = {FC_P: (64, 512), FC_NP: (32, 32), FC_CPL: (0, 0)}
NEXT_LINK = ({FC_P: (12, 160), FC_NP: (6, 6), FC_CPL: (0, 0)},
             {FC_P: (20, 320), FC_NP: (3, 3), FC_CPL: (0, 0)})

SLOT = 0x400
OLD_BASE = 0x1_0000
OLD_END = 0x6_0000
NEW_BASE = 0x8_0000
READ_AREA = 0xE_0000
INBOUND_BASE = {VC0: 0x20_0000, VC1: 0x28_0000}
DL_UP_FALL_LIMIT = 4


# =============================================================================
# Wire monitor
# =============================================================================

class TlpWhileDown:
    """TLP beats the LPHY takes while DL_Up is low, and DL_Up against contain_o.

    Every transmit handshake that starts or continues a TLP is recorded with
    the DL_Up level of the same edge, and so is each rise of contain_o and
    each fall of DL_Up.
    """

    def __init__(self, tb):
        self.tb = tb
        self.faults = []
        self.contain_rises = []
        self.dl_up_falls = []
        self.tlp_beats = 0
        self._open = False
        self._contain = 0
        self._dl_up = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.tb.in_reset:
                self._open = False
                continue
            cycle = self.tb.cycle
            dl_up = int(dut.dl_up_o.value)
            contain = int(dut.contain_o.value)
            if contain and not self._contain:
                self.contain_rises.append(cycle)
            if self._dl_up and not dl_up:
                self.dl_up_falls.append(cycle)
                self._open = False
            self._contain, self._dl_up = contain, dl_up
            if not (int(dut.lphy_tx_valid_o.value) and int(dut.lphy_tx_ready_i.value)):
                continue
            sop = int(dut.lphy_tx_sop_o.value)
            eop = int(dut.lphy_tx_eop_o.value)
            dllp = int(dut.lphy_tx_sop_dllp_o.value)
            starts = [(pos, 0, not dllp >> slot & 1)
                      for slot, pos in enumerate(markers(sop, int(dut.lphy_tx_sop_pos_o.value)))]
            ends = [(pos, 1, None) for pos in markers(eop, int(dut.lphy_tx_eop_pos_o.value))]
            carries = self._open
            kind = None
            for _, is_end, is_tlp in sorted(starts + ends):
                if is_end:
                    if kind:
                        carries = True
                    kind = None
                else:
                    kind = is_tlp
                    carries = carries or is_tlp
            self._open = bool(kind)
            if carries:
                self.tlp_beats += 1
                if not dl_up:
                    self.faults.append(f"cycle {cycle}: TLP beat taken by the LPHY with DL_Up low")

    def check(self, board):
        board.errors.extend(self.faults[:10])
        for rise in self.contain_rises:
            falls = [fall for fall in self.dl_up_falls if fall <= rise + DL_UP_FALL_LIMIT]
            if not falls or falls[-1] < rise - 64:
                board.error(f"containment from cycle {rise}: DL_Up not low within {DL_UP_FALL_LIMIT} cycles")
        board.checks += 1


# =============================================================================
# Episode
# =============================================================================

def tc_tlps(tb, first, vc, kind):
    """Memory writes (kind "w") or reads ("r") of a VC's TC at the partner from entry first on."""
    found = []
    for _, raw in tb.partner_log[first:]:
        head = tlpmod.decode(raw)
        if head.is_mem and head.tc == TC_OF[vc] and head.has_data == (kind == "w"):
            found.append(head)
    return found


async def gated_episode(tb, rng, episode, gated, trigger, monitor):
    partner = tb.partner
    other = VC1 if gated == VC0 else VC0
    first_log = len(tb.partner_log)
    writes, reads = [], []
    partner.hold_credits(gated, True)
    in_force = partner.credits if gated == VC0 else partner.vc1.credits
    gated_writes = in_force[FC_P][0] + 4
    gated_reads = in_force[FC_NP][0] + 2

    # requests on both VCs, the gated VC's beyond its credits
    for vc, count in ((gated, gated_writes), (other, 3)):
        for n in range(count):
            slot = (episode * 32 + len(writes)) * SLOT
            address = EP_BAR32 + OLD_BASE + slot + rng.randrange(0, 64)
            data = pattern(episode * 100 + len(writes), rng.randint(32, 256))
            task = cocotb.start_soon(tb.axi.write(address, data, awid=vc, user=TC_OF[vc]))
            writes.append((vc, address, data, task))
    for vc, count in ((gated, gated_reads), (other, 2)):
        for n in range(count):
            address = EP_BAR32 + READ_AREA + rng.randrange(0, 0x1_0000)
            length = rng.randint(4, 256)
            if address % 0x1000 + length > 0x1000:
                address -= length
            task = cocotb.start_soon(tb.axi.read(address, length, arid=2 + vc, user=TC_OF[vc]))
            reads.append((vc, address, length, task))

    # the gated VC stops at the partner's credits
    seen = -1
    stable = 0
    while stable < 6:
        await tb.cycles(100)
        now = len(tb.partner_log)
        stable = stable + 1 if now == seen else 0
        seen = now
    sent_writes = tc_tlps(tb, first_log, gated, "w")
    sent_reads = tc_tlps(tb, first_log, gated, "r")
    tb.log.info("episode %d: VC%d gated with %d writes and %d reads at the partner", episode, gated,
                len(sent_writes), len(sent_reads))
    assert len(sent_writes) < gated_writes, \
        f"episode {episode}: every VC{gated} write passed the gate with the credits held"
    other_writes = tc_tlps(tb, first_log, other, "w")
    assert len(other_writes) == 3, \
        f"episode {episode}: {len(other_writes)} of 3 VC{other} writes sent while VC{gated} is gated"

    # containment around the UpdateFC that frees the gate
    offset = rng.randint(-40, 40)
    fc_first = len(tb.vc_ports.rx_fc)

    def update_seen():
        return [edge for edge, kind, vc_id in tb.vc_ports.rx_fc[fc_first:]
                if kind == "UpdateFC" and vc_id == gated]

    async def start_containment():
        if trigger == "link":
            tb.lphy.drop_link(rng.randint(100, 400))
        else:
            raw = with_tc(tlpmod.mem_write(INBOUND_BASE[VC0], pattern(episode, 16)), UNMAPPED_TC)
            partner.send_tlp(raw, vc=0)
        await tb.wait_for(lambda: tb.level(CONTAIN), 3000, f"episode {episode}: containment")

    if offset >= 0:
        partner.hold_credits(gated, False)
        await tb.wait_for(update_seen, 3000, f"episode {episode}: VC{gated} UpdateFC at the block")
        await tb.cycles(offset)
        await start_containment()
    else:
        await start_containment()
        await tb.cycles(-offset)
        partner.hold_credits(gated, False)
    contain_at = monitor.contain_rises[-1]
    updates = update_seen()
    tb.log.info("episode %d: %s containment at cycle %d, VC%d UpdateFC at %s (offset %d)", episode,
                trigger, contain_at, gated, updates[:1], offset)

    # the partner's credits of the next link, set while the link is down
    await tb.wait_for(lambda: not tb.lphy.link_up, 5000, f"episode {episode}: LinkUp low")
    fresh = NEXT_LINK[episode % 2]
    partner.credits = dict(fresh if gated == VC0 else ROOMY)
    partner.vc1.credits = dict(fresh if gated == VC1 else ROOMY)

    # every request answered as section 5.3 and section 9 give
    arrived = {}
    for vc in (gated, other):
        for head in tc_tlps(tb, first_log, vc, "w"):
            arrived.update(tlpmod.enabled_bytes(head))
    for vc, address, data, task in writes:
        result = await task
        assert result.resp in (tl.AXI_OKAY, tl.AXI_SLVERR), \
            f"episode {episode}: VC{vc} write {address:#x}: response {result.resp}"
        got = tb.endpoint_bytes(address, len(data))
        carried = [address + k in arrived for k in range(len(data))]
        if any(carried):
            assert result.resp == tl.AXI_OKAY, f"episode {episode}: write {address:#x} sent but answered SLVERR"
        for k, byte in enumerate(data):
            want = byte if carried[k] else 0
            assert got[k] == want, (f"episode {episode}: VC{vc} write {address:#x} byte {k}: endpoint "
                                    f"{got[k]:#04x}, {'sent' if carried[k] else 'never sent'}")
    read_tlps = tc_tlps(tb, first_log, gated, "r") + tc_tlps(tb, first_log, other, "r")
    for vc, address, length, task in reads:
        result = await task
        if result.resp == tl.AXI_OKAY:
            assert result.data == tb.endpoint_bytes(address, length), \
                f"episode {episode}: VC{vc} read {address:#x}: data differs"
            assert any(head.address <= address < head.address + 4 * head.dw_length for head in read_tlps), \
                f"episode {episode}: VC{vc} read {address:#x} OKAY without its TLP at the partner"
        else:
            assert result.resp == tl.AXI_SLVERR, f"episode {episode}: VC{vc} read {address:#x}: {result.resp}"

    # a request during containment gets SLVERR
    if tb.level(CONTAIN):
        result = await tb.axi.read(EP_BAR32 + 0x100, 4, arid=5, user=TC_OF[gated])
        assert result.resp == tl.AXI_SLVERR, f"episode {episode}: read in containment answered {result.resp}"

    await wait_restart(tb, f"episode {episode}")
    await tb.wait_vc1_negotiated()
    return offset


async def next_link_traffic(tb, rng, episode):
    """Checked writes and reads of both VCs each way on the new link."""
    tasks = []
    for vc in (VC0, VC1):
        for n in range(6):
            address = EP_BAR32 + NEW_BASE + (episode * 32 + vc * 16 + n) * SLOT
            data = pattern(1000 + episode * 50 + vc * 10 + n, rng.randint(4, 512))
            tasks.append(("w", vc, address, data, cocotb.start_soon(
                tb.axi.write(address, data, awid=vc, user=TC_OF[vc]))))
        for n in range(3):
            address = EP_BAR32 + READ_AREA + rng.randrange(0, 0x1_0000) & ~0x3
            length = rng.randint(4, 512)
            if address % 0x1000 + length > 0x1000:
                address -= length
            tasks.append(("r", vc, address, length, cocotb.start_soon(
                tb.axi.read(address, length, arid=2 + vc, user=TC_OF[vc]))))
        for n in range(8):
            address = INBOUND_BASE[vc] + (episode * 8 + n) * SLOT
            tb.send_write(address, pattern(2000 + episode * 20 + n, rng.randint(1, 256)), TC_OF[vc])
    for kind, vc, address, item, task in tasks:
        result = await task
        assert result.resp == tl.AXI_OKAY, f"next link {episode}: VC{vc} {kind} {address:#x}: {result.resp}"
        if kind == "r":
            assert result.data == tb.endpoint_bytes(address, item), f"next link: VC{vc} read {address:#x}"
    await tb.quiesce()
    await tb.wait_for(tb.inbound_done, 20_000, "inbound writes of the next link")
    for kind, vc, address, item, task in tasks:
        if kind == "w":
            assert tb.endpoint_bytes(address, len(item)) == item, f"next link: VC{vc} write {address:#x}"


async def credit_gate_containment(dut, seed, gated, trigger, episodes=8):
    credits = SMALL if gated == VC0 else ROOMY
    vc1_credits = SMALL if gated == VC1 else ROOMY
    tb = VcTb(dut, seed=seed, budget=400_000, credits=dict(credits), vc1_credits=dict(vc1_credits),
              slave_backpressure=False)
    rng = random.Random(seed)
    monitor = TlpWhileDown(tb)
    await tb.reset()
    await tb.bring_up()
    await tb.vc1_on()
    tb.fill_endpoint(seed)
    tb.ep_mem32[OLD_BASE:OLD_END] = bytes(OLD_END - OLD_BASE)
    offsets = []
    for episode in range(episodes):
        offsets.append(await gated_episode(tb, rng, episode, gated, trigger, monitor))
        await next_link_traffic(tb, rng, episode)
    tb.log.info("offsets of containment after the UpdateFC: %s, TLP beats %d", offsets, monitor.tlp_beats)
    monitor.check(tb.scoreboard)
    tb.scoreboard.check_inbound_writes()
    tb.check_exactly_one_outcome()
    tb.final_check()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def ctm_gate_vc1_link_loss(dut):
    """Requests held at the VC1 credit gate, LinkUp lost around the freeing UpdateFC, then a new link."""
    await credit_gate_containment(dut, 8101, VC1, "link")


@cocotb.test()
async def ctm_gate_vc1_malformed(dut):
    """Requests held at the VC1 credit gate, a Malformed TLP around the freeing UpdateFC, then a new link."""
    await credit_gate_containment(dut, 8111, VC1, "malformed")


@cocotb.test()
async def ctm_gate_vc0_link_loss(dut):
    """Requests held at the VC0 credit gate, LinkUp lost around the freeing UpdateFC, then a new link."""
    await credit_gate_containment(dut, 8121, VC0, "link")


@cocotb.test()
async def ctm_gate_vc0_malformed(dut):
    """Requests held at the VC0 credit gate, a Malformed TLP around the freeing UpdateFC, then a new link."""
    await credit_gate_containment(dut, 8131, VC0, "malformed")
