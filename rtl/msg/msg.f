frp_msg.sv
