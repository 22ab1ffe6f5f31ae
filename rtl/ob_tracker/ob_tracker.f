frp_ob_tracker_pkg.sv
frp_ob_tracker_ramfifo.sv
frp_ob_tracker_decode.sv
frp_ob_tracker_table.sv
frp_ob_tracker_ring.sv
frp_ob_tracker_rd_req.sv
frp_ob_tracker_realign.sv
frp_ob_tracker_wr_cmd.sv
frp_ob_tracker_wr_seg.sv
frp_ob_tracker_wr_hdr.sv
frp_ob_tracker_wr_req.sv
frp_ob_tracker_rdata.sv
frp_ob_tracker_bresp.sv
frp_ob_tracker.sv
