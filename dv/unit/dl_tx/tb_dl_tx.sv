// =============================================================================
// tb_dl_tx.sv : transmit data link with flat ports
// =============================================================================

module tb_dl_tx
  import frp_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [               $bits(frp_cfg_t)-1:0] cfg_i,
    input  logic [                   $bits(ctm_t)-1:0] ctm_i,
    input  logic [                                1:0] dl_state_i,
    input  logic                                       dl_up_fall_i,
    input  logic                                       tx_tlp_valid_i,
    output logic                                       tx_tlp_ready_o,
    input  logic [           $bits(tx_tlp_beat_t)-1:0] tx_tlp_i,
    input  logic                                       tx_tlp_vc_i,
    output logic                                       store_valid_o,
    input  logic                                       store_ready_i,
    output logic [           $bits(tx_tlp_beat_t)-1:0] store_beat_o,
    input  logic                                       replay_valid_i,
    output logic                                       replay_ready_o,
    input  logic [           $bits(tx_tlp_beat_t)-1:0] replay_beat_i,
    input  logic                                       replay_active_i,
    input  logic [                          SEQ_W-1:0] ackd_seq_i,
    input  logic [             $bits(dl_acknak_t)-1:0] acknak_req_i,
    output logic                                       acknak_sent_o,
    input  logic                                       initfc_req_i,
    input  logic                                       initfc_phase2_i,
    input  logic                                       initfc_vc_i,
    output logic                                       initfc_sent_o,
    input  logic [                   VCS*FC_TYPES-1:0] updfc_req_i,
    input  logic [VCS*FC_TYPES*$bits(fc_credit_t)-1:0] updfc_credit_i,
    output logic [                   VCS*FC_TYPES-1:0] updfc_sent_o,
    output logic                                       vc1_idle_o,
    output logic                                       lphy_tx_valid_o,
    input  logic                                       lphy_tx_ready_i,
    output logic [                         BEAT_W-1:0] lphy_tx_data_o,
    output logic [                          SLOTS-1:0] lphy_tx_sop_o,
    output logic [                    SLOTS*POS_W-1:0] lphy_tx_sop_pos_o,
    output logic [                          SLOTS-1:0] lphy_tx_sop_dllp_o,
    output logic [                          SLOTS-1:0] lphy_tx_eop_o,
    output logic [                    SLOTS*POS_W-1:0] lphy_tx_eop_pos_o
);

  tx_tlp_beat_t                        store_beat;
  logic         [SLOTS-1:0][POS_W-1:0] sop_pos;
  logic         [SLOTS-1:0][POS_W-1:0] eop_pos;

  frp_dl_tx u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (frp_cfg_t'(cfg_i)),
      .ctm_i             (ctm_t'(ctm_i)),
      .dl_state_i        (dl_state_e'(dl_state_i)),
      .dl_up_fall_i      (dl_up_fall_i),
      .tx_tlp_valid_i    (tx_tlp_valid_i),
      .tx_tlp_ready_o    (tx_tlp_ready_o),
      .tx_tlp_i          (tx_tlp_beat_t'(tx_tlp_i)),
      .tx_tlp_vc_i       (vc_e'(tx_tlp_vc_i)),
      .store_valid_o     (store_valid_o),
      .store_ready_i     (store_ready_i),
      .store_beat_o      (store_beat),
      .replay_valid_i    (replay_valid_i),
      .replay_ready_o    (replay_ready_o),
      .replay_beat_i     (tx_tlp_beat_t'(replay_beat_i)),
      .replay_active_i   (replay_active_i),
      .ackd_seq_i        (ackd_seq_i),
      .acknak_req_i      (dl_acknak_t'(acknak_req_i)),
      .acknak_sent_o     (acknak_sent_o),
      .initfc_req_i      (initfc_req_i),
      .initfc_phase2_i   (initfc_phase2_i),
      .initfc_vc_i       (vc_e'(initfc_vc_i)),
      .initfc_sent_o     (initfc_sent_o),
      .updfc_req_i       (updfc_req_i),
      .updfc_credit_i    (updfc_credit_i),
      .updfc_sent_o      (updfc_sent_o),
      .vc1_idle_o        (vc1_idle_o),
      .lphy_tx_valid_o   (lphy_tx_valid_o),
      .lphy_tx_ready_i   (lphy_tx_ready_i),
      .lphy_tx_data_o    (lphy_tx_data_o),
      .lphy_tx_sop_o     (lphy_tx_sop_o),
      .lphy_tx_sop_pos_o (sop_pos),
      .lphy_tx_sop_dllp_o(lphy_tx_sop_dllp_o),
      .lphy_tx_eop_o     (lphy_tx_eop_o),
      .lphy_tx_eop_pos_o (eop_pos)
  );

  assign store_beat_o      = store_beat;
  assign lphy_tx_sop_pos_o = sop_pos;
  assign lphy_tx_eop_pos_o = eop_pos;

endmodule
