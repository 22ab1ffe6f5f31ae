// =============================================================================
// frp_rx_buf_ring.sv : DW-banked payload ring, granule-aligned reads
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_ring
  import frp_pkg::*;
#(
    parameter int unsigned ROWS   = 128,
    parameter int unsigned SEGS   = RX_SLOTS + 1,
    parameter int unsigned ROW_W  = $clog2(ROWS),
    parameter int unsigned DWA_W  = ROW_W + POS_W,
    parameter int unsigned GRAN_W = DWA_W - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Segment writes, each a run of beat DWs [lo, hi] stored from DW address dst
    input logic [BEAT_W-1:0]            wr_data_i,
    input logic [  SEGS-1:0]            wr_seg_i,
    input logic [  SEGS-1:0][POS_W-1:0] wr_lo_i,
    input logic [  SEGS-1:0][POS_W-1:0] wr_hi_i,
    input logic [  SEGS-1:0][DWA_W-1:0] wr_dst_i,

    // 32 consecutive DWs from a granule, two cycles after the request
    input  logic              rd_i,
    input  logic [GRAN_W-1:0] rd_granule_i,
    output logic [BEAT_W-1:0] rd_data_o
);

  // ===========================================================================
  // Write side
  // ===========================================================================

  // Segments of one beat are in DW order and never need more DW addresses
  // than beat positions, so each bank takes at most one of them.
  logic [    SEGS-1:0][  BEAT_W-1:0] rotated;
  logic [    SEGS-1:0][BEAT_DWS-1:0] covers;
  logic [BEAT_DWS-1:0]               bank_we;
  logic [BEAT_DWS-1:0][   ROW_W-1:0] bank_waddr;
  logic [BEAT_DWS-1:0][    DW_W-1:0] bank_wdata;

  for (genvar seg = 0; seg < SEGS; seg++) begin : g_seg
    logic [POS_W-1:0] shift;
    logic [POS_W-1:0] span;

    assign shift = wr_dst_i[seg][POS_W-1:0] - wr_lo_i[seg];
    assign span  = wr_hi_i[seg] - wr_lo_i[seg];

    // Rotate the beat so that DW lo lands in the bank of dst
    always_comb begin
      for (int unsigned bank = 0; bank < BEAT_DWS; bank++) begin
        logic [POS_W-1:0] source;
        logic [POS_W-1:0] offset;
        source                        = POS_W'(bank) - shift;
        offset                        = POS_W'(bank) - wr_dst_i[seg][POS_W-1:0];
        rotated[seg][bank*DW_W+:DW_W] = wr_data_i[source*DW_W+:DW_W];
        covers[seg][bank]             = wr_seg_i[seg] && (offset <= span);
      end
    end
  end

  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int unsigned bank = 0; bank < BEAT_DWS; bank++) begin
      for (int unsigned seg = 0; seg < SEGS; seg++) begin
        if (covers[seg][bank]) begin
          bank_we[bank] = 1'b1;
          bank_wdata[bank] = rotated[seg][bank*DW_W+:DW_W];
          bank_waddr[bank] = wr_dst_i[seg][DWA_W-1:POS_W]
                           + ROW_W'(POS_W'(bank) < wr_dst_i[seg][POS_W-1:0]);
        end
      end
    end
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic [   DWA_W-1:0]            rd_dw;
  logic [BEAT_DWS-1:0][ROW_W-1:0] bank_raddr;
  logic [BEAT_DWS-1:0][ DW_W-1:0] bank_rdata;
  logic [   POS_W-1:0]            rd_shift_q;
  logic [  BEAT_W-1:0]            rd_data_q;
  logic [  BEAT_W-1:0]            aligned;

  assign rd_dw = {rd_granule_i, 2'b00};

  always_comb begin
    for (int unsigned bank = 0; bank < BEAT_DWS; bank++) begin
      bank_raddr[bank] = rd_dw[DWA_W-1:POS_W] + ROW_W'(POS_W'(bank) < rd_dw[POS_W-1:0]);
    end
  end

  for (genvar bank = 0; bank < BEAT_DWS; bank++) begin : g_bank
    frp_ram_1r1w #(
        .WIDTH(DW_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank]),
        .re_i   (rd_i),
        .raddr_i(bank_raddr[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_shift_q <= '0;
    end else if (rd_i) begin
      rd_shift_q <= rd_dw[POS_W-1:0];
    end
  end

  always_comb begin
    for (int unsigned dw = 0; dw < BEAT_DWS; dw++) begin
      aligned[dw*DW_W+:DW_W] = bank_rdata[POS_W'(dw)+rd_shift_q];
    end
  end

  always_ff @(posedge clk_i) begin
    rd_data_q <= aligned;
  end

  assign rd_data_o = rd_data_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar bank = 0; bank < BEAT_DWS; bank++) begin : g_check
    logic [SEGS-1:0] hits;
    for (genvar seg = 0; seg < SEGS; seg++) begin : g_hit
      assign hits[seg] = covers[seg][bank];
    end
    `FRP_ASSERT(a_ring_one_writer, $onehot0(hits))
  end

  for (genvar seg = 0; seg < SEGS; seg++) begin : g_seg_check
    `FRP_ASSERT(a_ring_seg_order, wr_seg_i[seg] |-> (wr_lo_i[seg] <= wr_hi_i[seg]))
  end

endmodule
