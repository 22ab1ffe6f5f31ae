frp_link_ctrl.sv
