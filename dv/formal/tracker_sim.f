+incdir+rtl/common
rtl/common/frp_pkg.sv
rtl/common/frp_fifo.sv
rtl/ob_tracker/frp_ob_tracker_pkg.sv
rtl/ob_tracker/frp_ob_tracker_table.sv
dv/formal/frp_formal_tracker.sv
dv/formal/frp_formal_tracker_tb.sv
