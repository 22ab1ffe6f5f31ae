// =============================================================================
// frp_dl_rx_crc.sv : two-stage LCRC and DLLP CRC check
// =============================================================================

`include "frp_assert.svh"

module frp_dl_rx_crc
  import frp_pkg::*;
  import frp_dl_rx_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  loc_beat_t  loc_i,
    output crc2_beat_t crc_o
);

  // Every DW is carried to the end of its beat, so one packet's terms add up
  // with XOR wherever it starts. A good TLP then equals a constant chosen by
  // the position of its LCRC DW, and a nullified one (LCRC inverted) is zero.
  localparam logic [BEAT_DWS-1:0][DW_W-1:0] RESIDUE = lcrc_residues();
  localparam crc_mat_t BEAT_ROWS = lcrc_rows(BEAT_W);
  localparam logic [CRC16_W-1:0][DW_W-1:0] CRC16_ROWS = crc16_rows();
  localparam logic [CRC16_W-1:0] CRC16_BASE = crc16_dw('0);

  // ===========================================================================
  // CRC 1: per DW terms and group sums
  // ===========================================================================

  dw_t        [BEAT_DWS-1:0] dws;
  dw_t        [BEAT_DWS-1:0] term;
  crc1_beat_t                crc1_d;

  assign dws = loc_i.marks.data;

  for (genvar i = 0; i < BEAT_DWS; i++) begin : g_term
    localparam crc_mat_t DATA_ROWS = lcrc_data_rows(i);
    localparam crc_mat_t SEQ_ROWS = lcrc_seq_rows(i);

    dw_t seq_in;
    dw_t data_term;
    dw_t seq_term;

    // The LCRC starts on the two sequence bytes, so a sequence DW enters
    // the register as a half DW with the seed folded in.
    assign seq_in    = LCRC_SEED ^ {16'h0000, dws[i][SEQ_BITS-1:0]};
    assign data_term = mat_apply(DATA_ROWS, dws[i]);
    assign seq_term  = mat_apply(SEQ_ROWS, seq_in);
    assign term[i]   = loc_i.seq_dw[i] ? seq_term : data_term;
  end

  always_comb begin
    crc1_d       = '0;
    crc1_d.marks = loc_i.marks;

    for (int p = 0; p < PKTS; p++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int k = 0; k < GROUP_W; k++) begin
          if (loc_i.own[p][g*GROUP_W+k]) begin
            crc1_d.part[p][g] = crc1_d.part[p][g] ^ term[g*GROUP_W+k];
          end
        end
      end
    end

    for (int e = 0; e < SLOTS; e++) begin
      logic [CRC16_W-1:0] crc16;
      crc16 = CRC16_BASE;
      for (int r = 0; r < CRC16_W; r++) begin
        crc16[r] = crc16[r] ^ (^(CRC16_ROWS[r] & loc_i.marks.dllp_head[e]));
      end
      crc1_d.residue[e] = RESIDUE[loc_i.marks.end_pos[e]];
      crc1_d.dllp_ok[e] = ((crc16 ^ loc_i.marks.dllp_crc[e]) == '1);
    end
  end

  logic       crc1_valid_q;
  crc1_beat_t crc1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc1_valid_q <= 1'b0;
    end else begin
      crc1_valid_q <= loc_i.marks.valid && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    crc1_q <= crc1_d;
  end

  // ===========================================================================
  // CRC 2: carried state, sums and compare
  // ===========================================================================

  dw_t                   carry_q;
  dw_t                   carry_in;
  dw_t        [PKTS-1:0] sum;
  crc2_beat_t            crc2_d;

  assign carry_in = mat_apply(BEAT_ROWS, carry_q);

  always_comb begin
    for (int p = 0; p < PKTS; p++) begin
      sum[p] = crc1_q.part[p][0] ^ crc1_q.part[p][1] ^ crc1_q.part[p][2] ^ crc1_q.part[p][3];
    end
    if (crc1_q.marks.carried_end) begin
      sum[0] = sum[0] ^ carry_in;
    end
    if (crc1_q.marks.open_carried) begin
      sum[OPEN] = sum[OPEN] ^ carry_in;
    end

    crc2_d             = '0;
    crc2_d.marks       = crc1_q.marks;
    crc2_d.marks.valid = crc1_valid_q;
    crc2_d.dllp_ok     = crc1_q.dllp_ok;
    for (int e = 0; e < SLOTS; e++) begin
      crc2_d.lcrc_ok[e]  = (sum[e] == crc1_q.residue[e]);
      crc2_d.lcrc_inv[e] = (sum[e] == '0);
    end
  end

  // The carried register holds the open packet as seen from the end of the
  // last valid beat, which is its LCRC register after its last DW.
  always_ff @(posedge clk_i) begin
    if (crc1_valid_q) begin
      carry_q <= sum[OPEN];
    end
  end

  logic       crc2_valid_q;
  crc2_beat_t crc2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc2_valid_q <= 1'b0;
    end else begin
      crc2_valid_q <= crc1_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    crc2_q <= crc2_d;
  end

  always_comb begin
    crc_o             = crc2_q;
    crc_o.marks.valid = crc2_valid_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_carry_only_open,
              crc1_valid_q && crc1_q.marks.open_carried |-> !crc1_q.marks.carried_end)
  `FRP_ASSERT_KNOWN(a_valid_known, {crc1_valid_q, crc2_valid_q})

endmodule
