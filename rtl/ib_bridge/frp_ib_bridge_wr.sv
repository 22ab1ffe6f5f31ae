// =============================================================================
// frp_ib_bridge_wr.sv : posted header pipeline, AW and retirement
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge_wr
  import frp_pkg::*;
  import frp_ib_bridge_pkg::*;
#(
    parameter vc_e VC = VC0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     flush_i,
    input logic     block_i,
    input logic     dl_up_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the inbound windows are used
    input frp_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // posted headers
    input  logic    pq_valid_i,
    output logic    pq_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // posted TLPs carry no ordering stamp here
    input  rx_req_t pq_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // write data descriptors
    output logic     wdesc_valid_o,
    input  logic     wdesc_ready_i,
    output wr_desc_t wdesc_o,

    // issue between the VCs and the shared writes outstanding
    output logic                              issue_request_o,
    input  logic                              issue_grant_i,
    input  logic                              out_room_i,
    output logic [$clog2(M_WR_OUT+1)-1:0]     out_count_o,

    // AW and B
    output logic [AXI_ADDR_W-1:0] awaddr_o,
    output logic [           7:0] awlen_o,
    output tc_t                   awtc_o,
    output logic                  awvalid_o,
    input  logic                  awready_i,
    input  logic                  aw_free_i,
    input  logic [  AXI_ID_W-1:0] bid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // SLVERR and DECERR are logged alike
    input  logic [           1:0] bresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  bvalid_i,
    output logic                  bready_o,

    // messages and ordering
    output logic                   msg_valid_o,
    output tlp_hdr_t               msg_o,
    output logic     [STAMP_W-1:0] p_retired_o,

    // errors
    output logic     err_ur_o,
    output logic     err_axi_o,
    output hdr_log_t hdr_log_o,
    output discard_t discard_o,
    output logic     idle_o
);

  typedef enum logic [2:0] {
    P_WRITE   = 3'd0,
    P_MSI     = 3'd1,
    P_MSG     = 3'd2,
    P_DROP    = 3'd3,
    P_DROP_UR = 3'd4
  } p_kind_e;

  // ===========================================================================
  // Stage A: header register
  // ===========================================================================

  logic     a_valid_q;
  tlp_hdr_t a_hdr_q;
  logic     a_ur_q;
  logic     a_advance;
  logic     b_free;
  logic     b_valid_q;

  // The queue is popped only on registered state, so no AXI ready reaches
  // the receive buffers combinationally.
  assign a_advance  = a_valid_q && b_free;
  assign pq_ready_o = (!a_valid_q || !b_valid_q) && dl_up_i && !block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (flush_i || block_i) begin
      a_valid_q <= 1'b0;
    end else if (pq_valid_i && pq_ready_o) begin
      a_valid_q <= 1'b1;
    end else if (a_advance) begin
      a_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pq_valid_i && pq_ready_o) begin
      a_hdr_q <= pq_i.hdr;
      a_ur_q  <= pq_i.ur;
    end
  end

  // ===========================================================================
  // Stage A: decode and firewall
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // not every header field matters here
  hdr_dw0_t                      a_dw0;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // a write needs only the byte enables
  hdr_req_dw1_t                  a_dw1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [AXI_ADDR_W-1:0] a_addr;
  logic         [   DWLEN_W-1:0] a_length;
  logic         [PAGE_SHIFT-2:0] a_page_end;
  logic                          a_cross;
  logic                          a_is_msg;
  logic                          a_is_write;
  logic                          a_fw_hit;
  logic                          a_msi_hit;
  p_kind_e                       a_kind;
  wr_desc_t                      a_desc;

  assign a_dw0 = frp_hdr_dw0(a_hdr_q);
  assign a_dw1 = hdr_req_dw1_t'(frp_bswap(a_hdr_q[1]));
  assign a_addr = hdr_addr(a_hdr_q);
  assign a_length = hdr_length(a_dw0.length);
  assign a_page_end = {1'b0, a_addr[PAGE_SHIFT-1:2]} + (PAGE_SHIFT - 1)'(a_length) - 1'b1;
  assign a_cross = a_page_end[PAGE_SHIFT-2];
  assign a_is_msg = (a_dw0.kind[4:3] == TYPE_MSG_PREFIX);
  assign a_is_write = (a_dw0.fmt == FMT_3DW_DATA || a_dw0.fmt == FMT_4DW_DATA)
                   && (a_dw0.kind == TYPE_MEM);
  assign a_fw_hit = fw_hit(
      cfg_i.fw, 1'b1, a_addr[AXI_ADDR_W-1:PAGE_SHIFT], a_addr[AXI_ADDR_W-1:PAGE_SHIFT]
  );
  assign a_msi_hit = addr_ge(a_addr, cfg_i.msi_base) && addr_ge(cfg_i.msi_limit, a_addr);

  // A posted TLP that crosses a 4 KiB page is malformed and is normally
  // dropped by the checker. One that gets here is refused like a firewall
  // miss, so no AXI burst ever crosses a page.
  always_comb begin
    if (a_dw0.ep || a_ur_q) begin
      a_kind = P_DROP;
    end else if (a_is_msg) begin
      a_kind = P_MSG;
    end else if (!a_is_write || a_cross || !a_fw_hit) begin
      a_kind = P_DROP_UR;
    end else if (a_msi_hit) begin
      a_kind = P_MSI;
    end else begin
      a_kind = P_WRITE;
    end
  end

  logic [DWLEN_W-1:0] a_last_dw;

  assign a_last_dw = DWLEN_W'(a_addr[6:2]) + a_length - 1'b1;

  always_comb begin
    a_desc           = '0;
    a_desc.discard   = !(a_kind == P_WRITE || a_kind == P_MSI);
    a_desc.lane      = a_addr[6:2];
    a_desc.last_dw   = a_last_dw;
    a_desc.first_be  = a_dw1.first_be;
    a_desc.last_be   = a_dw1.last_be;
    a_desc.single    = (a_length == DWLEN_W'(1));
    a_desc.in_beats  = BEATS_W'((a_length - 1'b1) >> LANE_W) + 1'b1;
    a_desc.out_beats = BEATS_W'(a_last_dw >> LANE_W) + 1'b1;
  end

  // ===========================================================================
  // Stage B: issue
  // ===========================================================================

  p_kind_e                   b_kind_q;
  logic                      b_has_data_q;
  tc_t                       b_tc_q;
  tlp_hdr_t                  b_hdr_q;
  wr_desc_t                  b_desc_q;
  logic     [AXI_ADDR_W-1:0] b_awaddr_q;
  logic                      b_issue;
  logic                      b_ready;
  logic                      aw_free;
  logic                      desc_ok;
  logic                      wait_fence;
  logic                      out_ready;
  logic                      out_empty;
  logic                      out_push;
  logic                      is_axi;
  logic                      behind_full_q;

  assign aw_free    = aw_free_i;
  assign desc_ok    = !b_has_data_q || wdesc_ready_i;
  assign is_axi     = (b_kind_q == P_WRITE) || (b_kind_q == P_MSI);
  assign wait_fence = (b_kind_q == P_MSI) || (b_kind_q == P_MSG);

  always_comb begin
    b_ready = desc_ok && !behind_full_q;
    if (is_axi) begin
      b_ready = b_ready && aw_free && out_ready && out_room_i;
    end
    if (wait_fence) begin
      b_ready = b_ready && out_empty;
    end
  end

  // Stage B takes a shared descriptor slot and the AW register only on the
  // grant of the VC arbiter
  assign issue_request_o = b_valid_q && b_has_data_q && b_ready && !block_i && dl_up_i;

  assign b_issue  = b_valid_q && b_ready && (!b_has_data_q || issue_grant_i) && !block_i && dl_up_i;
  assign b_free   = !b_valid_q || b_issue;
  assign out_push = b_issue && is_axi;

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
      b_kind_q     <= a_kind;
      b_has_data_q <= frp_fmt_has_data(a_dw0.fmt);
      b_tc_q       <= a_dw0.tc;
      b_hdr_q      <= a_hdr_q;
      b_desc_q     <= a_desc;
      b_awaddr_q   <= {a_addr[AXI_ADDR_W-1:7], 7'b0};
    end
  end

  always_comb begin
    wdesc_o    = b_desc_q;
    wdesc_o.vc = VC;
  end

  assign wdesc_valid_o = b_issue && b_has_data_q;

  // ===========================================================================
  // AW register
  // ===========================================================================

  logic aw_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (flush_i) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= out_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      awaddr_o <= b_awaddr_q;
      awlen_o  <= 8'(b_desc_q.out_beats - 1'b1);
      awtc_o   <= b_tc_q;
    end
  end

  assign awvalid_o = aw_valid_q;

  // ===========================================================================
  // Retirement
  // ===========================================================================

  // Writes on one ID get their B responses in AW order, so the oldest write
  // still owed a B bounds the retired count. Every posted TLP behind it,
  // write, drop or message, waits for it.
  logic [           STAMP_W-1:0] issued_q;
  logic [           STAMP_W-1:0] retired_q;
  logic [           STAMP_W-1:0] oldest;
  logic                          oldest_valid;
  logic                          b_pop;
  logic [$clog2(M_WR_OUT+1)-1:0] out_count;

  // Responses are always taken, but only from the cycle after reset releases
  logic                          live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign bready_o = live_q;
  assign b_pop    = bvalid_i && bready_o;

  frp_fifo #(
      .WIDTH(STAMP_W),
      .DEPTH(M_WR_OUT)
  ) u_outstanding (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (issued_q),
      .out_valid_o(oldest_valid),
      .out_ready_i(b_pop),
      .out_data_o (oldest),
      .count_o    (out_count)
  );

  assign out_empty   = !oldest_valid;
  assign out_count_o = out_count;

  // Issue stops once P_BEHIND_MAX posted TLPs are behind the retired count,
  // because drops and messages do not wait for B responses and would
  // otherwise carry the count a whole stamp range past a write still owed
  // one. The flag lags by a cycle, so it is set one short of the limit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= '0;
      retired_q     <= '0;
      behind_full_q <= 1'b0;
    end else if (flush_i) begin
      issued_q      <= '0;
      retired_q     <= '0;
      behind_full_q <= 1'b0;
    end else begin
      if (b_issue) begin
        issued_q <= issued_q + 1'b1;
      end
      retired_q     <= oldest_valid ? oldest : issued_q;
      behind_full_q <= (issued_q - retired_q) >= STAMP_W'(P_BEHIND_MAX - 1);
    end
  end

  assign p_retired_o = retired_q;

  // ===========================================================================
  // Messages and errors
  // ===========================================================================

  logic     msg_valid_q;
  tlp_hdr_t msg_q;
  logic     ur_q;
  logic     axi_err_q;
  hdr_log_t log_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      ur_q        <= 1'b0;
      axi_err_q   <= 1'b0;
      log_q       <= '0;
    end else if (flush_i) begin
      msg_valid_q <= 1'b0;
      ur_q        <= 1'b0;
      axi_err_q   <= 1'b0;
      log_q       <= '0;
    end else begin
      msg_valid_q <= b_issue && (b_kind_q == P_MSG);
      ur_q        <= b_issue && (b_kind_q == P_DROP_UR);
      axi_err_q   <= b_pop && bresp_i[1];
      log_q.valid <= b_issue && (b_kind_q == P_DROP_UR);
      log_q.err   <= ERR_UR;
      log_q.hdr   <= b_hdr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_issue && (b_kind_q == P_MSG)) begin
      msg_q <= b_hdr_q;
    end
  end

  assign msg_valid_o = msg_valid_q;
  assign msg_o       = msg_q;
  assign err_ur_o    = ur_q;
  assign err_axi_o   = axi_err_q;
  assign hdr_log_o   = log_q;
  assign idle_o      = !a_valid_q && !b_valid_q && !aw_valid_q && out_empty && !msg_valid_q;

  // Stages A and B are emptied by the block before they issue
  assign discard_o   = block_i ? DISCARD_W'(a_valid_q) + DISCARD_W'(b_valid_q) : '0;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_wr_aw_hold, awvalid_o, awready_i, {awaddr_o, awlen_o, awtc_o})
  `FRP_ASSERT(a_wr_aw_free_own, awvalid_o && !awready_i |-> !aw_free_i)
  `FRP_ASSERT(a_wr_b_expected, bvalid_i |-> oldest_valid)
  `FRP_ASSERT(a_wr_b_id, bvalid_i |-> (bid_i == AXI_ID_W'(VC)))
  `FRP_ASSERT(a_wr_grant_asked, issue_grant_i |-> issue_request_o)
  `FRP_ASSERT(a_wr_fence_msi, (out_push && (b_kind_q == P_MSI)) |-> out_empty)
  `FRP_ASSERT(a_wr_outstanding_max, 32'(out_count) <= M_WR_OUT)
  `FRP_ASSERT(a_wr_retired_behind, (issued_q - retired_q) <= STAMP_W'(P_BEHIND_MAX))
  `FRP_ASSERT_KNOWN(a_wr_known, {pq_ready_o, awvalid_o, msg_valid_o, p_retired_o})

  // Cover points
  logic a_write_decided;

  assign a_write_decided = a_advance && a_is_write && !a_dw0.ep && !a_ur_q && !a_cross;

  for (genvar n = 0; n < FW_WINDOWS; n++) begin : g_cov_fw
    logic enabled;
    logic hit;

    assign enabled = cfg_i.fw[n].enable && cfg_i.fw[n].write_en;
    assign hit = fw_window_hit(
        cfg_i.fw[n], 1'b1, a_addr[AXI_ADDR_W-1:PAGE_SHIFT], a_addr[AXI_ADDR_W-1:PAGE_SHIFT]
    );

    `FRP_COVER(cov_fw_write_hit, a_write_decided && hit)
    `FRP_COVER(cov_fw_write_miss, a_write_decided && enabled && !hit)
  end

  `FRP_COVER(cov_fw_write_miss_all, a_write_decided && !a_fw_hit)
  `FRP_COVER(cov_msi_held_for_b, b_valid_q && (b_kind_q == P_MSI) && !out_empty)
  `FRP_COVER(cov_behind_full, b_valid_q && behind_full_q)

endmodule
