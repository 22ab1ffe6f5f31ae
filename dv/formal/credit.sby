# =============================================================================
# credit.sby : transmit credit gate proof
# =============================================================================

[options]
mode    prove
depth   4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DFRP_NO_ASSERT --top frp_formal_credit frp_pkg.sv frp_tx_queue_pkg.sv frp_tx_queue_credit.sv frp_formal_credit.sv
prep -top frp_formal_credit

[files]
rtl/common/frp_pkg.sv
rtl/common/frp_assert.svh
rtl/tx_queue/frp_tx_queue_pkg.sv
rtl/tx_queue/frp_tx_queue_credit.sv
dv/formal/frp_formal_credit.sv
