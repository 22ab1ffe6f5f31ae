# =============================================================================
# posted.sby : inbound posted retirement and ordering proof
# =============================================================================

# order: ordering properties, with the write path bound of the bound task
#        taken as given
# bound: the write path bound alone

[tasks]
order
bound

[options]
order: mode  prove
order: depth 2
bound: mode  prove
bound: depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
order: read_slang -DFORMAL -DFRP_NO_ASSERT --top frp_formal_posted frp_pkg.sv frp_fifo.sv frp_ib_bridge_pkg.sv frp_ib_bridge_wr.sv frp_ib_bridge_rd.sv frp_formal_posted.sv
bound: read_slang -DFORMAL -DFRP_NO_ASSERT -DFRP_POSTED_BOUND --top frp_formal_posted frp_pkg.sv frp_fifo.sv frp_ib_bridge_pkg.sv frp_ib_bridge_wr.sv frp_ib_bridge_rd.sv frp_formal_posted.sv
prep -top frp_formal_posted
flatten
cutpoint w:u_wr.a_kind w:u_wr.a_desc w:u_rd.a_desc
opt_clean

[files]
build/formal/narrow/frp_pkg.sv
rtl/common/frp_assert.svh
rtl/common/frp_fifo.sv
rtl/ib_bridge/frp_ib_bridge_pkg.sv
rtl/ib_bridge/frp_ib_bridge_wr.sv
rtl/ib_bridge/frp_ib_bridge_rd.sv
dv/formal/frp_formal_posted.sv
