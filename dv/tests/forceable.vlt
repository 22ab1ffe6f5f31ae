// =============================================================================
// forceable.vlt : nets the top-level tests force
// =============================================================================

`verilator_config

// Completion queue handshake between the receive buffers and the tracker.
// Both nets are forced together, so that each side sees the hold on its
// own input whatever it computes its transfer from.
forceable -module "frp_root_port" -var "cq_valid"
forceable -module "frp_root_port" -var "cq_ready"
