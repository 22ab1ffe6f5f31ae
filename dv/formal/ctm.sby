# =============================================================================
# ctm.sby : containment sequencer flush bound proof
# =============================================================================

# flush: unbounded, every property that holds
# known: the property that fails on the current design, expected to fail

[tasks]
flush
known

[options]
flush: mode  prove
flush: depth 2
known: mode  bmc
known: depth 12
known: expect fail
timeout 300

[engines]
smtbmc yices

[script]
flush: read_slang -DFORMAL -DFRP_NO_ASSERT --top frp_formal_ctm frp_pkg.sv frp_regs_ctm.sv frp_formal_ctm.sv
known: read_slang -DFORMAL -DFRP_NO_ASSERT -DFRP_FORMAL_KNOWN --top frp_formal_ctm frp_pkg.sv frp_regs_ctm.sv frp_formal_ctm.sv
prep -top frp_formal_ctm

[files]
rtl/common/frp_pkg.sv
rtl/common/frp_assert.svh
rtl/regs/frp_regs_ctm.sv
dv/formal/frp_formal_ctm.sv
