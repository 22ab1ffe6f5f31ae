+incdir+rtl/common
rtl/common/frp_pkg.sv
rtl/regs/frp_regs_ctm.sv
dv/formal/frp_formal_ctm.sv
dv/formal/frp_formal_ctm_tb.sv
