// =============================================================================
// frp_formal_pack_m44.sv : packer against its mutant m44
// =============================================================================

module frp_formal_pack_m44
  import frp_pkg::*;
  import frp_dl_tx_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic                      start_en_i,
    input logic                      tlp_en_i,
    input logic                      dllp_valid_i,
    input logic         [2*DW_W-1:0] dllp_i,
    input logic                      replay_valid_i,
    input tx_tlp_beat_t              replay_beat_i,
    input logic                      replay_active_i,
    input logic                      new_valid_i,
    input tx_tlp_beat_t              new_beat_i,
    input logic                      beat_ready_i,
    input logic                      beat_idle_i
);

  localparam int unsigned REGIONS = 4;
  localparam int unsigned REGION_W = $clog2(REGIONS);
  localparam int unsigned RING_DWS = REGIONS * BEAT_DWS;
  localparam int unsigned RING_W = $clog2(RING_DWS);
  localparam int unsigned FILL_W = RING_W + 1;

  // ===========================================================================
  // Original and mutant, same inputs
  // ===========================================================================

  logic       gold_dllp_take;
  logic       gold_replay_ready;
  logic       gold_new_take;
  logic       gold_beat_valid;
  lphy_beat_t gold_beat;
  logic       mutant_dllp_take;
  logic       mutant_replay_ready;
  logic       mutant_new_take;
  logic       mutant_beat_valid;
  lphy_beat_t mutant_beat;

  frp_dl_tx_pack u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_en_i     (start_en_i),
      .tlp_en_i       (tlp_en_i),
      .dllp_valid_i   (dllp_valid_i),
      .dllp_i         (dllp_i),
      .dllp_take_o    (gold_dllp_take),
      .replay_valid_i (replay_valid_i),
      .replay_ready_o (gold_replay_ready),
      .replay_beat_i  (replay_beat_i),
      .replay_active_i(replay_active_i),
      .new_valid_i    (new_valid_i),
      .new_take_o     (gold_new_take),
      .new_beat_i     (new_beat_i),
      .beat_valid_o   (gold_beat_valid),
      .beat_ready_i   (beat_ready_i),
      .beat_idle_i    (beat_idle_i),
      .beat_o         (gold_beat)
  );

  frp_dl_tx_pack_m44 u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_en_i     (start_en_i),
      .tlp_en_i       (tlp_en_i),
      .dllp_valid_i   (dllp_valid_i),
      .dllp_i         (dllp_i),
      .dllp_take_o    (mutant_dllp_take),
      .replay_valid_i (replay_valid_i),
      .replay_ready_o (mutant_replay_ready),
      .replay_beat_i  (replay_beat_i),
      .replay_active_i(replay_active_i),
      .new_valid_i    (new_valid_i),
      .new_take_o     (mutant_new_take),
      .new_beat_i     (new_beat_i),
      .beat_valid_o   (mutant_beat_valid),
      .beat_ready_i   (beat_ready_i),
      .beat_idle_i    (beat_idle_i),
      .beat_o         (mutant_beat)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The proof script ties every register of the mutant to the original's, so
  // both run from one state. The mutant then equals the original in every
  // reachable state when its outputs and next values equal the original's.

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Regions from the write region on that the fill does not reach
  logic [REGIONS-1:0] region_free;
  logic               free_empty;

  always_comb begin
    for (int region = 0; region < REGIONS; region++) begin
      logic [REGION_W-1:0] distance;
      distance = REGION_W'(region) - u_gold.rd_q;
      region_free[region] = (FILL_W'(distance) * FILL_W'(BEAT_DWS)) >= u_gold.fill_q;
    end
  end

  always_comb begin
    free_empty = 1'b1;
    for (int region = 0; region < REGIONS; region++) begin
      if (region_free[region]
          && ((u_gold.sop_count_q[region] != '0) || (u_gold.eop_count_q[region] != '0))) begin
        free_empty = 1'b0;
      end
    end
  end

  // Environment
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Proved: outputs
  always_comb begin
    p_dllp_take : assert (mutant_dllp_take == gold_dllp_take);
    p_replay_ready : assert (mutant_replay_ready == gold_replay_ready);
    p_new_take : assert (mutant_new_take == gold_new_take);
    p_beat_valid : assert (mutant_beat_valid == gold_beat_valid);
    p_beat : assert (mutant_beat == gold_beat);
  end

  // Proved: next values of every register. The read pointer and the open
  // flags have no next-value signal, so the terms that load them are compared.
  always_comb begin
    p_ring_next : assert (u_mutant.ring_d == u_gold.ring_d);
    p_pointer_next : assert ((u_mutant.wr_d == u_gold.wr_d) && (u_mutant.fill_d == u_gold.fill_d));
    p_start_next :
    assert ((u_mutant.sop_count_d == u_gold.sop_count_d)
                           && (u_mutant.sop_pos_d == u_gold.sop_pos_d)
                           && (u_mutant.sop_dllp_d == u_gold.sop_dllp_d));
    p_end_next :
    assert ((u_mutant.eop_count_d == u_gold.eop_count_d)
                         && (u_mutant.eop_pos_d == u_gold.eop_pos_d));
    p_read_next : assert (u_mutant.emit == u_gold.emit);
    p_open_next :
    assert ((u_mutant.do_tlp == u_gold.do_tlp)
                          && (u_mutant.frag_eop == u_gold.frag_eop)
                          && (u_mutant.use_replay == u_gold.use_replay));
  end

  // Lemmas that make the proof one-step inductive: the fill is the distance
  // from the read region to the write pointer, and a region that the fill
  // does not reach holds no start or end.
  always_comb begin
    l_fill_range : assert (u_gold.fill_q <= FILL_W'(RING_DWS));
    l_fill_distance :
    assert (RING_W'(u_gold.fill_q) == RING_W'(u_gold.wr_q - {u_gold.rd_q, POS_W'(0)}));
    l_free_empty : assert (free_empty);
  end

endmodule
