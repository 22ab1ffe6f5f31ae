# =============================================================================
# test_reduced_pack_mix.py : mixed packed traffic at the reduced buffer sizes
# =============================================================================

import cocotb

from frp_env.sizes import reduced_sizes
from frp_model.config import advertisement
from test_rx_pack_mix import pack_mix_traffic

SIZES = reduced_sizes()
ADVERTISED = advertisement(SIZES["PQ_HDRS"], SIZES["PQ_BYTES"], SIZES["NPQ_HDRS"])
VC1_ADVERTISED = advertisement(SIZES["PQ1_HDRS"], SIZES["PQ1_BYTES"], SIZES["NPQ1_HDRS"])


@cocotb.test()
async def reduced_pack_mix_within_credits(dut):
    """Mixed MWr, MRd and Cpl of every size on both VCs up to the reduced credits."""
    await pack_mix_traffic(dut, 7341, 18, 60, ADVERTISED, VC1_ADVERTISED)
