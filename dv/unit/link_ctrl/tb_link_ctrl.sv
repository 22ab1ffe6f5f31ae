// =============================================================================
// tb_link_ctrl.sv : link control with flat ports
// =============================================================================

module tb_link_ctrl
  import frp_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [               $bits(frp_cfg_t)-1:0] cfg_i,
    input  logic [                   $bits(ctm_t)-1:0] ctm_i,
    input  logic                                       lphy_link_up_i,
    output logic                                       lphy_retrain_o,
    output logic                                       lphy_link_disable_o,
    input  logic [    VCS*FC_TYPES*$bits(dl_fc_t)-1:0] rx_fc_i,
    input  logic [      SLOTS*$bits(dl_fc_slot_t)-1:0] rx_fc_slots_i,
    input  logic                                       rx_tlp_seen_i,
    input  logic                                       vc1_tlp_seen_i,
    input  logic                                       vc1_idle_i,
    input  logic                                       retrain_req_i,
    output logic                                       initfc_req_o,
    output logic                                       initfc_phase2_o,
    output logic                                       initfc_vc_o,
    input  logic                                       initfc_sent_i,
    output logic [                            VCS-1:0] partner_fc_valid_o,
    output logic [VCS*FC_TYPES*$bits(fc_credit_t)-1:0] partner_fc_o,
    output logic [            VCS*$bits(tx_mps_t)-1:0] tx_mps_o,
    output logic [                                1:0] dl_state_o,
    output logic [                                1:0] vc1_state_o,
    output logic [                                1:0] vc1_status_o,
    output logic                                       dl_up_o,
    output logic                                       dl_up_fall_o,
    output logic                                       link_idle_o,
    output logic [               $bits(err_cnt_t)-1:0] err_o
);

  dl_fc_t      [  VCS-1:0][FC_TYPES-1:0] rx_fc;
  dl_fc_slot_t [SLOTS-1:0]               rx_fc_slots;
  fc_credit_t  [  VCS-1:0][FC_TYPES-1:0] partner_fc;
  tx_mps_t     [  VCS-1:0]               tx_mps;
  dl_state_e                             dl_state;
  vc_state_e                             vc1_state;
  vc_state_e                             vc1_status;
  vc_e                                   initfc_vc;
  err_cnt_t                              err;

  assign rx_fc       = rx_fc_i;
  assign rx_fc_slots = rx_fc_slots_i;

  frp_link_ctrl u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (frp_cfg_t'(cfg_i)),
      .ctm_i              (ctm_t'(ctm_i)),
      .lphy_link_up_i     (lphy_link_up_i),
      .lphy_retrain_o     (lphy_retrain_o),
      .lphy_link_disable_o(lphy_link_disable_o),
      .rx_fc_i            (rx_fc),
      .rx_fc_slots_i      (rx_fc_slots),
      .rx_tlp_seen_i      (rx_tlp_seen_i),
      .vc1_tlp_seen_i     (vc1_tlp_seen_i),
      .vc1_idle_i         (vc1_idle_i),
      .retrain_req_i      (retrain_req_i),
      .initfc_req_o       (initfc_req_o),
      .initfc_phase2_o    (initfc_phase2_o),
      .initfc_vc_o        (initfc_vc),
      .initfc_sent_i      (initfc_sent_i),
      .partner_fc_valid_o (partner_fc_valid_o),
      .partner_fc_o       (partner_fc),
      .tx_mps_o           (tx_mps),
      .dl_state_o         (dl_state),
      .vc1_state_o        (vc1_state),
      .vc1_status_o       (vc1_status),
      .dl_up_o            (dl_up_o),
      .dl_up_fall_o       (dl_up_fall_o),
      .link_idle_o        (link_idle_o),
      .err_o              (err)
  );

  assign initfc_vc_o  = initfc_vc;
  assign partner_fc_o = partner_fc;
  assign tx_mps_o     = tx_mps;
  assign dl_state_o   = dl_state;
  assign vc1_state_o  = vc1_state;
  assign vc1_status_o = vc1_status;
  assign err_o        = err;

endmodule
