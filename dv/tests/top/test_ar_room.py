# =============================================================================
# test_ar_room.py : AR handshake only for reads that fit the owed beats and ring
# =============================================================================

import cocotb

from frp_env.sizes import FULL_SIZES
from frp_env.tb import EP_BAR32
from frp_model import transaction as tl
from frp_model.config import CONTAINMENT_ERRORS_MAX_CYCLES
from frp_model.vc import OWED_BEATS
from test_tl_env import TlTb
from test_tl_review import answer, held_reads

GRANULE_BYTES = 16
RING_GRANULES = FULL_SIZES["CPL_RING_BYTES"] // GRANULE_BYTES


def read_granules(address, length):
    """Completion space of a read sent as one TLP: one granule per 16 bytes, one more off a boundary."""
    first_dw = address // 4
    dws = (address + length + 3) // 4 - first_dw
    return (dws + 3) // 4 + (1 if first_dw % 4 else 0)


async def wait_steady(tb, count, cycles, limit, what):
    """Wait until count() has stayed the same for cycles cycles, and return it."""
    last, since = count(), tb.cycle
    while tb.cycle - since < cycles:
        if tb.cycle > limit:
            raise AssertionError(f"{what} still changing at cycle {tb.cycle}")
        await tb.cycles(1)
        if count() != last:
            last, since = count(), tb.cycle
    return last


# =============================================================================
# Owed R beats
# =============================================================================

SMALL_READS = 27
SMALL_BEATS = 16
LARGE_BEATS = 256


@cocotb.test()
async def ar_held_at_owed_beats(dut):
    """27 reads owe 432 R beats: a read of 256 beats waits on AR, and the 27 are answered in 512 cycles."""
    tb = TlTb(dut, seed=3901, budget=200_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    held = held_reads(tb)
    small = [cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x1000 + 512 * n, 4 * SMALL_BEATS, size=2))
             for n in range(SMALL_READS)]
    await tb.wait_for(lambda: len(held) >= SMALL_READS, 10_000, "the small reads at the partner")
    large = cocotb.start_soon(tb.axi.read(EP_BAR32 + 0x10_0000, 4 * LARGE_BEATS, size=2))
    taken = await wait_steady(tb, lambda: len(tb.s_ar), 300, 50_000, "AR handshakes")
    owed = SMALL_READS * SMALL_BEATS
    assert owed + LARGE_BEATS > OWED_BEATS, "the large read must not fit"
    assert taken == SMALL_READS, \
        f"{taken} reads taken on AR with {owed} of {OWED_BEATS} beats owed, the large read needs {LARGE_BEATS}"

    tb.lphy.drop_link(2000)
    await tb.wait_for(lambda: tb.lphy.last_fall is not None, 100, "the LinkUp fall")
    fall = tb.lphy.last_fall
    for task in small + [large]:
        result = await task
        assert result.resp == tl.AXI_SLVERR, f"read answered {result.resp} after the LinkUp loss"
    last = max(cycle for cycle, _, _ in tb.s_r_last[:SMALL_READS])
    assert last - fall <= CONTAINMENT_ERRORS_MAX_CYCLES, \
        f"last error response of the reads taken {last - fall} cycles after LinkUp fell, " \
        f"target {CONTAINMENT_ERRORS_MAX_CYCLES}"
    tb.check_exactly_one_outcome()
    tb.request_filter = None
    await tb.bring_up(limit=60_000)
    tb.final_check()


# =============================================================================
# Completion ring space
# =============================================================================

RING_READ_BYTES = 512


@cocotb.test()
async def ar_held_for_ring_space(dut):
    """Reads of 512 bytes reserve the whole ring: the next waits on AR until one is answered."""
    tb = TlTb(dut, seed=3902, budget=200_000, slave_backpressure=False)
    await tb.reset()
    await tb.bring_up()
    tb.fill_endpoint(39)
    held = held_reads(tb)
    need = read_granules(EP_BAR32, RING_READ_BYTES)
    fitting = RING_GRANULES // need
    assert fitting * need == RING_GRANULES, "the reads must fill the ring exactly"
    addresses = [EP_BAR32 + 0x4_0000 + RING_READ_BYTES * n for n in range(fitting + 1)]
    tasks = [cocotb.start_soon(tb.axi.read(address, RING_READ_BYTES)) for address in addresses]
    taken = await wait_steady(tb, lambda: len(tb.s_ar), 300, 50_000, "AR handshakes")
    assert taken == fitting, f"{taken} reads taken on AR, {fitting} fill the ring of {RING_GRANULES} granules"
    assert len(held) == fitting, f"{len(held)} reads at the partner, {fitting} expected"

    # answering the oldest frees its space, and the last read is taken
    tb.request_filter = None
    answer(tb, held[0][1])
    await tb.wait_for(lambda: len(tb.s_ar) > fitting, 10_000, "the last read taken")
    for _, head in held[1:]:
        answer(tb, head)
    for address, task in zip(addresses, tasks):
        result = await task
        assert result.resp == tl.AXI_OKAY, f"read {address:#x}: response {result.resp}"
        assert result.data == tb.endpoint_bytes(address, RING_READ_BYTES), f"read {address:#x}: data"
    tb.scoreboard.checks += 1
    tb.check_exactly_one_outcome()
    await tb.quiesce()
    tb.final_check()
