frp_dl_rx_pkg.sv
frp_dl_rx_locate.sv
frp_dl_rx_crc.sv
frp_dl_rx_seq.sv
frp_dl_rx_align.sv
frp_dl_rx.sv
