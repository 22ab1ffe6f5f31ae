// =============================================================================
// frp_ob_tracker_realign.sv : posted payload alignment to DW 0
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_realign
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic                seg_valid_i,
    output logic                seg_ready_o,
    input  segment_t            seg_i,
    input  logic                seg_over_i,
    output logic     [LANE_W:0] fill_o,

    output logic          pd_valid_o,
    input  logic          pd_ready_i,
    output payload_beat_t pd_o
);

  logic          [  BEAT_W-1:0] acc_q;
  logic          [    LANE_W:0] fill_q;
  logic          [    LANE_W:0] fill;
  logic                         flush_q;
  logic          [  LANE_W-1:0] shift;
  logic          [2*BEAT_W-1:0] rot_wide;
  logic          [  BEAT_W-1:0] rotated;
  logic          [  BEAT_W-1:0] merged;
  logic          [  LANE_W+1:0] total;
  logic                         over;
  logic                         out_ready;
  logic                         out_valid;
  payload_beat_t                out_beat;
  logic                         take;
  logic          [         1:0] out_count_unused;
  logic                         rot_unused;

  assign rot_unused = ^rot_wide[BEAT_W-1:0];

  // A flush leaves the accumulator empty for the segment taken with it
  assign fill       = flush_q ? '0 : fill_q;

  // Segment DW lane+j goes to position fill+j
  assign shift      = LANE_W'(fill) - seg_i.lane;
  assign rot_wide   = {seg_i.data, seg_i.data} << (32'(shift) * DW_W);
  assign rotated    = rot_wide[2*BEAT_W-1:BEAT_W];
  assign total      = (LANE_W + 2)'(fill) + (LANE_W + 2)'(seg_i.count);
  assign fill_o     = fill;

  // The write side finds the overflow from its stop vector and this fill,
  // ahead of the segment count
  assign over       = seg_over_i;

  always_comb begin
    merged = rotated;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      if (dw < 32'(fill)) begin
        merged[dw*DW_W+:DW_W] = acc_q[dw*DW_W+:DW_W];
      end
    end
  end

  // A beat leaves once more data is known to follow, or on the last
  // segment. A full beat waits so that a TLP ending on it can still be
  // marked last. During a flush only a segment that opens the next TLP
  // without ending it is taken, because it adds no output beat.
  assign seg_ready_o   = out_ready && !(flush_q && seg_i.last);
  assign take          = seg_valid_i && seg_ready_o;
  assign out_valid     = flush_q || (take && (over || seg_i.last));
  assign out_beat.data = flush_q ? acc_q : merged;
  assign out_beat.last = flush_q || (seg_i.last && !over);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else if (clear_i) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else if (flush_q) begin
      if (out_ready) begin
        flush_q <= 1'b0;
        fill_q  <= take ? (LANE_W + 1)'(total) : '0;
      end
    end else if (take) begin
      if (over) begin
        fill_q  <= (LANE_W + 1)'(total - (LANE_W + 2)'(BEAT_DWS));
        flush_q <= seg_i.last;
      end else if (seg_i.last) begin
        fill_q <= '0;
      end else begin
        fill_q <= (LANE_W + 1)'(total);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      acc_q <= over ? rotated : merged;
    end
  end

  frp_fifo #(
      .WIDTH($bits(payload_beat_t)),
      .DEPTH(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(pd_valid_o),
      .out_ready_i(pd_ready_i),
      .out_data_o (pd_o),
      .count_o    (out_count_unused)
  );

  `FRP_ASSERT(a_fill_range, fill_q <= (LANE_W + 1)'(BEAT_DWS))
  `FRP_ASSERT(a_seg_fits,
              (seg_valid_i && seg_ready_o) |-> ((32'(seg_i.lane) + 32'(seg_i.count)) <= BEAT_DWS))
  `FRP_ASSERT(a_no_empty_last, (take && seg_i.last) |-> (total != '0))
  `FRP_ASSERT(a_realign_over, seg_valid_i |-> (seg_over_i == (total > (LANE_W + 2)'(BEAT_DWS))))
  `FRP_ASSERT(a_flush_take_quiet, (flush_q && take) |-> (!over && !seg_i.last))
  `FRP_ASSERT_HANDSHAKE(a_pd_hs, pd_valid_o, pd_ready_i, pd_o)

endmodule
