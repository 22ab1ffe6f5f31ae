// =============================================================================
// frp_ob_tracker_wr_seg.sv : write segment search over one beat
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_wr_seg
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // beat and burst state
    input logic                     start_i,
    input logic                     beat_end_i,
    input logic                     take_i,
    input logic                     open_i,
    input logic                     open_seg_i,
    input logic                     open_from_i,
    input logic                     open_stop_i,
    input beat_win_t                bw_i,
    input logic      [BEAT_DWS-1:0] w_any_i,
    input logic      [BEAT_DWS-1:0] w_full_i,
    input logic      [BEAT_DWS-1:0] w_upper_i,
    input logic      [BEAT_DWS-1:0] w_lower_i,
    input logic                     w_last_i,
    input logic                     np_mode_i,
    input logic                     narrow_i,
    input logic      [ DWCNT_W-1:0] open_dw_i,
    input logic      [  LANE_W:0]   fill_i,

    // segment
    output logic [BEAT_DWS-1:0] nz_o,
    output logic [BEAT_DWS-1:0] start_oh_o,
    output logic [BEAT_DWS-1:0] stop_oh_o,
    output logic [BEAT_DWS-1:0] after_stop_o,
    output logic [  LANE_W-1:0] start_o,
    output logic [  LANE_W-1:0] stop_o,
    output logic                found_o,
    output logic                open_found_o,
    output logic                last_o,
    output logic                close_o,
    output logic                zero_close_o,
    output logic [    LANE_W:0] count_o,
    output logic [ DWCNT_W-1:0] joined_o,
    output logic                over_o
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Prefix OR upward: bit i is the OR of bits i down to 0
  function automatic logic [BEAT_DWS-1:0] or_up(input logic [BEAT_DWS-1:0] v);
    logic [BEAT_DWS-1:0] r;
    r = v;
    for (int span = 1; span < BEAT_DWS; span = span << 1) begin
      r = r | (r << span);
    end
    return r;
  endfunction

  // Prefix OR downward: bit i is the OR of bits i and above
  function automatic logic [BEAT_DWS-1:0] or_down(input logic [BEAT_DWS-1:0] v);
    logic [BEAT_DWS-1:0] r;
    r = v;
    for (int span = 1; span < BEAT_DWS; span = span << 1) begin
      r = r | (r >> span);
    end
    return r;
  endfunction

  function automatic logic [LANE_W-1:0] encode(input logic [BEAT_DWS-1:0] one_hot);
    logic [LANE_W-1:0] index;
    index = '0;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      index = index | (one_hot[dw] ? LANE_W'(dw) : '0);
    end
    return index;
  endfunction

  // ===========================================================================
  // Position in the beat
  // ===========================================================================

  logic [BEAT_DWS-1:0] pos_q;
  logic                beat_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q        <= '1;
      beat_start_q <= 1'b1;
    end else if (clear_i) begin
      pos_q        <= '1;
      beat_start_q <= 1'b1;
    end else begin
      if (take_i) begin
        pos_q <= after_stop_o;
      end

      if (start_i || beat_end_i) begin
        beat_start_q <= 1'b1;
      end else if (take_i) begin
        beat_start_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Segment search
  // ===========================================================================

  logic [BEAT_DWS-1:0] pos;
  logic [BEAT_DWS-1:0] nz;
  logic [BEAT_DWS-1:0] nz_up;
  logic [BEAT_DWS-1:0] below_top;
  logic [BEAT_DWS-1:0] start_oh;
  logic [BEAT_DWS-1:0] from_start;
  logic [BEAT_DWS-1:0] stop;
  logic [BEAT_DWS-1:0] stop_from;
  logic [BEAT_DWS-1:0] stop_up;
  logic [BEAT_DWS-1:0] stop_oh;
  logic [BEAT_DWS-1:0] hi_oh;
  logic                run_to_hi;
  logic                hi_open;
  logic                seg_found;
  logic                open_found;
  logic [  LANE_W-1:0] seg_start;
  logic [  LANE_W-1:0] seg_stop;
  logic                close;
  logic                zero_close;

  // Enabled DWs of the window at or after the position. A new beat is
  // marked by a flag rather than by setting the position register, so the
  // beat end, which comes last from the search, never selects its 32 bits.
  assign pos = pos_q | {BEAT_DWS{beat_start_q}};
  assign nz  = w_any_i & bw_i.lanes & pos;

  // An open TLP continues only from the first DW of the window
  assign open_found = |(bw_i.lo & nz & w_lower_i);
  assign seg_found = open_i ? open_found : |nz;

  // The two prefix ORs on the search path are built as Kogge-Stone stages
  // kept as nets. Synthesis otherwise ripples them as AND chains.
  localparam int unsigned SCAN = $clog2(BEAT_DWS);

  (* keep *) logic [SCAN:0][BEAT_DWS-1:0] nz_scan;
  (* keep *) logic [SCAN:0][BEAT_DWS-1:0] stop_scan;

  assign nz_scan[0]   = nz;
  assign stop_scan[0] = stop_from;

  for (genvar level = 0; level < SCAN; level++) begin : g_scan
    assign nz_scan[level+1]   = nz_scan[level] | (nz_scan[level] << (1 << level));
    assign stop_scan[level+1] = stop_scan[level] | (stop_scan[level] << (1 << level));
  end

  assign nz_up = nz_scan[SCAN];
  assign start_oh = open_seg_i ? bw_i.lo : (nz & ~(nz_up << 1));
  assign from_start = open_from_i ? or_up(bw_i.lo) : nz_up;
  assign below_top = or_down(nz) >> 1;

  // A TLP stops after a DW at the window end, before an empty DW or one
  // that cannot be its last, after a partial DW that is not its first, and
  // after a first DW whose enables do not reach its top byte. Both the stop
  // at the start and the stop above it are formed from flops, and the start
  // only selects between them.
  logic [BEAT_DWS-1:0] stop_base;
  logic [BEAT_DWS-1:0] stop_at_start;
  logic [BEAT_DWS-1:0] stop_above;

  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      stop_base[dw] = bw_i.at_hi[dw] || np_mode_i || narrow_i
          || ((dw < BEAT_DWS - 1) && (!nz[(dw+1)%BEAT_DWS] || !w_lower_i[(dw+1)%BEAT_DWS]));
      stop_above[dw] = stop_base[dw] || !w_full_i[dw];
      stop_at_start[dw] = stop_base[dw] || (open_stop_i ? !w_full_i[dw] : !w_upper_i[dw]);
    end
  end

  assign stop = (start_oh & stop_at_start) | (~start_oh & stop_above);

  // The segment ends at the first stop from its start. It is the last of
  // the beat when no stop lies below the last enabled DW.
  assign stop_from = stop & from_start;
  assign stop_up = stop_scan[SCAN];
  assign stop_oh = stop_from & ~(stop_up << 1);
  assign seg_start = encode(start_oh);
  assign seg_stop = encode(stop_oh);

  // The TLP stays open across the beat only if it runs to the last DW of a
  // window that another beat continues, and that DW is full or is the
  // TLP's first DW with enables that reach byte 3. Every DW from the window
  // end up is a stop, so a segment with no stop below the window end stops
  // at that end.
  assign hi_oh = bw_i.at_hi & ~(bw_i.at_hi << 1);
  assign run_to_hi = !(|(stop_from & ~bw_i.at_hi));
  assign hi_open = (|(hi_oh & w_full_i)) || (!open_stop_i && (|(hi_oh & start_oh & w_upper_i)));
  assign close = !(run_to_hi && hi_open && !w_last_i && !bw_i.mps_after && !np_mode_i
                   && !narrow_i);
  assign zero_close = open_i && !open_found;

  assign nz_o         = nz;
  assign start_oh_o   = start_oh;
  assign stop_oh_o    = stop_oh;
  assign after_stop_o = stop_up << 1;
  assign start_o      = seg_start;
  assign stop_o       = seg_stop;
  assign found_o      = seg_found;
  assign open_found_o = open_found;
  assign last_o       = !(|(stop_from & below_top));
  assign close_o      = close;
  assign zero_close_o = zero_close;

  // ===========================================================================
  // Segment and TLP length
  // ===========================================================================

  // The length from the start, and the open TLP's length plus the length
  // from the window's first DW, are summed for every stop DW, and the
  // one-hot stop only selects a sum. Encoding the stop and subtracting puts
  // a carry chain behind the search. The sums are kept as nets so that
  // synthesis does not fold the selects back into one adder.
  // The open TLP's sums add its length register to the span from the
  // window's first DW, whose index is a register. A shared open length
  // term built from the encoded first DW drove all 32 sums through weak
  // inverters and missed the clock in the whole design.
  (* keep *) logic   [BEAT_DWS-1:0][LANE_W:0] span_at;
  (* keep *) logic   [BEAT_DWS-1:0][LANE_W:0] open_span_at;
  (* keep *) logic   [BEAT_DWS-1:0][DWCNT_W-1:0] joined_at;
  logic              [  LANE_W:0] seg_count;
  logic              [ DWCNT_W-1:0] joined;

  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      span_at[dw]      = (LANE_W + 1)'(dw + 1) - (LANE_W + 1)'(seg_start);
      open_span_at[dw] = (LANE_W + 1)'(dw + 1) - (LANE_W + 1)'(bw_i.lo_index);
      joined_at[dw]    = open_dw_i + DWCNT_W'(open_span_at[dw]);
    end
  end

  always_comb begin
    seg_count = '0;
    joined    = '0;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      seg_count = seg_count | (stop_oh[dw] ? span_at[dw] : '0);
      joined    = joined | (stop_oh[dw] ? joined_at[dw] : '0);
    end
  end

  assign count_o  = seg_count;
  assign joined_o = joined;

  // ===========================================================================
  // Realigner room
  // ===========================================================================

  // The segment overflows the realigner when its stop lies at or above the
  // start plus the room left there. Asking whether any stop lies below
  // that bound takes the stop encode and the count sums off the path. The
  // bound is a thermometer of the room, from the fill register, moved up
  // to the start by the one-hot start, so no sum of the encoded start is
  // on the path either. It is valid only at and above the start, which is
  // all that the stops from the start need.
  logic [BEAT_DWS-1:0] room;
  logic [BEAT_DWS-1:0] below_bound;
  logic                seg_over;

  always_comb begin
    for (int offset = 0; offset < BEAT_DWS; offset++) begin
      room[offset] = ((LANE_W + 2)'(offset) + (LANE_W + 2)'(fill_i))
                   < (LANE_W + 2)'(BEAT_DWS);
    end
  end

  always_comb begin
    below_bound = '0;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      for (int start = 0; start <= dw; start++) begin
        below_bound[dw] = below_bound[dw] | (start_oh[start] & room[dw-start]);
      end
    end
  end

  assign seg_over = !zero_close && !(|(stop_from & below_bound));
  assign over_o   = seg_over;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_seg_order, take_i |-> |(start_oh & pos))
  // Segment length as encode and subtract
  logic [LANE_W:0] seg_count_sum;

  assign seg_count_sum = (LANE_W + 1)'(seg_stop) - (LANE_W + 1)'(seg_start) + 1'b1;

  `FRP_ASSERT(a_stop_same, stop == (bw_i.at_hi | {BEAT_DWS{np_mode_i || narrow_i}}
      | ~({1'b1, nz[BEAT_DWS-1:1] & w_lower_i[BEAT_DWS-1:1]})
      | (~w_full_i & (~start_oh | {BEAT_DWS{open_seg_i}}))
      | (start_oh & {BEAT_DWS{!open_seg_i}} & ~w_upper_i)))
  // Realigner bound as a compare with the start plus the room
  logic [  LANE_W+1:0] over_bound;
  logic [BEAT_DWS-1:0] below_sum;

  assign over_bound = (LANE_W + 2)'(seg_start) + (LANE_W + 2)'(BEAT_DWS)
                    - (LANE_W + 2)'(fill_i);

  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      below_sum[dw] = ((LANE_W + 2)'(dw) < over_bound);
    end
  end

  `FRP_ASSERT(a_seg_over_same, seg_over == (!zero_close && !(|(stop_from & below_sum))))
  `FRP_ASSERT(a_scan_same, (nz_up == or_up(nz)) && (stop_up == or_up(stop_from)))
  `FRP_ASSERT(a_seg_count_same, seg_found |-> (seg_count == seg_count_sum))
  `FRP_ASSERT(a_seg_one_hot, seg_found |-> ($onehot(start_oh) && $onehot(stop_oh)))
  `FRP_ASSERT(a_lo_index, bw_i.lo_index == encode(bw_i.lo))

endmodule
