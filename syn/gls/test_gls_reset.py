# =============================================================================
# test_gls_reset.py : netlist control outputs known after reset
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from frp_env.tb import FrpTb

# Handshakes, packet framing and level outputs of frp_root_port. Data,
# address and response fields are only read under their valid and may stay
# unknown while the RAM macros hold unknown words.
CONTROL_OUTPUTS = (
    "lphy_tx_valid_o",
    "lphy_tx_sop_o",
    "lphy_tx_sop_dllp_o",
    "lphy_tx_eop_o",
    "lphy_retrain_o",
    "lphy_link_disable_o",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_bvalid",
    "s_axi_arready",
    "s_axi_rvalid",
    "apb_pready",
    "intx_o",
    "err_cor_o",
    "err_nonfatal_o",
    "err_fatal_o",
    "contain_o",
    "pme_o",
    "dl_up_o",
)

CYCLES_AFTER_RESET = 32


def unknown_outputs(dut):
    found = []
    for name in CONTROL_OUTPUTS:
        text = str(getattr(dut, name).value)
        if any(bit not in "01" for bit in text):
            found.append(f"{name}={text}")
    return found


@cocotb.test()
async def reset_outputs_known(dut):
    """From unknown register and RAM contents, reset leaves every control output at 0 or 1."""
    for name in CONTROL_OUTPUTS:
        assert hasattr(dut, name), f"output {name} is not in the netlist"

    # Every register of the netlist starts unknown, and the testbench holds
    # the inputs idle from time 0
    tb = FrpTb(dut, seed=1)

    # Before the power-on reset falls, a quarter period in, the registers
    # still hold unknown values. None of them showing means the run did not
    # start from unknown values, and the test would prove nothing.
    await Timer(100, unit="ps")
    at_start = unknown_outputs(dut)
    dut._log.info("at start, unknown: %s", ", ".join(at_start) or "none")
    assert at_start, "every control output is known before reset"

    await RisingEdge(dut.clk_i)
    await ReadOnly()
    dut._log.info("before reset ends, unknown: %s", ", ".join(unknown_outputs(dut)) or "none")

    await FallingEdge(dut.clk_i)
    await tb.reset()
    for cycle in range(CYCLES_AFTER_RESET):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        unknown = unknown_outputs(dut)
        assert not unknown, f"cycle {cycle} after reset: unknown {', '.join(unknown)}"
    dut._log.info("%d control outputs known for %d cycles after reset",
                  len(CONTROL_OUTPUTS), CYCLES_AFTER_RESET)
