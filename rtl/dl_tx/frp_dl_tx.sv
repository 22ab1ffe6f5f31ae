// =============================================================================
// frp_dl_tx.sv : transmit data link layer
// =============================================================================

`include "frp_assert.svh"

module frp_dl_tx
  import frp_pkg::*;
  import frp_dl_tx_pkg::*;
#(
    parameter int unsigned ADV_PH  = frp_pkg::ADV_PH,
    parameter int unsigned ADV_PD  = frp_pkg::ADV_PD,
    parameter int unsigned ADV_NPH = frp_pkg::ADV_NPH,
    parameter int unsigned ADV_NPD = frp_pkg::ADV_NPD,
    // VC1 advertisement, named as in the package like the VC0 one
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned ADV1_PH  = frp_pkg::ADV1_PH,
    parameter int unsigned ADV1_PD  = frp_pkg::ADV1_PD,
    parameter int unsigned ADV1_NPH = frp_pkg::ADV1_NPH,
    parameter int unsigned ADV1_NPD = frp_pkg::ADV1_NPD
    /* verilator lint_on VARHIDDEN */
) (
    input logic      clk_i,
    input logic      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // No setting of the register block applies to this unit
    input frp_cfg_t  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ctm_t      ctm_i,
    input dl_state_e dl_state_i,
    input logic      dl_up_fall_i,

    input  logic         tx_tlp_valid_i,
    output logic         tx_tlp_ready_o,
    input  tx_tlp_beat_t tx_tlp_i,
    input  vc_e          tx_tlp_vc_i,

    output logic         store_valid_o,
    input  logic         store_ready_i,
    output tx_tlp_beat_t store_beat_o,

    input  logic             replay_valid_i,
    output logic             replay_ready_o,
    input  tx_tlp_beat_t     replay_beat_i,
    input  logic             replay_active_i,
    input  logic [SEQ_W-1:0] ackd_seq_i,

    input  dl_acknak_t                         acknak_req_i,
    output logic                               acknak_sent_o,
    input  logic                               initfc_req_i,
    input  logic                               initfc_phase2_i,
    input  vc_e                                initfc_vc_i,
    output logic                               initfc_sent_o,
    input  logic       [VCS-1:0][FC_TYPES-1:0] updfc_req_i,
    input  fc_credit_t [VCS-1:0][FC_TYPES-1:0] updfc_credit_i,
    output logic       [VCS-1:0][FC_TYPES-1:0] updfc_sent_o,
    output logic                               vc1_idle_o,

    output logic                         lphy_tx_valid_o,
    input  logic                         lphy_tx_ready_i,
    output logic [BEAT_W-1:0]            lphy_tx_data_o,
    output logic [ SLOTS-1:0]            lphy_tx_sop_o,
    output logic [ SLOTS-1:0][POS_W-1:0] lphy_tx_sop_pos_o,
    output logic [ SLOTS-1:0]            lphy_tx_sop_dllp_o,
    output logic [ SLOTS-1:0]            lphy_tx_eop_o,
    output logic [ SLOTS-1:0][POS_W-1:0] lphy_tx_eop_pos_o
);

  logic                      start_en;
  logic                      tlp_start;
  logic         [ SEQ_W-1:0] tlp_seq;
  logic                      new_valid;
  logic                      new_take;
  tx_tlp_beat_t              new_beat;
  logic                      dllp_valid;
  logic                      dllp_take;
  logic         [2*DW_W-1:0] dllp;
  logic                      replayed_valid;
  logic         [ SEQ_W-1:0] replayed_seq;
  logic                      beat_valid;
  logic                      beat_ready;
  logic                      beat_idle;
  lphy_beat_t                beat;
  lphy_beat_t                lphy_beat;

  // TLPs start only in DL_Active and outside containment
  assign start_en = (dl_state_i == DL_ACTIVE) && !ctm_i.active;

  // Everything not yet sent is dropped in the last cycle before DL_Up falls.
  // A TLP cut off here stays in the replay buffer until containment clears it.
  logic flush;

  assign flush = ctm_i.clear || dl_up_fall_i;

  // First beat of each replayed TLP as the packer takes it
  assign replayed_valid = replay_valid_i && replay_ready_o && replay_beat_i.sop;
  assign replayed_seq = frp_seq_of_dw(replay_beat_i.data[DW_W-1:0]);

  // ===========================================================================
  // Sequence number and LCRC
  // ===========================================================================

  frp_dl_tx_lcrc u_lcrc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (ctm_i.clear),
      .hold_i          (ctm_i.active),
      .start_en_i      (start_en),
      .tx_tlp_valid_i  (tx_tlp_valid_i),
      .tx_tlp_ready_o  (tx_tlp_ready_o),
      .tx_tlp_i        (tx_tlp_i),
      .tx_tlp_start_o  (tlp_start),
      .tx_tlp_seq_o    (tlp_seq),
      .store_valid_o   (store_valid_o),
      .store_ready_i   (store_ready_i),
      .store_beat_o    (store_beat_o),
      .new_valid_o     (new_valid),
      .new_take_i      (new_take),
      .new_beat_o      (new_beat),
      .replayed_valid_i(replayed_valid),
      .replayed_seq_i  (replayed_seq)
  );

  // ===========================================================================
  // DLLPs
  // ===========================================================================

  frp_dl_tx_dllp #(
      .ADV_PH (ADV_PH),
      .ADV_PD (ADV_PD),
      .ADV_NPH(ADV_NPH),
      .ADV_NPD(ADV_NPD),
      .ADV1_PH (ADV1_PH),
      .ADV1_PD (ADV1_PD),
      .ADV1_NPH(ADV1_NPH),
      .ADV1_NPD(ADV1_NPD)
  ) u_dllp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (flush),
      .dl_state_i     (dl_state_i),
      .acknak_req_i   (acknak_req_i),
      .acknak_sent_o  (acknak_sent_o),
      .initfc_req_i   (initfc_req_i),
      .initfc_phase2_i(initfc_phase2_i),
      .initfc_vc_i    (initfc_vc_i),
      .initfc_sent_o  (initfc_sent_o),
      .updfc_req_i    (updfc_req_i),
      .updfc_credit_i (updfc_credit_i),
      .updfc_sent_o   (updfc_sent_o),
      .dllp_valid_o   (dllp_valid),
      .dllp_o         (dllp),
      .dllp_take_i    (dllp_take)
  );

  // ===========================================================================
  // VC1 TLPs not yet acknowledged
  // ===========================================================================

  // Sequence numbers are given in order, so the last VC1 TLP is covered once
  // ACKD_SEQ reaches it. At most 1,024 TLPs are unacknowledged, far inside
  // half the sequence space, so the sign of the distance decides.
  logic             vc1_unacked_q;
  logic [SEQ_W-1:0] vc1_last_seq_q;
  logic [SEQ_W-1:0] vc1_ack_dist;
  logic             vc1_covered;

  assign vc1_ack_dist = ackd_seq_i - vc1_last_seq_q;
  assign vc1_covered  = !vc1_ack_dist[SEQ_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_unacked_q  <= 1'b0;
      vc1_last_seq_q <= '0;
    end else if (flush) begin
      vc1_unacked_q  <= 1'b0;
      vc1_last_seq_q <= '0;
    end else if (tlp_start && (tx_tlp_vc_i == VC1)) begin
      vc1_unacked_q  <= 1'b1;
      vc1_last_seq_q <= tlp_seq;
    end else if (vc1_covered) begin
      vc1_unacked_q <= 1'b0;
    end
  end

  assign vc1_idle_o = !vc1_unacked_q;

  // ===========================================================================
  // Packer
  // ===========================================================================

  frp_dl_tx_pack u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (flush),
      .start_en_i     (start_en),
      .tlp_en_i       (!ctm_i.active),
      .dllp_valid_i   (dllp_valid),
      .dllp_i         (dllp),
      .dllp_take_o    (dllp_take),
      .replay_valid_i (replay_valid_i),
      .replay_ready_o (replay_ready_o),
      .replay_beat_i  (replay_beat_i),
      .replay_active_i(replay_active_i),
      .new_valid_i    (new_valid),
      .new_take_o     (new_take),
      .new_beat_i     (new_beat),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_idle_i    (beat_idle),
      .beat_o         (beat)
  );

  // ===========================================================================
  // Beat queue and LPHY output
  // ===========================================================================

  frp_dl_tx_outq u_outq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (flush),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_idle_o    (beat_idle),
      .beat_i         (beat),
      .lphy_tx_valid_o(lphy_tx_valid_o),
      .lphy_tx_ready_i(lphy_tx_ready_i),
      .lphy_beat_o    (lphy_beat)
  );

  assign lphy_tx_data_o     = lphy_beat.data;
  assign lphy_tx_sop_o      = lphy_beat.marks.sop;
  assign lphy_tx_sop_pos_o  = lphy_beat.marks.sop_pos;
  assign lphy_tx_sop_dllp_o = lphy_beat.marks.sop_dllp;
  assign lphy_tx_eop_o      = lphy_beat.marks.eop;
  assign lphy_tx_eop_pos_o  = lphy_beat.marks.eop_pos;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_replay_hold, replay_valid_i, replay_ready_o, replay_beat_i, clk_i,
                        rst_ni && !ctm_i.active && !ctm_i.clear && (dl_state_i == DL_ACTIVE))
  `FRP_ASSERT(a_tlp_only_active,
              (tx_tlp_valid_i && tx_tlp_ready_o && tx_tlp_i.sop) |-> (dl_state_i == DL_ACTIVE))
  `FRP_ASSERT_KNOWN(a_ready_known, {tx_tlp_ready_o, replay_ready_o})

  // A beat the LPHY has not taken is dropped only when DL_Up falls or by the
  // containment clear
  `FRP_ASSERT_HANDSHAKE(a_lphy_hold, lphy_tx_valid_o, lphy_tx_ready_i, {
                        lphy_tx_data_o, lphy_tx_sop_o, lphy_tx_sop_pos_o, lphy_tx_sop_dllp_o,
                        lphy_tx_eop_o, lphy_tx_eop_pos_o}, clk_i, rst_ni && !flush)

  // ===========================================================================
  // TLPs on the LPHY
  // ===========================================================================

  // Follows the packets the LPHY has taken, so that a TLP continued from an
  // earlier beat counts as well as one that starts. The LPHY sees a TLP cut
  // off when DL_Up falls, so the record is kept until the containment clear.
  localparam int unsigned MARK_W = $clog2(SLOTS + 1);

  logic              tx_taken;
  logic [MARK_W-1:0] tx_sops;
  logic [MARK_W-1:0] tx_eops;
  logic              tx_last_dllp;
  logic              tx_open_q;
  logic              tx_open_tlp_q;
  logic              tx_open_next;
  logic              tx_has_tlp;

  assign tx_taken = lphy_tx_valid_o && lphy_tx_ready_i;

  always_comb begin
    tx_sops      = '0;
    tx_eops      = '0;
    tx_last_dllp = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      tx_sops = tx_sops + MARK_W'(lphy_tx_sop_o[slot]);
      tx_eops = tx_eops + MARK_W'(lphy_tx_eop_o[slot]);
      if (lphy_tx_sop_o[slot]) begin
        tx_last_dllp = lphy_tx_sop_dllp_o[slot];
      end
    end
  end

  assign tx_open_next = (tx_sops + MARK_W'(tx_open_q)) != tx_eops;
  assign tx_has_tlp   = (tx_open_q && tx_open_tlp_q) || |(lphy_tx_sop_o & ~lphy_tx_sop_dllp_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_open_q     <= 1'b0;
      tx_open_tlp_q <= 1'b0;
    end else if (ctm_i.clear) begin
      tx_open_q     <= 1'b0;
      tx_open_tlp_q <= 1'b0;
    end else if (tx_taken) begin
      tx_open_q     <= tx_open_next;
      tx_open_tlp_q <= tx_open_next && ((tx_sops != '0) ? !tx_last_dllp : tx_open_tlp_q);
    end
  end

  // No TLP, new or replayed, whole or in part, reaches the LPHY without DL_Up
  `FRP_ASSERT(a_no_tlp_without_dl_up, (tx_taken && tx_has_tlp) |-> (dl_state_i == DL_ACTIVE))

  `FRP_COVER(cov_tx_four_starts, tx_taken && (&lphy_tx_sop_o))
  `FRP_COVER(cov_vc1_tlp_start, tlp_start && (tx_tlp_vc_i == VC1))
  `FRP_COVER(cov_vc1_acked, vc1_unacked_q && vc1_covered && !tlp_start)
  `FRP_ASSERT(a_vc1_busy_after_start, tlp_start && (tx_tlp_vc_i == VC1) && !flush |=> !vc1_idle_o)
  `FRP_ASSERT_KNOWN(a_vc1_idle_known, vc1_idle_o)
  `FRP_ASSERT_KNOWN(a_lphy_valid_known, lphy_tx_valid_o)
  `FRP_ASSERT_KNOWN(
      a_lphy_marks_known,
      lphy_tx_valid_o ? {lphy_tx_sop_o, lphy_tx_sop_pos_o, lphy_tx_eop_o, lphy_tx_eop_pos_o} : '0)

endmodule
