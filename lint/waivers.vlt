// =============================================================================
// waivers.vlt : lint waivers for the shipped build
// =============================================================================

`verilator_config

// The package holds the whole block's sizes and encodings. A unit linted on
// its own uses only a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/frp_pkg.sv"

// Header helpers take whole DWs and use a few of their bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/frp_pkg.sv"

// Size parameters take the names of the package sizes they replace, so the
// units read them unchanged
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*upper scope: 'ADV_*'"
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*upper scope: '*Q_HDRS'"
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*upper scope: '*Q1_HDRS'"
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*upper scope: '*_BYTES'"
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*upper scope: 'RING_GRANULES'"

// A ring below full size is addressed by the low bits of its granule
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx_buf/frp_rx_buf.sv" -match "*'ring_rd_granule_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rx_buf/frp_rx_buf.sv" -match "*'p_rd_granule'*"

// Assertions read the reset in their disable clause, which the linter counts
// as a synchronous use of a net that also resets flops asynchronously.
lint_off -rule SYNCASYNCNET

// Status outputs of shared FIFOs (count, ready) are left open by name where a
// unit does not need them.
lint_off -rule PINCONNECTEMPTY
