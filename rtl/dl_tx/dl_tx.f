frp_dl_tx_crc_pkg.sv
frp_dl_tx_pkg.sv
frp_dl_tx_lcrc.sv
frp_dl_tx_dllp.sv
frp_dl_tx_pack.sv
frp_dl_tx_outq.sv
frp_dl_tx.sv
