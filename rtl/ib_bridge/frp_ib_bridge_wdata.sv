// =============================================================================
// frp_ib_bridge_wdata.sv : posted payload rotation onto the W channel
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge_wdata
  import frp_pkg::*;
  import frp_ib_bridge_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic block_i,

    // descriptors from the header pipeline
    input  logic     wdesc_valid_i,
    output logic     wdesc_ready_o,
    input  wr_desc_t wdesc_i,

    // posted payload of each VC
    input  logic          [VCS-1:0] pqd_valid_i,
    output logic          [VCS-1:0] pqd_ready_o,
    input  payload_beat_t [VCS-1:0] pqd_i,

    // W channel
    output logic [AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_STRB_W-1:0] wstrb_o,
    output logic                  wlast_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    output logic                  idle_o,
    output logic                  vc1_idle_o
);

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  logic                                head_valid;
  logic                                head_pop;
  wr_desc_t                            head;
  logic     [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  frp_fifo #(
      .WIDTH($bits(wr_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (wdesc_valid_i),
      .in_ready_o (wdesc_ready_o),
      .in_data_i  (wdesc_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (desc_count)
  );

  // Payload queue of the head descriptor
  logic          pqd_valid;
  payload_beat_t pqd;

  assign pqd_valid = pqd_valid_i[head.vc];
  assign pqd       = pqd_i[head.vc];

  // ===========================================================================
  // Beat sequencing
  // ===========================================================================

  // Output beat k of a write takes payload beat k and the tail of payload
  // beat k-1. The last output beat may need no new payload beat.
  //
  // Every descriptor here belongs to a TLP whose AW is issued, so during
  // containment its payload is still read in full and its beats keep their
  // strobes. Payload of TLPs that were never issued can still arrive from the
  // receive buffers then, and is sunk once no descriptor is left.
  logic [BEATS_W-1:0] beat_q;
  logic [ BEAT_W-1:0] prev_q;
  logic               w_free;
  logic               need_in;
  logic               step;
  logic               last_out;
  logic               take_in;
  logic               discard_pop;
  logic               sink;

  assign need_in     = (beat_q < head.in_beats);
  assign last_out    = (beat_q == head.out_beats - 1'b1);
  assign step        = head_valid && !head.discard && w_free && (!need_in || pqd_valid);
  assign take_in     = step && need_in;
  assign discard_pop = head_valid && head.discard && pqd_valid;
  assign sink        = block_i && !head_valid;

  for (genvar v = 0; v < VCS; v++) begin : g_pqd_ready
    assign pqd_ready_o[v] = sink
                         || (head_valid && (head.vc == vc_e'(v)) && (head.discard || (need_in && w_free)));
  end

  assign head_pop    = (step && last_out) || (discard_pop && pqd.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (flush_i) begin
      beat_q <= '0;
    end else if (step) begin
      beat_q <= last_out ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_in) begin
      prev_q <= pqd.data;
    end
  end

  // ===========================================================================
  // Rotation and strobes
  // ===========================================================================

  logic [    BEAT_W-1:0]      current;
  logic [  2*BEAT_W-1:0]      joined;
  logic [    BEAT_W-1:0]      rotated;
  logic [  BEAT_DWS-1:0][3:0] lane_be;
  logic [AXI_STRB_W-1:0]      strobe;
  logic [AXI_DATA_W-1:0]      bit_mask;

  assign current = need_in ? pqd.data : '0;
  assign joined  = {current, prev_q};
  assign rotated = BEAT_W'(joined >> (DW_W * (BEAT_DWS - 32'(head.lane))));

  for (genvar j = 0; j < BEAT_DWS; j++) begin : g_lane
    logic [DWLEN_W-1:0] position;

    assign position = {beat_q[DWLEN_W-LANE_W-1:0], LANE_W'(j)};

    always_comb begin
      lane_be[j] = 4'h0;
      if ((position >= DWLEN_W'(head.lane)) && (position <= head.last_dw)) begin
        if (position == DWLEN_W'(head.lane)) begin
          lane_be[j] = head.first_be;
        end else if (position == head.last_dw) begin
          lane_be[j] = head.last_be;
        end else begin
          lane_be[j] = 4'hF;
        end
      end
    end

    assign strobe[4*j+:4] = lane_be[j];
  end

  for (genvar b = 0; b < AXI_STRB_W; b++) begin : g_mask
    assign bit_mask[8*b+:8] = {8{strobe[b]}};
  end

  // ===========================================================================
  // W output
  // ===========================================================================

  // Two entries decouple wready from the payload queue handshake, so the
  // payload is read on registered state only and still at one beat a cycle.
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  w_beat_t       w_in;
  w_beat_t       w_out;
  logic    [1:0] w_count;

  assign w_in.data = rotated & bit_mask;
  assign w_in.strb = strobe;
  assign w_in.last = last_out;

  frp_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(2)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (step),
      .in_ready_o (w_free),
      .in_data_i  (w_in),
      .out_valid_o(wvalid_o),
      .out_ready_i(wready_i),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign wdata_o = w_out.data;
  assign wstrb_o = w_out.strb;
  assign wlast_o = w_out.last;
  assign idle_o  = !head_valid && (w_count == '0);

  // VC1 descriptors not yet done
  logic [$clog2(DESC_DEPTH+1)-1:0] vc1_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_count_q <= '0;
    end else if (flush_i) begin
      vc1_count_q <= '0;
    end else begin
      vc1_count_q <= vc1_count_q + $bits(vc1_count_q)'(wdesc_valid_i && wdesc_ready_o
                                                      && (wdesc_i.vc == VC1))
                   - $bits(vc1_count_q)'(head_pop && (head.vc == VC1));
    end
  end

  assign vc1_idle_o = (vc1_count_q == '0);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_wdata_w_hold, wvalid_o, wready_i, {wdata_o, wstrb_o, wlast_o})
  `FRP_ASSERT(a_wdata_last_matches,
              (take_in && !head.discard) |-> (pqd.last == (beat_q == head.in_beats - 1'b1)))
  `FRP_ASSERT(a_wdata_single_be,
              (head_valid && head.single) |-> (head.last_dw == DWLEN_W'(head.lane)))
  `FRP_ASSERT(a_wdata_beats_range, head_valid |-> (head.out_beats != '0 && head.in_beats != '0))
  `FRP_ASSERT(a_wdata_desc_count, (desc_count != '0) == head_valid)
  `FRP_ASSERT(a_wdata_vc1_count, 32'(vc1_count_q) <= 32'(desc_count))
  `FRP_ASSERT_KNOWN(a_wdata_known, {wvalid_o, pqd_ready_o})

endmodule
