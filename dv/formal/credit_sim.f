+incdir+rtl/common
rtl/common/frp_pkg.sv
rtl/tx_queue/frp_tx_queue_pkg.sv
rtl/tx_queue/frp_tx_queue_credit.sv
dv/formal/frp_formal_credit.sv
dv/formal/frp_formal_credit_tb.sv
