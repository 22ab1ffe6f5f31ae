// =============================================================================
// tb_dl_rx.sv : receive data link with flat ports
// =============================================================================

module tb_dl_rx
  import frp_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [           $bits(frp_cfg_t)-1:0] cfg_i,
    input  logic [               $bits(ctm_t)-1:0] ctm_i,
    input  logic [                            1:0] dl_state_i,
    input  logic                                   lphy_rx_valid_i,
    input  logic [                     BEAT_W-1:0] lphy_rx_data_i,
    input  logic [                      SLOTS-1:0] lphy_rx_sop_i,
    input  logic [                SLOTS*POS_W-1:0] lphy_rx_sop_pos_i,
    input  logic [                      SLOTS-1:0] lphy_rx_sop_dllp_i,
    input  logic [                      SLOTS-1:0] lphy_rx_eop_i,
    input  logic [                SLOTS*POS_W-1:0] lphy_rx_eop_pos_i,
    input  logic [                      SLOTS-1:0] lphy_rx_eop_err_i,
    output logic [       $bits(rx_tlp_beat_t)-1:0] rx_tlp_o,
    output logic [VCS*FC_TYPES*$bits(dl_fc_t)-1:0] rx_fc_o,
    output logic [         $bits(dl_acknak_t)-1:0] rx_acknak_o,
    output logic [  SLOTS*$bits(dl_fc_slot_t)-1:0] rx_fc_slots_o,
    output logic [   SLOTS*$bits(dl_acknak_t)-1:0] rx_acknak_slots_o,
    output logic                                   rx_tlp_seen_o,
    output logic [         $bits(dl_acknak_t)-1:0] acknak_req_o,
    input  logic                                   acknak_sent_i,
    output logic [                  ERR_CNT_W-1:0] vc_discard_o,
    output logic [           $bits(err_cnt_t)-1:0] err_o
);

  rx_tlp_beat_t                rx_tlp;
  dl_fc_t       [VCS-1:0][FC_TYPES-1:0] rx_fc;
  dl_acknak_t                  rx_acknak;
  dl_fc_slot_t  [   SLOTS-1:0] rx_fc_slots;
  dl_acknak_t   [   SLOTS-1:0] rx_acknak_slots;
  dl_acknak_t                  acknak_req;
  err_cnt_t                    err;

  frp_dl_rx u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (frp_cfg_t'(cfg_i)),
      .ctm_i             (ctm_t'(ctm_i)),
      .dl_state_i        (dl_state_e'(dl_state_i)),
      .lphy_rx_valid_i   (lphy_rx_valid_i),
      .lphy_rx_data_i    (lphy_rx_data_i),
      .lphy_rx_sop_i     (lphy_rx_sop_i),
      .lphy_rx_sop_pos_i (lphy_rx_sop_pos_i),
      .lphy_rx_sop_dllp_i(lphy_rx_sop_dllp_i),
      .lphy_rx_eop_i     (lphy_rx_eop_i),
      .lphy_rx_eop_pos_i (lphy_rx_eop_pos_i),
      .lphy_rx_eop_err_i (lphy_rx_eop_err_i),
      .rx_tlp_o          (rx_tlp),
      .rx_fc_o           (rx_fc),
      .rx_acknak_o       (rx_acknak),
      .rx_fc_slots_o     (rx_fc_slots),
      .rx_acknak_slots_o (rx_acknak_slots),
      .rx_tlp_seen_o     (rx_tlp_seen_o),
      .acknak_req_o      (acknak_req),
      .acknak_sent_i     (acknak_sent_i),
      .vc_discard_o      (vc_discard_o),
      .err_o             (err)
  );

  assign rx_tlp_o          = rx_tlp;
  assign rx_fc_o           = rx_fc;
  assign rx_acknak_o       = rx_acknak;
  assign rx_fc_slots_o     = rx_fc_slots;
  assign rx_acknak_slots_o = rx_acknak_slots;
  assign acknak_req_o      = acknak_req;
  assign err_o             = err;

endmodule
