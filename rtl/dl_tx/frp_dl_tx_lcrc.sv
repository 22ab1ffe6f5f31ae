// =============================================================================
// frp_dl_tx_lcrc.sv : sequence number, framing and LCRC pipeline
// =============================================================================

`include "frp_assert.svh"

module frp_dl_tx_lcrc
  import frp_pkg::*;
  import frp_dl_tx_crc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic hold_i,
    input logic start_en_i,

    input  logic             tx_tlp_valid_i,
    output logic             tx_tlp_ready_o,
    input  tx_tlp_beat_t     tx_tlp_i,
    output logic             tx_tlp_start_o,
    output logic [SEQ_W-1:0] tx_tlp_seq_o,

    output logic         store_valid_o,
    input  logic         store_ready_i,
    output tx_tlp_beat_t store_beat_o,

    output logic         new_valid_o,
    input  logic         new_take_i,
    output tx_tlp_beat_t new_beat_o,

    input logic             replayed_valid_i,
    input logic [SEQ_W-1:0] replayed_seq_i
);

  // ===========================================================================
  // CRC constants
  // ===========================================================================

  localparam int unsigned CRC_W = 32;
  localparam int unsigned CNT_W = POS_W + 1;
  localparam int unsigned SEQ_BITS = 16;

  function automatic logic [CRC_W-1:0] mat_apply(input logic [CRC_W-1:0][CRC_W-1:0] mat,
                                                 input logic [CRC_W-1:0] vec);
    logic [CRC_W-1:0] result;
    for (int row = 0; row < CRC_W; row++) begin
      result[row] = ^(mat[row] & vec);
    end
    return result;
  endfunction

  // ===========================================================================
  // Framing
  // ===========================================================================

  logic                          s1_valid_q;
  logic                          s1_free;
  logic                          s1_adv;
  logic                          s2_valid_q;
  logic                          s2_stored_q;
  logic                          s2_sent_q;
  logic                          s2_free;

  logic [   SEQ_W-1:0]           seq_q;
  logic                          in_tlp_q;
  logic                          extra_q;
  logic                          extra_carry_q;
  logic [    DW_W-1:0]           carry_q;

  logic                          in_fire;
  logic                          in_useful;
  logic                          extra_fire;
  logic                          load_s1;
  logic                          long_tail;

  logic [BEAT_DWS-1:0][DW_W-1:0] frame_data;
  logic                          frame_sop;
  logic                          frame_last;
  logic [   CNT_W-1:0]           frame_count;
  logic [BEAT_DWS-1:0]           frame_keep;
  logic [  BEAT_W-1:0]           frame_masked;
  logic [   CRC_W-1:0]           frame_x;
  logic [   CRC_W-1:0]           frame_init;

  assign long_tail      = tx_tlp_i.eop && (tx_tlp_i.eop_pos >= POS_W'(BEAT_DWS - 2));
  // The start gate looks at sop only under valid, so an idle payload held
  // unknown in the queue's RAM never makes ready unknown
  assign tx_tlp_ready_o = s1_free && !extra_q && !hold_i
                        && (!(tx_tlp_valid_i && tx_tlp_i.sop) || start_en_i);
  assign in_fire        = tx_tlp_valid_i && tx_tlp_ready_o;
  assign in_useful      = in_fire && (tx_tlp_i.sop || in_tlp_q);
  assign extra_fire     = extra_q && s1_free && !hold_i;
  assign load_s1        = in_useful || extra_fire;
  assign tx_tlp_start_o = in_useful && tx_tlp_i.sop;
  assign tx_tlp_seq_o   = seq_q;

  // Beat with the sequence DW in front
  always_comb begin
    frame_data[0] = carry_q;
    for (int dw = 1; dw < BEAT_DWS; dw++) begin
      frame_data[dw] = tx_tlp_i.data[(dw-1)*DW_W+:DW_W];
    end
    frame_sop   = 1'b0;
    frame_last  = 1'b1;
    frame_count = extra_carry_q ? CNT_W'(1) : CNT_W'(0);
    if (!extra_q) begin
      if (tx_tlp_i.sop) begin
        frame_data[0] = frp_seq_dw(seq_q);
      end
      frame_sop   = tx_tlp_i.sop;
      frame_last  = tx_tlp_i.eop && !long_tail;
      frame_count = frame_last ? CNT_W'(tx_tlp_i.eop_pos) + CNT_W'(2) : CNT_W'(BEAT_DWS);
    end
  end

  // DWs that enter the LCRC
  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      frame_keep[dw] = (CNT_W'(dw) < frame_count) && !(dw == 0 && frame_sop);
      frame_masked[dw*DW_W+:DW_W] = frame_keep[dw] ? frame_data[dw] : '0;
    end
    for (int row = 0; row < CRC_W; row++) begin
      frame_x[row] = ^(frame_masked & LCRC_BEAT_MASKS[row]);
    end
    frame_init = LCRC_SEQ_BASE;
    for (int bit_idx = 0; bit_idx < SEQ_BITS; bit_idx++) begin
      if (frp_seq_dw(seq_q) [bit_idx]) begin
        frame_init = frame_init ^ LCRC_SEQ_COLS[bit_idx];
      end
    end
  end

  // Sequence number, carry and extra beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q         <= '0;
      in_tlp_q      <= 1'b0;
      extra_q       <= 1'b0;
      extra_carry_q <= 1'b0;
    end else if (clear_i) begin
      seq_q         <= '0;
      in_tlp_q      <= 1'b0;
      extra_q       <= 1'b0;
      extra_carry_q <= 1'b0;
    end else begin
      if (in_useful) begin
        if (tx_tlp_i.sop) begin
          seq_q <= seq_q + 1'b1;
        end
        in_tlp_q      <= !tx_tlp_i.eop;
        extra_q       <= long_tail;
        extra_carry_q <= long_tail && (tx_tlp_i.eop_pos == POS_W'(BEAT_DWS - 1));
      end else if (extra_fire) begin
        extra_q       <= 1'b0;
        extra_carry_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_useful) begin
      carry_q <= tx_tlp_i.data[BEAT_W-DW_W+:DW_W];
    end
  end

  // ===========================================================================
  // LCRC 1
  // ===========================================================================

  logic [BEAT_DWS-1:0][DW_W-1:0] s1_data_q;
  logic                          s1_sop_q;
  logic                          s1_last_q;
  logic [   CNT_W-1:0]           s1_count_q;
  logic [   CRC_W-1:0]           s1_x_q;
  logic [   CRC_W-1:0]           s1_init_q;

  assign s1_adv  = s1_valid_q && s2_free;
  assign s1_free = !s1_valid_q || s1_adv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_sop_q   <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_count_q <= '0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
      s1_sop_q   <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_count_q <= '0;
    end else if (s1_free) begin
      s1_valid_q <= load_s1;
      if (load_s1) begin
        s1_sop_q   <= frame_sop;
        s1_last_q  <= frame_last;
        s1_count_q <= frame_count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_free && load_s1) begin
      s1_data_q <= frame_data;
      s1_x_q    <= frame_x;
      s1_init_q <= frame_init;
    end
  end

  // ===========================================================================
  // LCRC 2
  // ===========================================================================

  // The beat's DW count selects the pair of matrices. Each product is
  // built in parallel and the count only drives the final select.
  localparam int unsigned COUNTS = LCRC_COUNTS;

  logic [   CRC_W-1:0]            crc_q;
  logic [   CRC_W-1:0]            crc_in;
  logic [  COUNTS-1:0][CRC_W-1:0] data_terms;
  logic [  COUNTS-1:0][CRC_W-1:0] state_terms;
  logic [   CRC_W-1:0]            crc_next;
  logic [BEAT_DWS-1:0][ DW_W-1:0] s2_data_d;

  logic [BEAT_DWS-1:0][ DW_W-1:0] s2_data_q;
  logic                           s2_sop_q;
  logic                           s2_last_q;
  logic [   POS_W-1:0]            s2_pos_q;

  assign crc_in = s1_sop_q ? s1_init_q : crc_q;

  always_comb begin
    for (int count = 0; count < COUNTS; count++) begin
      data_terms[count]  = mat_apply(LCRC_DATA_MATS[count], s1_x_q);
      state_terms[count] = mat_apply(LCRC_STATE_MATS[count], crc_in);
    end
    crc_next = '0;
    for (int count = 0; count < COUNTS; count++) begin
      if (s1_count_q == CNT_W'(count)) begin
        crc_next = data_terms[count] ^ state_terms[count];
      end
    end
  end

  // LCRC into its slot
  always_comb begin
    s2_data_d = s1_data_q;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      if (s1_last_q && (s1_count_q == CNT_W'(dw))) begin
        s2_data_d[dw] = ~crc_next;
      end
    end
  end

  // A replay that reaches the TLP waiting here has sent it, so its new copy
  // is dropped. Only a one-beat TLP can be stored whole while it waits.
  logic [SEQ_W-1:0] s2_seq;
  logic             replayed_here;

  assign s2_seq = frp_seq_of_dw(s2_data_q[0]);
  assign replayed_here = replayed_valid_i && s2_valid_q && s2_sop_q && !s2_sent_q
                      && (replayed_seq_i == s2_seq);
  assign s2_free = !s2_valid_q || new_take_i || s2_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_stored_q <= 1'b0;
      s2_sent_q   <= 1'b0;
      s2_sop_q    <= 1'b0;
      s2_last_q   <= 1'b0;
      s2_pos_q    <= '0;
    end else if (clear_i) begin
      s2_valid_q  <= 1'b0;
      s2_stored_q <= 1'b0;
      s2_sent_q   <= 1'b0;
      s2_sop_q    <= 1'b0;
      s2_last_q   <= 1'b0;
      s2_pos_q    <= '0;
    end else if (s2_free) begin
      s2_valid_q  <= s1_valid_q;
      s2_stored_q <= 1'b0;
      s2_sent_q   <= 1'b0;
      if (s1_valid_q) begin
        s2_sop_q  <= s1_sop_q;
        s2_last_q <= s1_last_q;
        s2_pos_q  <= s1_last_q ? POS_W'(s1_count_q) : POS_W'(BEAT_DWS - 1);
      end
    end else begin
      if (store_valid_o && store_ready_i) begin
        s2_stored_q <= 1'b1;
      end
      if (replayed_here) begin
        s2_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv) begin
      s2_data_q <= s2_data_d;
      crc_q     <= crc_next;
    end
  end

  // ===========================================================================
  // Store and packer hand-off
  // ===========================================================================

  // A beat reaches the packer only once the replay buffer has it, or in the
  // cycle it is stored.
  assign store_valid_o        = s2_valid_q && !s2_stored_q;
  assign store_beat_o.data    = s2_data_q;
  assign store_beat_o.sop     = s2_sop_q;
  assign store_beat_o.eop     = s2_last_q;
  assign store_beat_o.eop_pos = s2_pos_q;

  assign new_valid_o          = s2_valid_q && !s2_sent_q && (s2_stored_q || store_ready_i);
  assign new_beat_o           = store_beat_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_store_hold, store_valid_o, store_ready_i, store_beat_o, clk_i,
                        rst_ni && !clear_i)
  `FRP_ASSERT(a_take_valid, new_take_i |-> new_valid_o)
  `FRP_ASSERT(a_replayed_was_stored, replayed_here |-> (s2_stored_q && s2_last_q))
  `FRP_ASSERT(a_replayed_not_taken, replayed_here |-> !new_take_i)
  `FRP_ASSERT(a_no_stray_beat, in_fire |-> (tx_tlp_i.sop || in_tlp_q))
  `FRP_ASSERT(a_one_tlp_per_beat, (in_fire && tx_tlp_i.sop) |-> !in_tlp_q)
  `FRP_ASSERT_KNOWN(a_store_valid_known, store_valid_o)
  `FRP_ASSERT_KNOWN(a_ready_known, tx_tlp_ready_o)
  `FRP_ASSERT_KNOWN(a_store_ctrl_known,
                    store_valid_o ? {store_beat_o.sop, store_beat_o.eop, store_beat_o.eop_pos} : '0)

endmodule
