+incdir+rtl/common
rtl/common/frp_pkg.sv
rtl/common/frp_fifo.sv
rtl/ib_bridge/frp_ib_bridge_pkg.sv
rtl/ib_bridge/frp_ib_bridge_wr.sv
rtl/ib_bridge/frp_ib_bridge_rd.sv
dv/formal/frp_formal_posted.sv
dv/formal/frp_formal_posted_tb.sv
