// =============================================================================
// frp_tlp_check_ecrc.sv : two-stage ECRC check over the receive beat
// =============================================================================

`include "frp_assert.svh"

module frp_tlp_check_ecrc
  import frp_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           valid_i,
    input  logic [  BEAT_W-1:0]            data_i,
    input  logic [RX_SLOTS-1:0]            sop_i,
    input  logic [RX_SLOTS-1:0][POS_W-1:0] sop_pos_i,
    input  logic [RX_SLOTS-1:0]            end_i,
    input  logic [RX_SLOTS-1:0][POS_W-1:0] end_lo_i,
    input  logic [RX_SLOTS-1:0][POS_W-1:0] end_pos_i,
    input  logic [RX_SLOTS-1:0]            end_carry_i,
    input  logic                           open_i,
    input  logic [   POS_W-1:0]            open_lo_i,
    input  logic                           open_carry_i,
    output logic [RX_SLOTS-1:0]            ok_o
);

  localparam int unsigned CRC_W = 32;

  // Residue of a good TLP with its ECRC, taken after the last DW
  localparam logic [CRC_W-1:0] RESIDUE = 32'hDEBB20E3;

  // Type[0] and EP, both counted as 1 in the ECRC, in datapath bit order
  localparam logic [DW_W-1:0] VARIANT = 32'h0040_0001;

  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_matrix_t;

  // ===========================================================================
  // Constant CRC arithmetic
  // ===========================================================================

  // CRC register advanced over dws zero DWs
  function automatic logic [CRC_W-1:0] crc_advance(input logic [CRC_W-1:0] state,
                                                   input int unsigned dws);
    logic [CRC_W-1:0] value;
    value = state;
    for (int unsigned bit_step = 0; bit_step < dws * DW_W; bit_step++) begin
      value = value[0] ? ((value >> 1) ^ LCRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  // Column j holds the image of state bit j after dws zero DWs
  function automatic crc_matrix_t crc_matrix(input int unsigned dws);
    crc_matrix_t matrix;
    for (int unsigned col = 0; col < CRC_W; col++) begin
      matrix[col] = crc_advance(CRC_W'(1) << col, dws);
    end
    return matrix;
  endfunction

  function automatic logic [CRC_W-1:0] crc_apply(input crc_matrix_t matrix,
                                                 input logic [CRC_W-1:0] vector);
    logic [CRC_W-1:0] result;
    result = '0;
    for (int unsigned col = 0; col < CRC_W; col++) begin
      result ^= matrix[col] & {CRC_W{vector[col]}};
    end
    return result;
  endfunction

  localparam crc_matrix_t BEAT_MATRIX = crc_matrix(BEAT_DWS);

  // ===========================================================================
  // Stage 1: every DW moved to the end of the beat
  // ===========================================================================

  // A TLP's first DW is complemented, which stands for the all-ones seed.
  logic [BEAT_DWS-1:0]            start_dw;
  logic [BEAT_DWS-1:0][CRC_W-1:0] term_d;
  logic [BEAT_DWS-1:0][CRC_W-1:0] term_q;

  always_comb begin
    start_dw = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      if (sop_i[slot]) begin
        start_dw[sop_pos_i[slot]] = 1'b1;
      end
    end
  end

  for (genvar dw = 0; dw < BEAT_DWS; dw++) begin : g_term
    localparam crc_matrix_t DW_MATRIX = crc_matrix(BEAT_DWS - dw);
    logic [DW_W-1:0] word;
    assign word       = data_i[dw*DW_W+:DW_W];
    assign term_d[dw] = crc_apply(DW_MATRIX, start_dw[dw] ? ~(word | VARIANT) : word);
  end

  // Segment masks
  logic [RX_SLOTS-1:0][BEAT_DWS-1:0] end_mask_d;
  logic [RX_SLOTS-1:0][BEAT_DWS-1:0] end_mask_q;
  logic [BEAT_DWS-1:0]               open_mask_d;
  logic [BEAT_DWS-1:0]               open_mask_q;
  logic                              valid_q;
  logic [RX_SLOTS-1:0]               end_q;
  logic [RX_SLOTS-1:0]               end_carry_q;
  logic [RX_SLOTS-1:0][   CRC_W-1:0] residue_q;
  logic                              open_q;
  logic                              open_carry_q;

  // A segment ending at DW e holds T^(31-e) times the TLP's state, so the
  // residue is moved the same way instead of moving the sum back. It is
  // looked up in stage 1 to keep the table off the stage 2 compare.
  function automatic logic [BEAT_DWS-1:0][CRC_W-1:0] residue_table();
    logic [BEAT_DWS-1:0][CRC_W-1:0] table_value;
    for (int unsigned pos = 0; pos < BEAT_DWS; pos++) begin
      table_value[pos] = crc_advance(RESIDUE, BEAT_DWS - 1 - pos);
    end
    return table_value;
  endfunction

  localparam logic [BEAT_DWS-1:0][CRC_W-1:0] RESIDUE_AT = residue_table();

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      for (int unsigned dw = 0; dw < BEAT_DWS; dw++) begin
        end_mask_d[slot][dw] = (POS_W'(dw) >= end_lo_i[slot]) && (POS_W'(dw) <= end_pos_i[slot]);
      end
    end
    for (int unsigned dw = 0; dw < BEAT_DWS; dw++) begin
      open_mask_d[dw] = (POS_W'(dw) >= open_lo_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    term_q       <= term_d;
    end_mask_q   <= end_mask_d;
    open_mask_q  <= open_mask_d;
    end_q        <= end_i;
    end_carry_q  <= end_carry_i;
    open_q       <= open_i;
    open_carry_q <= open_carry_i;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      residue_q[slot] <= RESIDUE_AT[end_pos_i[slot]];
    end
  end

  // ===========================================================================
  // Stage 2: segment sums against the shifted residue
  // ===========================================================================

  logic [   CRC_W-1:0]            state_q;
  logic [   CRC_W-1:0]            state_d;
  logic [   CRC_W-1:0]            carried;
  logic [RX_SLOTS-1:0][CRC_W-1:0] end_sum;
  logic [   CRC_W-1:0]            open_sum;

  assign carried = crc_apply(BEAT_MATRIX, state_q);

  always_comb begin
    open_sum = open_carry_q ? carried : '0;
    for (int unsigned dw = 0; dw < BEAT_DWS; dw++) begin
      open_sum ^= term_q[dw] & {CRC_W{open_mask_q[dw]}};
    end
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      end_sum[slot] = end_carry_q[slot] ? carried : '0;
      for (int unsigned dw = 0; dw < BEAT_DWS; dw++) begin
        end_sum[slot] ^= term_q[dw] & {CRC_W{end_mask_q[slot][dw]}};
      end
      ok_o[slot] = (end_sum[slot] == residue_q[slot]);
    end
  end

  assign state_d = open_q ? open_sum : '0;

  // Running state of the TLP open at the beat boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (clear_i) begin
      state_q <= '0;
    end else if (valid_q) begin
      state_q <= state_d;
    end
  end

  `FRP_ASSERT(a_ecrc_one_carry, valid_q |-> $onehot0(end_q & end_carry_q))

endmodule
