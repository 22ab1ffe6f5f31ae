// =============================================================================
// frp_ib_bridge_rd.sv : non-posted header pipeline and AR
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge_rd
  import frp_pkg::*;
  import frp_ib_bridge_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input logic                   block_i,
    input logic                   dl_up_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the inbound windows are used
    input frp_cfg_t               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [STAMP_W-1:0] p_retired_i,
    input mps_e                   mps_i,

    // non-posted headers
    input  logic    npq_valid_i,
    output logic    npq_ready_o,
    input  rx_req_t npq_i,

    // descriptors to the completion former
    output logic     desc_valid_o,
    input  logic     desc_ready_i,
    output np_desc_t desc_o,
    output logic     desc_held_o,

    // issue between the VCs
    output logic issue_request_o,
    input  logic issue_grant_i,

    // AR
    output logic [AXI_ADDR_W-1:0] araddr_o,
    output logic [           7:0] arlen_o,
    output tc_t                   artc_o,
    output logic                  arvalid_o,
    input  logic                  arready_i,
    input  logic                  ar_free_i,

    // errors
    output logic     err_ur_o,
    output hdr_log_t hdr_log_o,
    output logic     idle_o
);

  // ===========================================================================
  // Stage A: header register
  // ===========================================================================

  logic                   a_valid_q;
  tlp_hdr_t               a_hdr_q;
  logic                   a_ur_q;
  logic     [STAMP_W-1:0] a_stamp_q;
  logic                   a_advance;
  logic                   b_free;
  logic                   b_valid_q;

  assign a_advance   = a_valid_q && b_free;
  assign npq_ready_o = (!a_valid_q || !b_valid_q) && dl_up_i && !block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (flush_i || block_i) begin
      a_valid_q <= 1'b0;
    end else if (npq_valid_i && npq_ready_o) begin
      a_valid_q <= 1'b1;
    end else if (a_advance) begin
      a_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (npq_valid_i && npq_ready_o) begin
      a_hdr_q   <= npq_i.hdr;
      a_ur_q    <= npq_i.ur;
      a_stamp_q <= npq_i.stamp;
    end
  end

  // ===========================================================================
  // Ordering behind posted TLPs
  // ===========================================================================

  // A read may not pass the posted TLPs received before it. The stamp compare
  // is exact only while the retired count is within half the stamp range of
  // the stamp, so it is made in every cycle from the header's arrival and its
  // result is kept. A read that waits while any number of posted TLPs pass it
  // then stays ordered, and the compare never sees a wrapped gap.
  logic [STAMP_W-1:0] b_stamp_q;
  logic               a_ordered_q;
  logic               b_ordered_q;
  logic [STAMP_W-1:0] a_gap;
  logic [STAMP_W-1:0] b_gap;
  logic               a_ordered;
  logic               ordered;

  assign a_gap     = p_retired_i - a_stamp_q;
  assign b_gap     = p_retired_i - b_stamp_q;
  assign a_ordered = a_ordered_q || !a_gap[STAMP_W-1];
  assign ordered   = b_ordered_q || !b_gap[STAMP_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_ordered_q <= 1'b0;
      b_ordered_q <= 1'b0;
    end else begin
      if (npq_valid_i && npq_ready_o) begin
        a_ordered_q <= 1'b0;
      end else if (a_valid_q) begin
        a_ordered_q <= a_ordered;
      end
      if (a_advance) begin
        b_ordered_q <= a_ordered;
      end else if (b_valid_q) begin
        b_ordered_q <= ordered;
      end
    end
  end

  // ===========================================================================
  // Stage A: decode, firewall and completion plan
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // not every header field matters here
  hdr_dw0_t                      a_dw0;
  /* verilator lint_on UNUSEDSIGNAL */
  hdr_req_dw1_t                  a_dw1;
  /* verilator lint_off UNUSEDSIGNAL */  // bits [1:0] are always zero
  logic         [AXI_ADDR_W-1:0] a_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   DWLEN_W-1:0] a_length;
  logic         [PAGE_SHIFT-2:0] a_page_end;
  logic                          a_cross;
  logic                          a_no_data;
  logic                          a_mem_read;
  logic                          a_lock_read;
  logic                          a_fw_hit;
  logic                          a_read;
  logic                          a_report;
  logic         [   DWLEN_W-1:0] a_last_dw;
  logic         [    MPS_DW_W:0] a_block_room;
  logic         [    MPS_DW_W:0] a_first_dws;
  logic         [   BYTES_W-1:0] a_bytes;
  logic         [           1:0] a_lead;
  np_desc_t                      a_desc;

  assign a_dw0 = frp_hdr_dw0(a_hdr_q);
  assign a_dw1 = hdr_req_dw1_t'(frp_bswap(a_hdr_q[1]));
  assign a_addr = hdr_addr(a_hdr_q);
  assign a_length = hdr_length(a_dw0.length);
  assign a_page_end = {1'b0, a_addr[PAGE_SHIFT-1:2]} + (PAGE_SHIFT - 1)'(a_length) - 1'b1;
  assign a_cross = a_page_end[PAGE_SHIFT-2];
  assign a_no_data = (a_dw0.fmt == FMT_3DW) || (a_dw0.fmt == FMT_4DW);
  assign a_mem_read = a_no_data && (a_dw0.kind == TYPE_MEM);
  assign a_lock_read = a_no_data && (a_dw0.kind == TYPE_MEM_LK);
  assign a_fw_hit = fw_hit(
      cfg_i.fw, 1'b0, a_addr[AXI_ADDR_W-1:PAGE_SHIFT], a_addr[AXI_ADDR_W-1:PAGE_SHIFT]
  );
  assign a_read = a_mem_read && !a_ur_q && !a_cross && a_fw_hit;

  // The checker has already reported a request queued with ur set
  assign a_report = !a_ur_q && !a_read;

  // Byte count of the whole request per the PCI Express Base Specification,
  // section 2.3.1.1
  assign a_lead = lead_zeros(a_dw1.first_be);

  always_comb begin
    if (a_length == DWLEN_W'(1)) begin
      if (a_dw1.first_be == 4'h0) begin
        a_bytes = BYTES_W'(1);
      end else begin
        a_bytes = BYTES_W'(4) - BYTES_W'(a_lead) - BYTES_W'(trail_zeros(a_dw1.first_be));
      end
    end else begin
      a_bytes = BYTES_W'({a_length, 2'b00}) - BYTES_W'(a_lead) -
          BYTES_W'(trail_zeros(a_dw1.last_be));
    end
  end

  // The first completion ends at the next address aligned to the payload
  // limit, which is also a 64-byte boundary
  assign a_last_dw = DWLEN_W'(a_addr[6:2]) + a_length - 1'b1;

  always_comb begin
    unique case (mps_i)
      MPS_256: a_block_room = (MPS_DW_W + 1)'(64) - (MPS_DW_W + 1)'(a_addr[7:2]);
      MPS_512: a_block_room = (MPS_DW_W + 1)'(128) - (MPS_DW_W + 1)'(a_addr[8:2]);
      default: a_block_room = (MPS_DW_W + 1)'(32) - (MPS_DW_W + 1)'(a_addr[6:2]);
    endcase
  end

  assign a_first_dws = (a_length < DWLEN_W'(a_block_room)) ? (MPS_DW_W + 1)'(a_length)
                                                           : a_block_room;

  always_comb begin
    a_desc              = '0;
    a_desc.read         = a_read;
    a_desc.lock         = a_lock_read;
    a_desc.requester_id = a_dw1.requester_id;
    a_desc.tag          = {a_dw0.tag9, a_dw0.tag8, a_dw1.tag};
    a_desc.tc           = a_dw0.tc;
    a_desc.attr         = a_dw0.attr;
    a_desc.ido          = a_dw0.attr_ido;
    a_desc.length       = a_length;
    a_desc.lane         = a_addr[6:2];
    a_desc.lead_bytes   = a_lead;
    a_desc.beats        = BEATS_W'(a_last_dw >> LANE_W) + 1'b1;
    a_desc.mps          = mps_i;
    if (a_mem_read || a_lock_read) begin
      a_desc.byte_count = a_bytes;
      a_desc.lower_addr = {a_addr[6:2], a_lead};
    end else begin
      a_desc.byte_count = BYTES_W'(4);
      a_desc.lower_addr = '0;
    end
  end

  // Beats of the first completion, computed apart to keep the decode short
  logic [MPS_DW_W:0] a_first_end;

  assign a_first_end = (MPS_DW_W + 1)'(a_addr[6:2]) + a_first_dws - 1'b1;

  // ===========================================================================
  // Stage B: ordering and issue
  // ===========================================================================

  logic                      b_report_q;
  tlp_hdr_t                  b_hdr_q;
  np_desc_t                  b_desc_q;
  logic     [AXI_ADDR_W-1:0] b_araddr_q;
  logic                      ar_free;
  logic                      b_ready;
  logic                      b_issue;
  logic                      ar_push;

  assign ar_free = ar_free_i;
  assign b_ready = desc_ready_i && (!b_desc_q.read || (ordered && ar_free));

  // A read takes the AR register only on the grant of the VC arbiter
  assign issue_request_o = b_valid_q && b_desc_q.read && b_ready && !block_i && dl_up_i;

  assign b_issue = b_valid_q && b_ready && (!b_desc_q.read || issue_grant_i) && !block_i && dl_up_i;
  assign b_free  = !b_valid_q || b_issue;
  assign ar_push = b_issue && b_desc_q.read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (flush_i || block_i) begin
      b_valid_q <= 1'b0;
    end else if (b_free) begin
      b_valid_q <= a_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_advance) begin
      b_report_q         <= a_report;
      b_hdr_q            <= a_hdr_q;
      b_stamp_q          <= a_stamp_q;
      b_desc_q           <= a_desc;
      b_desc_q.first_dws <= a_first_dws;
      b_desc_q.first_in  <= 3'(a_first_end >> LANE_W) + 1'b1;
      b_desc_q.first_out <= 3'((a_first_dws - 1'b1) >> LANE_W) + 1'b1;
      b_araddr_q         <= {a_addr[AXI_ADDR_W-1:7], 7'b0};
    end
  end

  assign desc_valid_o = b_issue;
  assign desc_held_o  = b_valid_q;
  assign desc_o       = b_desc_q;

  // ===========================================================================
  // AR register
  // ===========================================================================

  logic ar_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (flush_i) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_push) begin
      araddr_o <= b_araddr_q;
      arlen_o  <= 8'(b_desc_q.beats - 1'b1);
      artc_o   <= b_desc_q.tc;
    end
  end

  assign arvalid_o = ar_valid_q;

  // ===========================================================================
  // Errors
  // ===========================================================================

  logic     ur_q;
  hdr_log_t log_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ur_q  <= 1'b0;
      log_q <= '0;
    end else if (flush_i) begin
      ur_q  <= 1'b0;
      log_q <= '0;
    end else begin
      ur_q        <= b_issue && b_report_q;
      log_q.valid <= b_issue && b_report_q;
      log_q.err   <= ERR_UR;
      log_q.hdr   <= b_hdr_q;
    end
  end

  assign err_ur_o  = ur_q;
  assign hdr_log_o = log_q;
  assign idle_o    = !a_valid_q && !b_valid_q && !ar_valid_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_rd_ar_hold, arvalid_o, arready_i, {araddr_o, arlen_o, artc_o})
  `FRP_ASSERT(a_rd_ar_free_own, arvalid_o && !arready_i |-> !ar_free_i)
  `FRP_ASSERT(a_rd_grant_asked, issue_grant_i |-> issue_request_o)
  `FRP_ASSERT(a_rd_ar_ordered, ar_push |-> ordered)

  // A read that has become ordered stays ordered until it issues
  `FRP_ASSERT(a_rd_a_stays_ordered,
              (a_valid_q && a_ordered && !a_advance && !flush_i && !block_i) |=> a_ordered)
  `FRP_ASSERT(a_rd_b_takes_ordered,
              (a_advance && a_ordered && !flush_i && !block_i) |=> ordered)
  `FRP_ASSERT(a_rd_b_stays_ordered,
              (b_valid_q && ordered && !b_issue && !flush_i && !block_i) |=> ordered)
  `FRP_ASSERT(a_rd_first_in_range,
              b_valid_q |-> (b_desc_q.first_in != '0 && b_desc_q.first_in <= 3'd4))
  `FRP_ASSERT(a_rd_read_in_page, (b_valid_q && b_desc_q.read) |-> (32'(b_desc_q.beats) <= 32))
  `FRP_ASSERT_KNOWN(a_rd_known, {npq_ready_o, arvalid_o, desc_valid_o})

  // Cover points
  logic a_read_decided;

  assign a_read_decided = a_advance && a_mem_read && !a_ur_q && !a_cross;

  for (genvar n = 0; n < FW_WINDOWS; n++) begin : g_cov_fw
    logic enabled;
    logic hit;

    assign enabled = cfg_i.fw[n].enable && cfg_i.fw[n].read_en;
    assign hit = fw_window_hit(
        cfg_i.fw[n], 1'b0, a_addr[AXI_ADDR_W-1:PAGE_SHIFT], a_addr[AXI_ADDR_W-1:PAGE_SHIFT]
    );

    `FRP_COVER(cov_fw_read_hit, a_read_decided && hit)
    `FRP_COVER(cov_fw_read_miss, a_read_decided && enabled && !hit)
  end

  `FRP_COVER(cov_fw_read_miss_all, a_read_decided && !a_fw_hit)
  `FRP_COVER(cov_ar_held_for_posted, b_valid_q && b_desc_q.read && !ordered)

endmodule
