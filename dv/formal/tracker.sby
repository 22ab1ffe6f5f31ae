# =============================================================================
# tracker.sby : outbound tracker entry life cycle proof
# =============================================================================

# proof: unbounded, every property
# order: unbounded, the completion order of the watched entry as well

[tasks]
proof
order

[options]
proof: mode  prove
proof: depth 2
order: mode  prove
order: depth 2
timeout 600

[engines]
smtbmc yices

[script]
proof: read_slang -DFORMAL -DFRP_NO_ASSERT --top frp_formal_tracker frp_pkg.sv frp_fifo.sv frp_ob_tracker_pkg.sv frp_ob_tracker_table.sv frp_formal_tracker.sv
order: read_slang -DFORMAL -DFRP_NO_ASSERT -DFRP_TRACKER_ORDER --top frp_formal_tracker frp_pkg.sv frp_fifo.sv frp_ob_tracker_pkg.sv frp_ob_tracker_table.sv frp_formal_tracker.sv
prep -top frp_formal_tracker

[files]
build/formal/narrow/frp_pkg.sv
rtl/common/frp_assert.svh
rtl/common/frp_fifo.sv
rtl/ob_tracker/frp_ob_tracker_pkg.sv
rtl/ob_tracker/frp_ob_tracker_table.sv
dv/formal/frp_formal_tracker.sv
