# =============================================================================
# test_reduced_overrun.py : posted data overrun at the reduced sizes
# =============================================================================

import cocotb

from frp_env.partner import FC_P
from frp_env.sizes import reduced_sizes
from frp_model import vc as vcmod
from frp_model.config import advertisement
from test_rx_overrun import posted_overrun
from test_tl_env import TlTb

SIZES = reduced_sizes()
ADVERTISED = advertisement(SIZES["PQ_HDRS"], SIZES["PQ_BYTES"], SIZES["NPQ_HDRS"])


@cocotb.test()
async def reduced_rx_overrun_vc0(dut):
    """Posted writes past the reduced credits on VC0 are dropped, and every later write within them lands."""
    tb = TlTb(dut, seed=5121, budget=200_000)
    tb.cfg.advertised = dict(ADVERTISED)
    tb.partner.expected_block_credits = dict(ADVERTISED)
    await tb.reset()
    await tb.bring_up()
    await posted_overrun(tb, vcmod.VC0, 0, ADVERTISED[FC_P], 56, 20, 10)
