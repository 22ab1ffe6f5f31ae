frp_ib_bridge_pkg.sv
frp_ib_bridge_descq.sv
frp_ib_bridge_arb.sv
frp_ib_bridge_wr.sv
frp_ib_bridge_wdata.sv
frp_ib_bridge_rd.sv
frp_ib_bridge_cpl.sv
frp_ib_bridge.sv
