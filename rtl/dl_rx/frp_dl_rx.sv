// =============================================================================
// frp_dl_rx.sv : receive data link layer
// =============================================================================

`include "frp_assert.svh"

module frp_dl_rx
  import frp_pkg::*;
  import frp_dl_rx_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    // Only the AckNak latency, the VC1 enable and the TC/VC map are read
    /* verilator lint_off UNUSEDSIGNAL */
    input frp_cfg_t  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ctm_t      ctm_i,
    input dl_state_e dl_state_i,

    input logic                         lphy_rx_valid_i,
    input logic [BEAT_W-1:0]            lphy_rx_data_i,
    input logic [ SLOTS-1:0]            lphy_rx_sop_i,
    input logic [ SLOTS-1:0][POS_W-1:0] lphy_rx_sop_pos_i,
    input logic [ SLOTS-1:0]            lphy_rx_sop_dllp_i,
    input logic [ SLOTS-1:0]            lphy_rx_eop_i,
    input logic [ SLOTS-1:0][POS_W-1:0] lphy_rx_eop_pos_i,
    input logic [ SLOTS-1:0]            lphy_rx_eop_err_i,

    output rx_tlp_beat_t                         rx_tlp_o,
    output dl_fc_t       [  VCS-1:0][FC_TYPES-1:0] rx_fc_o,
    output dl_fc_slot_t  [SLOTS-1:0]               rx_fc_slots_o,
    output dl_acknak_t                             rx_acknak_o,
    output dl_acknak_t   [SLOTS-1:0]               rx_acknak_slots_o,
    output logic                                   rx_tlp_seen_o,
    output dl_acknak_t                             acknak_req_o,
    input  logic                                   acknak_sent_i,
    output logic         [ERR_CNT_W-1:0]           vc_discard_o,
    output logic                                   vc1_rx_o,
    output err_cnt_t                               err_o
);

  loc_beat_t  loc;
  crc2_beat_t crc;
  seq_beat_t  seq;

  // ===========================================================================
  // Input register and locate
  // ===========================================================================

  frp_dl_rx_locate u_locate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (ctm_i.clear),
      .vc_cfg_i          (cfg_i.vc),
      .lphy_rx_valid_i   (lphy_rx_valid_i),
      .lphy_rx_data_i    (lphy_rx_data_i),
      .lphy_rx_sop_i     (lphy_rx_sop_i),
      .lphy_rx_sop_pos_i (lphy_rx_sop_pos_i),
      .lphy_rx_sop_dllp_i(lphy_rx_sop_dllp_i),
      .lphy_rx_eop_i     (lphy_rx_eop_i),
      .lphy_rx_eop_pos_i (lphy_rx_eop_pos_i),
      .lphy_rx_eop_err_i (lphy_rx_eop_err_i),
      .loc_o             (loc),
      .vc1_rx_o          (vc1_rx_o)
  );

  // ===========================================================================
  // CRC 1 and CRC 2
  // ===========================================================================

  frp_dl_rx_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(ctm_i.clear),
      .loc_i  (loc),
      .crc_o  (crc)
  );

  // ===========================================================================
  // Sequence check
  // ===========================================================================

  frp_dl_rx_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (ctm_i.clear),
      .ctm_active_i     (ctm_i.active),
      .ack_latency_i    (cfg_i.ack_latency),
      .vc1_en_i         (cfg_i.vc.vc1_en),
      .dl_state_i       (dl_state_i),
      .crc_i            (crc),
      .seq_o            (seq),
      .rx_fc_o          (rx_fc_o),
      .rx_fc_slots_o    (rx_fc_slots_o),
      .rx_acknak_o      (rx_acknak_o),
      .rx_acknak_slots_o(rx_acknak_slots_o),
      .rx_tlp_seen_o    (rx_tlp_seen_o),
      .acknak_req_o     (acknak_req_o),
      .acknak_sent_i    (acknak_sent_i),
      .vc_discard_o     (vc_discard_o),
      .err_o            (err_o)
  );

  // ===========================================================================
  // Output alignment
  // ===========================================================================

  frp_dl_rx_align u_align (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (ctm_i.clear),
      .seq_i   (seq),
      .rx_tlp_o(rx_tlp_o)
  );

  `FRP_ASSERT_KNOWN(a_rx_tlp_valid_known, rx_tlp_o.valid)

`ifdef FRP_ASSERT_ON
  // An owed Nak stays until it is sent, and every owed Ack or Nak is dropped
  // with the receive state when DL_Active ends or containment starts
  logic rx_flush;

  assign rx_flush = ctm_i.clear || ctm_i.active || (dl_state_i != DL_ACTIVE);

  `FRP_ASSERT(a_acknak_req_stable_nak, acknak_req_o.valid && acknak_req_o.nak && !acknak_sent_i && !rx_flush
                                       |=> acknak_req_o.valid && acknak_req_o.nak)
  `FRP_ASSERT(a_acknak_req_dropped_on_flush, rx_flush |=> !acknak_req_o.valid)
`endif

  // Cover points
  `FRP_COVER(cov_rx_four_starts, lphy_rx_valid_i && (lphy_rx_sop_i == '1))
  `FRP_COVER(cov_rx_four_tlp_errors, err_o[ERR_BAD_TLP] == ERR_CNT_W'(SLOTS))
  `FRP_COVER(cov_rx_four_dllp_errors, err_o[ERR_BAD_DLLP] == ERR_CNT_W'(SLOTS))
  `FRP_COVER(cov_rx_vc_discard, vc_discard_o != '0)
  `FRP_COVER(cov_rx_four_vc_discards, vc_discard_o == ERR_CNT_W'(SLOTS))

endmodule
