// =============================================================================
// frp_gls_public.vlt : top ports visible to cocotb in compiled runs
// =============================================================================

`verilator_config

// Only the top is made public. With every net of the netlist public, the
// compile of the whole netlist did not fit in a 14 GiB address space.
public_flat_rw -module "frp_root_port" -var "*"
