# =============================================================================
# test_rx_overflow_masked.py : posted ring after a masked receiver overflow
# =============================================================================

import cocotb

from frp_env.partner import FC_P
from frp_model import tlp as tlpmod
from frp_model import transaction as tl
from test_tl_closure import CONTAIN, clear_counters
from test_tl_env import TlTb, pattern
from test_tl_gaps import ERR_RX_OVERFLOW, PostedCreditWatch

WRITE_BASE = 0x40_0000
WRITE_BYTES = 512
FLOOD = 56
WITHIN_HELD = 20
WITHIN_FREE = 10


@cocotb.test()
async def masked_overflow_posted_ring_recovers(dut):
    """Writes within the credits land after a masked posted data overrun."""
    tb = TlTb(dut, seed=2207, budget=400_000)
    partner = tb.partner
    await tb.reset()
    await tb.bring_up()
    await tb.write_reg(tl.REG_ERR_MASK, 1 << ERR_RX_OVERFLOW)
    await clear_counters(tb)
    notes = {}
    watch = PostedCreditWatch(tb, notes)
    written = 0

    def write():
        nonlocal written
        address = WRITE_BASE + WRITE_BYTES * written
        notes[address] = f"write {written}"
        partner.send_tlp(tlpmod.mem_write(address, pattern(written, WRITE_BYTES)),
                         note=f"write {written}")
        written += 1

    async def sent():
        await tb.wait_for(lambda: not partner.tl_queue, 50_000, "queued writes sent")
        await tb.cycles(500)

    # flood past the credits behind a held AXI master
    tb.hold_writes(True)
    limit = partner.tx_limit[FC_P]
    watch.bypass = True
    partner.tx_limit[FC_P] = [None, None]
    for _ in range(FLOOD):
        write()
    await sent()
    flooded = len(watch.overflowed)
    assert flooded > 0, "the flood stayed within the credits"

    # writes within the credits, first with the master held, then free
    partner.tx_limit[FC_P] = limit
    watch.bypass = False
    for _ in range(WITHIN_HELD):
        write()
    await tb.cycles(3000)
    tb.hold_writes(False)
    await sent()
    for _ in range(WITHIN_FREE):
        write()
    await sent()
    assert len(watch.overflowed) == flooded, "the partner passed the credits after the flood"

    landed = [address for address, fits in watch.fitted.items() if fits]
    await tb.wait_for(lambda: len(tb.m_b) == len(tb.m_aw) and len(tb.m_aw) >= len(landed),
                      50_000, "the writes on AXI")
    await tb.cycles(500)
    tb.log.info("%d writes, %d past the credits, %d AXI writes", written, flooded, len(tb.m_aw))

    # each write within the credits reaches memory once, the others never
    addresses = [entry[1] for entry in tb.m_aw]
    for n in range(written):
        address = WRITE_BASE + WRITE_BYTES * n
        fits = watch.fitted[address]
        want = pattern(n, WRITE_BYTES) if fits else bytes(WRITE_BYTES)
        assert tb.ram.read(address, WRITE_BYTES) == want, f"write {n} at {address:#x}: memory differs"
        starts = sum(1 for start in addresses if address <= start < address + WRITE_BYTES)
        assert starts == (1 if fits else 0), f"write {n}: {starts} AXI bursts"
    count = await tb.read_reg(tl.REG_ERR_COUNT + 4 * ERR_RX_OVERFLOW)
    assert count == flooded, f"RX_OVERFLOW counted {count}, {flooded} writes past the credits"
    assert not tb.level(CONTAIN) and tb.dl_up, "a masked overflow started containment"

    tb.scoreboard.checks += 1
    tb.final_check()
