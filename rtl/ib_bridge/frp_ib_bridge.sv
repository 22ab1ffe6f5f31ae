// =============================================================================
// frp_ib_bridge.sv : inbound bridge to the AXI master
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge
  import frp_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input frp_cfg_t cfg_i,
    input ctm_t     ctm_i,
    input logic     dl_up_i,
    input mps_e     tx_mps_i,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // receive queues
    input  logic          pq_valid_i,
    output logic          pq_ready_o,
    input  rx_req_t       pq_i,
    input  logic          pqd_valid_i,
    output logic          pqd_ready_o,
    input  payload_beat_t pqd_i,
    input  logic          npq_valid_i,
    output logic          npq_ready_o,
    input  rx_req_t       npq_i,

    // completions to the transmit queues
    output logic          ib_cpl_valid_o,
    input  logic          ib_cpl_ready_i,
    output tx_req_t       ib_cpl_o,
    output logic          ib_cd_valid_o,
    input  logic          ib_cd_ready_i,
    output payload_beat_t ib_cd_o,

    // messages and ordering
    output logic                   msg_valid_o,
    output tlp_hdr_t               msg_o,
    output logic     [STAMP_W-1:0] p_retired_o,

    // errors and drain
    output hdr_log_t hdr_log_o,
    output logic     drained_o,
    output discard_t discard_o,
    output err_vec_t err_o
);

  import frp_ib_bridge_pkg::*;

  // ===========================================================================
  // Containment
  // ===========================================================================

  // While containment is active no TLP is taken from the queues and the
  // pipelines are emptied. AXI transactions already issued run to the end.
  logic flush;
  logic block;

  assign flush = ctm_i.clear;
  assign block = ctm_i.active;

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // The firewall and MSI compares start from this local copy, so their paths
  // do not depend on where the configuration is driven. A register write
  // reaches the bridge one cycle later.
  // The completion payload limit is copied the same way. A read samples it
  // once, at decode, so all of its completions follow one value.
  frp_cfg_t cfg_q;
  mps_e     tx_mps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q    <= '0;
      tx_mps_q <= MPS_128;
    end else begin
      cfg_q    <= cfg_i;
      tx_mps_q <= tx_mps_i;
    end
  end

  // ===========================================================================
  // Fixed AXI attributes
  // ===========================================================================

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_arid    = '0;
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  // ===========================================================================
  // Posted path
  // ===========================================================================

  logic     wdesc_valid;
  logic     wdesc_ready;
  wr_desc_t wdesc;
  logic     wr_err_ur;
  logic     wr_err_axi;
  hdr_log_t wr_log;
  logic     wr_idle;
  logic     wdata_idle;
  discard_t wr_discard;

  frp_ib_bridge_wr u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .block_i      (block),
      .dl_up_i      (dl_up_i),
      .cfg_i        (cfg_q),
      .pq_valid_i   (pq_valid_i),
      .pq_ready_o   (pq_ready_o),
      .pq_i         (pq_i),
      .wdesc_valid_o(wdesc_valid),
      .wdesc_ready_i(wdesc_ready),
      .wdesc_o      (wdesc),
      .awaddr_o     (m_axi_awaddr),
      .awlen_o      (m_axi_awlen),
      .awvalid_o    (m_axi_awvalid),
      .awready_i    (m_axi_awready),
      .bid_i        (m_axi_bid),
      .bresp_i      (m_axi_bresp),
      .bvalid_i     (m_axi_bvalid),
      .bready_o     (m_axi_bready),
      .msg_valid_o  (msg_valid_o),
      .msg_o        (msg_o),
      .p_retired_o  (p_retired_o),
      .err_ur_o     (wr_err_ur),
      .err_axi_o    (wr_err_axi),
      .hdr_log_o    (wr_log),
      .discard_o    (wr_discard),
      .idle_o       (wr_idle)
  );

  frp_ib_bridge_wdata u_wdata (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .block_i      (block),
      .wdesc_valid_i(wdesc_valid),
      .wdesc_ready_o(wdesc_ready),
      .wdesc_i      (wdesc),
      .pqd_valid_i  (pqd_valid_i),
      .pqd_ready_o  (pqd_ready_o),
      .pqd_i        (pqd_i),
      .wdata_o      (m_axi_wdata),
      .wstrb_o      (m_axi_wstrb),
      .wlast_o      (m_axi_wlast),
      .wvalid_o     (m_axi_wvalid),
      .wready_i     (m_axi_wready),
      .idle_o       (wdata_idle)
  );

  // ===========================================================================
  // Non-posted path
  // ===========================================================================

  logic                              np_valid;
  logic                              np_ready;
  np_desc_t                          np_desc;
  logic                              head_valid;
  logic                              head_ready;
  np_desc_t                          head;
  logic     [$clog2(M_RD_OUT+1)-1:0] np_count;
  logic                              rd_err_ur;
  hdr_log_t                          rd_log;
  logic                              rd_idle;
  logic                              cpl_err_axi;
  logic                              cpl_idle;

  frp_ib_bridge_rd u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .block_i     (block),
      .dl_up_i     (dl_up_i),
      .cfg_i       (cfg_q),
      .p_retired_i (p_retired_o),
      .mps_i       (tx_mps_q),
      .npq_valid_i (npq_valid_i),
      .npq_ready_o (npq_ready_o),
      .npq_i       (npq_i),
      .desc_valid_o(np_valid),
      .desc_ready_i(np_ready),
      .desc_o      (np_desc),
      .araddr_o    (m_axi_araddr),
      .arlen_o     (m_axi_arlen),
      .arvalid_o   (m_axi_arvalid),
      .arready_i   (m_axi_arready),
      .err_ur_o    (rd_err_ur),
      .hdr_log_o   (rd_log),
      .idle_o      (rd_idle)
  );

  frp_ib_bridge_descq #(
      .WIDTH($bits(np_desc_t)),
      .DEPTH(M_RD_OUT)
  ) u_descq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush),
      .in_valid_i (np_valid),
      .in_ready_o (np_ready),
      .in_data_i  (np_desc),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head),
      .count_o    (np_count)
  );

  frp_ib_bridge_cpl u_cpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .block_i     (block),
      .root_id_i   (cfg_q.root_id),
      .desc_valid_i(head_valid),
      .desc_ready_o(head_ready),
      .desc_i      (head),
      .rid_i       (m_axi_rid),
      .rdata_i     (m_axi_rdata),
      .rresp_i     (m_axi_rresp),
      .rlast_i     (m_axi_rlast),
      .rvalid_i    (m_axi_rvalid),
      .rready_o    (m_axi_rready),
      .cpl_valid_o (ib_cpl_valid_o),
      .cpl_ready_i (ib_cpl_ready_i),
      .cpl_o       (ib_cpl_o),
      .cd_valid_o  (ib_cd_valid_o),
      .cd_ready_i  (ib_cd_ready_i),
      .cd_o        (ib_cd_o),
      .err_axi_o   (cpl_err_axi),
      .idle_o      (cpl_idle)
  );

  // ===========================================================================
  // Errors and drain
  // ===========================================================================

  // Both paths can report the same error in one cycle. The second report is
  // held and sent in a later cycle, so the error counters stay exact.
  localparam int unsigned OWED_W = 4;

  logic [OWED_W-1:0] ur_owed_q;
  logic [OWED_W-1:0] axi_owed_q;
  logic [  OWED_W:0] ur_events;
  logic [  OWED_W:0] axi_events;
  logic              ur_pulse;
  logic              axi_pulse;

  assign ur_events = (OWED_W + 1)'(ur_owed_q) + (OWED_W + 1)'(wr_err_ur) + (OWED_W + 1)'(rd_err_ur);
  assign axi_events = (OWED_W + 1)'(axi_owed_q) + (OWED_W + 1)'(wr_err_axi)
                    + (OWED_W + 1)'(cpl_err_axi);
  assign ur_pulse = (ur_events != '0);
  assign axi_pulse = (axi_events != '0);

  function automatic logic [OWED_W-1:0] owed_next(input logic [OWED_W:0] events);
    logic [OWED_W:0] rest;
    rest = (events == '0) ? '0 : events - 1'b1;
    return rest[OWED_W] ? '1 : rest[OWED_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ur_owed_q  <= '0;
      axi_owed_q <= '0;
    end else if (flush) begin
      ur_owed_q  <= '0;
      axi_owed_q <= '0;
    end else begin
      ur_owed_q  <= owed_next(ur_events);
      axi_owed_q <= owed_next(axi_events);
    end
  end

  always_comb begin
    err_o            = '0;
    err_o[ERR_UR]    = ur_pulse;
    err_o[ERR_AXI_M] = axi_pulse;
  end

  // One log per cycle is enough, because only the first error is kept
  assign hdr_log_o = wr_log.valid ? wr_log : rd_log;
  assign drained_o = wr_idle && wdata_idle && rd_idle && (np_count == '0) && cpl_idle
                  && (ur_owed_q == '0) && (axi_owed_q == '0);

  // Posted TLPs dropped by containment before issue
  discard_t discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else begin
      discard_q <= wr_discard;
    end
  end

  assign discard_o = discard_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // R beats owed by issued reads
  logic [BEATS_W+$clog2(M_RD_OUT):0] r_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_owed_q <= '0;
    end else begin
      r_owed_q <= r_owed_q + ((m_axi_arvalid && m_axi_arready) ? $bits(r_owed_q)'(m_axi_arlen) +
                              1'b1 : '0) - $bits(r_owed_q)'(m_axi_rvalid && m_axi_rready);
    end
  end

  `FRP_ASSERT(a_ib_r_owed, m_axi_rvalid |-> (r_owed_q != '0))
  `FRP_ASSERT(a_ib_drained_quiet, drained_o |-> (r_owed_q == '0))
  `FRP_ASSERT(a_ib_no_take_in_ctm, ctm_i.active |-> !(pq_ready_o || npq_ready_o))
  `FRP_ASSERT(a_ib_no_take_link_down, !dl_up_i |-> !(pq_ready_o || npq_ready_o))
  `FRP_ASSERT_HANDSHAKE(a_ib_pq_hold, pq_valid_i, pq_ready_o, pq_i, clk_i,
                        rst_ni && !ctm_i.active && dl_up_i)
  `FRP_ASSERT_KNOWN(a_ib_known, {drained_o, err_o, hdr_log_o.valid})

  // Cover points
  `FRP_COVER(cov_issued_write_done_in_ctm,
             ctm_i.active && m_axi_wvalid && m_axi_wready && m_axi_wlast)
  `FRP_COVER(cov_issued_write_b_in_ctm, ctm_i.active && m_axi_bvalid && m_axi_bready)
  `FRP_COVER(cov_payload_sunk_in_ctm, ctm_i.active && pqd_valid_i && pqd_ready_o && !m_axi_wvalid)

endmodule
