frp_rx_buf_pkg.sv
frp_rx_buf_ring.sv
frp_rx_buf_hdrq.sv
frp_rx_buf_cplq.sv
frp_rx_buf_fc.sv
frp_rx_buf_pread.sv
frp_rx_buf_cpl_check.sv
frp_rx_buf_front.sv
frp_rx_buf_commit.sv
frp_rx_buf_np_age.sv
frp_rx_buf_cpl_age.sv
frp_rx_buf_credit.sv
frp_rx_buf.sv
