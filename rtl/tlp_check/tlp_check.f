frp_tlp_check_pkg.sv
frp_tlp_check_rules.sv
frp_tlp_check_ecrc.sv
frp_tlp_check.sv
