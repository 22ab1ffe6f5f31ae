// =============================================================================
// frp_ib_bridge.sv : inbound bridge to the AXI master
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge
  import frp_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input frp_cfg_t             cfg_i,
    input ctm_t                 ctm_i,
    input logic                 dl_up_i,
    input mps_e     [VCS-1:0]   tx_mps_i,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           2:0] m_axi_awuser,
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
    output logic [           2:0] m_axi_aruser,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // receive queues of each VC
    input  logic          [VCS-1:0] pq_valid_i,
    output logic          [VCS-1:0] pq_ready_o,
    input  rx_req_t       [VCS-1:0] pq_i,
    input  logic          [VCS-1:0] pqd_valid_i,
    output logic          [VCS-1:0] pqd_ready_o,
    input  payload_beat_t [VCS-1:0] pqd_i,
    input  logic          [VCS-1:0] npq_valid_i,
    output logic          [VCS-1:0] npq_ready_o,
    input  rx_req_t       [VCS-1:0] npq_i,

    // completions to the transmit queues
    output logic                   ib_cpl_valid_o,
    input  logic          [VCS-1:0] ib_cpl_ready_i,
    output tx_req_t                ib_cpl_o,
    output logic                   ib_cd_valid_o,
    input  logic                   ib_cd_ready_i,
    output payload_beat_t          ib_cd_o,

    // messages and ordering
    output logic                              msg_valid_o,
    output tlp_hdr_t                          msg_o,
    output logic     [VCS-1:0][STAMP_W-1:0]   p_retired_o,

    // errors, drain and VC1 idle
    output hdr_log_t hdr_log_o,
    output logic     drained_o,
    output logic     vc1_idle_o,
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
  // The completion payload limits are copied the same way. A read samples its
  // VC's limit once, at decode, so all of its completions follow one value.
  frp_cfg_t           cfg_q;
  mps_e     [VCS-1:0] tx_mps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q    <= '0;
      tx_mps_q <= '{default: MPS_128};
    end else begin
      cfg_q    <= cfg_i;
      tx_mps_q <= tx_mps_i;
    end
  end

  // ===========================================================================
  // Fixed AXI attributes
  // ===========================================================================

  assign m_axi_awsize  = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  // ===========================================================================
  // Posted path
  // ===========================================================================

  logic     [VCS-1:0]                 wr_request;
  logic     [VCS-1:0]                 wr_grant;
  logic     [VCS-1:0]                 wdesc_valid_vc;
  wr_desc_t [VCS-1:0]                 wdesc_vc;
  logic                               wdesc_valid;
  logic                               wdesc_ready;
  wr_desc_t                           wdesc;
  logic     [VCS-1:0][AXI_ADDR_W-1:0] awaddr_vc;
  logic     [VCS-1:0][           7:0] awlen_vc;
  tc_t      [VCS-1:0]                 awtc_vc;
  logic     [VCS-1:0]                 awvalid_vc;
  logic                               aw_free;
  logic     [VCS-1:0][$clog2(M_WR_OUT+1)-1:0] wr_out_count;
  logic     [$clog2(M_WR_OUT+1)-1:0]          wr_out_total;
  logic                                       wr_out_room;
  logic     [VCS-1:0]                 bvalid_vc;
  logic     [VCS-1:0]                 bready_vc;
  logic     [VCS-1:0]                 msg_valid_vc;
  /* verilator lint_off UNUSEDSIGNAL */  // VC1 never carries a message
  tlp_hdr_t [VCS-1:0]                 msg_vc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [VCS-1:0]                 wr_err_ur;
  logic     [VCS-1:0]                 wr_err_axi;
  hdr_log_t [VCS-1:0]                 wr_log;
  logic     [VCS-1:0]                 wr_idle;
  discard_t [VCS-1:0]                 wr_discard;
  logic                               wdata_idle;
  logic                               wdata_vc1_idle;

  // Each VC has its own AW register, and at most one of them is loaded at a
  // time, so the AW order is the order of the grants and the W data follows
  // it through one descriptor queue.
  assign aw_free = !(|awvalid_vc) || m_axi_awready;

  // The 128 writes outstanding are shared. Only one VC loads its AW register
  // in a cycle, so a single compare bounds both.
  assign wr_out_total = wr_out_count[VC0] + wr_out_count[VC1];
  assign wr_out_room  = (wr_out_total < $bits(wr_out_total)'(M_WR_OUT));

  for (genvar v = 0; v < VCS; v++) begin : g_wr
    assign bvalid_vc[v] = m_axi_bvalid && (m_axi_bid == AXI_ID_W'(v));

    frp_ib_bridge_wr #(
        .VC(vc_e'(v))
    ) u_wr (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .flush_i        (flush),
        .block_i        (block),
        .dl_up_i        (dl_up_i),
        .cfg_i          (cfg_q),
        .pq_valid_i     (pq_valid_i[v]),
        .pq_ready_o     (pq_ready_o[v]),
        .pq_i           (pq_i[v]),
        .wdesc_valid_o  (wdesc_valid_vc[v]),
        .wdesc_ready_i  (wdesc_ready),
        .wdesc_o        (wdesc_vc[v]),
        .issue_request_o(wr_request[v]),
        .issue_grant_i  (wr_grant[v]),
        .awaddr_o       (awaddr_vc[v]),
        .awlen_o        (awlen_vc[v]),
        .awtc_o         (awtc_vc[v]),
        .awvalid_o      (awvalid_vc[v]),
        .awready_i      (m_axi_awready),
        .aw_free_i      (aw_free),
        .out_room_i     (wr_out_room),
        .out_count_o    (wr_out_count[v]),
        .bid_i          (m_axi_bid),
        .bresp_i        (m_axi_bresp),
        .bvalid_i       (bvalid_vc[v]),
        .bready_o       (bready_vc[v]),
        .msg_valid_o    (msg_valid_vc[v]),
        .msg_o          (msg_vc[v]),
        .p_retired_o    (p_retired_o[v]),
        .err_ur_o       (wr_err_ur[v]),
        .err_axi_o      (wr_err_axi[v]),
        .hdr_log_o      (wr_log[v]),
        .discard_o      (wr_discard[v]),
        .idle_o         (wr_idle[v])
    );
  end

  frp_ib_bridge_arb u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .weight_i (cfg_q.vc.weight),
      .request_i(wr_request),
      .grant_o  (wr_grant)
  );

  // AW of the loaded register. VC0 is on ID 0 and VC1 on ID 1.
  assign m_axi_awvalid = |awvalid_vc;
  assign m_axi_awid    = AXI_ID_W'(awvalid_vc[VC1]);
  assign m_axi_awaddr  = awvalid_vc[VC1] ? awaddr_vc[VC1] : awaddr_vc[VC0];
  assign m_axi_awlen   = awvalid_vc[VC1] ? awlen_vc[VC1] : awlen_vc[VC0];
  assign m_axi_awuser  = awvalid_vc[VC1] ? awtc_vc[VC1] : awtc_vc[VC0];
  assign m_axi_bready  = &bready_vc;

  // Only the granted VC pushes a descriptor
  assign wdesc_valid = |wdesc_valid_vc;
  assign wdesc       = wdesc_valid_vc[VC1] ? wdesc_vc[VC1] : wdesc_vc[VC0];

  // Messages are TC0 and so only ever VC0
  assign msg_valid_o = msg_valid_vc[VC0];
  assign msg_o       = msg_vc[VC0];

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
      .idle_o       (wdata_idle),
      .vc1_idle_o   (wdata_vc1_idle)
  );

  // ===========================================================================
  // Non-posted path
  // ===========================================================================

  localparam int unsigned NP_CNT_W = $clog2(M_RD_OUT + 1);

  logic     [VCS-1:0]                 rd_request;
  logic     [VCS-1:0]                 rd_grant;
  logic     [VCS-1:0]                 np_valid;
  logic     [VCS-1:0]                 np_ready;
  logic     [VCS-1:0]                 np_room;
  logic     [VCS-1:0]                 np_held;
  np_desc_t [VCS-1:0]                 np_desc;
  logic     [VCS-1:0]                 head_valid;
  logic     [VCS-1:0]                 head_ready;
  np_desc_t [VCS-1:0]                 head;
  logic     [VCS-1:0][NP_CNT_W-1:0]   np_count;
  logic     [NP_CNT_W-1:0]            np_total;
  logic     [VCS-1:0][AXI_ADDR_W-1:0] araddr_vc;
  logic     [VCS-1:0][           7:0] arlen_vc;
  tc_t      [VCS-1:0]                 artc_vc;
  logic     [VCS-1:0]                 arvalid_vc;
  logic                               ar_free;
  logic     [VCS-1:0]                 rd_err_ur;
  hdr_log_t [VCS-1:0]                 rd_log;
  logic     [VCS-1:0]                 rd_idle;
  logic     [VCS-1:0]                 rvalid_vc;
  logic     [VCS-1:0]                 rready_vc;
  tx_req_t  [VCS-1:0]                 cpl_vc;
  logic     [VCS-1:0]                 cpl_valid_vc;
  logic     [VCS-1:0]                 cpl_ready_vc;
  payload_beat_t [VCS-1:0]            cd_vc;
  logic     [VCS-1:0]                 cd_valid_vc;
  logic     [VCS-1:0]                 cd_ready_vc;
  logic     [VCS-1:0]                 cpl_err_axi;
  logic     [VCS-1:0]                 cpl_idle;

  assign ar_free  = !(|arvalid_vc) || m_axi_arready;
  assign np_total = np_count[VC0] + np_count[VC1];

  // The 128 non-posted descriptors are shared. With one slot left, the VC
  // whose turn it is takes it when both have a request at stage B, because
  // each VC's room must not depend on the other's issue in the same cycle.
  vc_e np_turn_q;

  for (genvar v = 0; v < VCS; v++) begin : g_np_room
    assign np_room[v] = (np_total < NP_CNT_W'(M_RD_OUT - 1))
                     || ((np_total == NP_CNT_W'(M_RD_OUT - 1))
                         && ((np_turn_q == vc_e'(v)) || !np_held[1-v]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_turn_q <= VC0;
    end else if (np_valid[VC0] && np_ready[VC0] && (np_total == NP_CNT_W'(M_RD_OUT - 1))) begin
      np_turn_q <= VC1;
    end else if (np_valid[VC1] && np_ready[VC1] && (np_total == NP_CNT_W'(M_RD_OUT - 1))) begin
      np_turn_q <= VC0;
    end
  end

  for (genvar v = 0; v < VCS; v++) begin : g_np
    frp_ib_bridge_rd u_rd (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .flush_i        (flush),
        .block_i        (block),
        .dl_up_i        (dl_up_i),
        .cfg_i          (cfg_q),
        .p_retired_i    (p_retired_o[v]),
        .mps_i          (tx_mps_q[v]),
        .npq_valid_i    (npq_valid_i[v]),
        .npq_ready_o    (npq_ready_o[v]),
        .npq_i          (npq_i[v]),
        .desc_valid_o   (np_valid[v]),
        .desc_ready_i   (np_ready[v] && np_room[v]),
        .desc_o         (np_desc[v]),
        .desc_held_o    (np_held[v]),
        .issue_request_o(rd_request[v]),
        .issue_grant_i  (rd_grant[v]),
        .araddr_o       (araddr_vc[v]),
        .arlen_o        (arlen_vc[v]),
        .artc_o         (artc_vc[v]),
        .arvalid_o      (arvalid_vc[v]),
        .arready_i      (m_axi_arready),
        .ar_free_i      (ar_free),
        .err_ur_o       (rd_err_ur[v]),
        .hdr_log_o      (rd_log[v]),
        .idle_o         (rd_idle[v])
    );

    frp_ib_bridge_descq #(
        .WIDTH($bits(np_desc_t)),
        .DEPTH(M_RD_OUT)
    ) u_descq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (flush),
        .in_valid_i (np_valid[v]),
        .in_ready_o (np_ready[v]),
        .in_data_i  (np_desc[v]),
        .out_valid_o(head_valid[v]),
        .out_ready_i(head_ready[v]),
        .out_data_o (head[v]),
        .count_o    (np_count[v])
    );

    // R beats go to the former of their ID
    assign rvalid_vc[v] = m_axi_rvalid && (m_axi_rid == AXI_ID_W'(v));

    frp_ib_bridge_cpl #(
        .VC(vc_e'(v))
    ) u_cpl (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush),
        .block_i     (block),
        .root_id_i   (cfg_q.root_id),
        .desc_valid_i(head_valid[v]),
        .desc_ready_o(head_ready[v]),
        .desc_i      (head[v]),
        .rid_i       (m_axi_rid),
        .rdata_i     (m_axi_rdata),
        .rresp_i     (m_axi_rresp),
        .rlast_i     (m_axi_rlast),
        .rvalid_i    (rvalid_vc[v]),
        .rready_o    (rready_vc[v]),
        .cpl_valid_o (cpl_valid_vc[v]),
        .cpl_ready_i (cpl_ready_vc[v]),
        .cpl_o       (cpl_vc[v]),
        .cd_valid_o  (cd_valid_vc[v]),
        .cd_ready_i  (cd_ready_vc[v]),
        .cd_o        (cd_vc[v]),
        .err_axi_o   (cpl_err_axi[v]),
        .idle_o      (cpl_idle[v])
    );
  end

  frp_ib_bridge_arb u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .weight_i (cfg_q.vc.weight),
      .request_i(rd_request),
      .grant_o  (rd_grant)
  );

  assign m_axi_arvalid = |arvalid_vc;
  assign m_axi_arid    = AXI_ID_W'(arvalid_vc[VC1]);
  assign m_axi_araddr  = arvalid_vc[VC1] ? araddr_vc[VC1] : araddr_vc[VC0];
  assign m_axi_arlen   = arvalid_vc[VC1] ? arlen_vc[VC1] : arlen_vc[VC0];
  assign m_axi_aruser  = arvalid_vc[VC1] ? artc_vc[VC1] : artc_vc[VC0];

  // A beat of one ID waits only for its own former's buffer
  assign m_axi_rready  = (m_axi_rid == AXI_ID_W'(VC1)) ? rready_vc[VC1] : rready_vc[VC0];

  // ===========================================================================
  // Completions to the transmit queues
  // ===========================================================================

  // Each VC forms its own completions, and a header is offered for the VC
  // whose queue can take it, so a VC0 completion held for credits never
  // stops VC1. The payload stream has no VC of its own and must follow the
  // headers taken, so the VC that owns it keeps it until every payload of its
  // headers taken has ended. Another VC's header with data is taken only at
  // such a boundary, with no beat on offer.
  localparam int unsigned CD_OWED_W = 3;

  vc_e                         cd_owner_q;
  logic signed [CD_OWED_W-1:0] cd_owed_q;
  logic                        cd_mid_q;
  logic                        cd_gate;
  logic        [VCS-1:0]       cpl_has_data;
  logic        [VCS-1:0]       cpl_eligible;
  logic        [VCS-1:0]       cpl_take_ok;
  vc_e                         cpl_sel;
  vc_e                         cpl_turn_q;
  logic                        cpl_take;
  logic                        cd_take;
  logic                        cd_boundary;

  // With VC1 enabled a beat is offered only after its header was taken, so
  // the transmit queues always know its VC. With VC1 disabled every beat is
  // VC0's and may go ahead of its header as in a single-channel port.
  assign cd_gate     = (cd_owed_q > 0) || cd_mid_q || !cfg_q.vc.vc1_en;
  assign cd_boundary = (cd_owed_q == 0) && !cd_mid_q && !ib_cd_valid_o;

  for (genvar v = 0; v < VCS; v++) begin : g_cpl_pick
    assign cpl_has_data[v] = frp_fmt_has_data(frp_hdr_dw0(cpl_vc[v].hdr).fmt);
    assign cpl_eligible[v] = cpl_valid_vc[v]
                          && (!cpl_has_data[v] || (cd_owner_q == vc_e'(v)) || cd_boundary);
    assign cpl_take_ok[v]  = cpl_eligible[v] && ib_cpl_ready_i[v];
  end

  always_comb begin
    if (cpl_take_ok[VC1] && (!cpl_take_ok[VC0] || (cpl_turn_q == VC1))) begin
      cpl_sel = VC1;
    end else if (!cpl_take_ok[VC0] && !cpl_eligible[VC0] && cpl_eligible[VC1]) begin
      cpl_sel = VC1;
    end else begin
      cpl_sel = VC0;
    end
  end

  assign ib_cpl_valid_o = cpl_eligible[cpl_sel];
  assign ib_cpl_o       = cpl_vc[cpl_sel];
  assign cpl_take       = ib_cpl_valid_o && ib_cpl_ready_i[cpl_sel];

  for (genvar v = 0; v < VCS; v++) begin : g_cpl_ready
    assign cpl_ready_vc[v] = cpl_take && (cpl_sel == vc_e'(v));
    assign cd_ready_vc[v]  = ib_cd_ready_i && cd_gate && (cd_owner_q == vc_e'(v));
  end

  assign ib_cd_valid_o = cd_valid_vc[cd_owner_q] && cd_gate;
  assign ib_cd_o       = cd_vc[cd_owner_q];
  assign cd_take       = ib_cd_valid_o && ib_cd_ready_i;

  // A VC0 beat that went ahead of its header leaves the count below zero
  // until the header is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cd_owner_q <= VC0;
      cd_owed_q  <= '0;
      cd_mid_q   <= 1'b0;
      cpl_turn_q <= VC0;
    end else if (flush || block) begin
      cd_owner_q <= VC0;
      cd_owed_q  <= '0;
      cd_mid_q   <= 1'b0;
      cpl_turn_q <= VC0;
    end else begin
      if (cpl_take) begin
        cpl_turn_q <= (cpl_sel == VC0) ? VC1 : VC0;
      end
      if (cpl_take && cpl_has_data[cpl_sel] && (cpl_sel != cd_owner_q)) begin
        cd_owner_q <= cpl_sel;
        cd_owed_q  <= CD_OWED_W'(1);
      end else begin
        cd_owed_q <= cd_owed_q + CD_OWED_W'(cpl_take && cpl_has_data[cpl_sel])
                   - CD_OWED_W'(cd_take && ib_cd_o.last);
      end
      if (cd_take) begin
        cd_mid_q <= !ib_cd_o.last;
      end
    end
  end

  // ===========================================================================
  // Errors and drain
  // ===========================================================================

  // Several paths can report the same error in one cycle. The later reports
  // are held and sent in later cycles, so the error counters stay exact.
  localparam int unsigned OWED_W = 4;

  logic [OWED_W-1:0] ur_owed_q;
  logic [OWED_W-1:0] axi_owed_q;
  logic [  OWED_W:0] ur_events;
  logic [  OWED_W:0] axi_events;
  logic              ur_pulse;
  logic              axi_pulse;

  assign ur_events = (OWED_W + 1)'(ur_owed_q) + (OWED_W + 1)'(wr_err_ur[VC0])
                   + (OWED_W + 1)'(rd_err_ur[VC0]) + (OWED_W + 1)'(wr_err_ur[VC1])
                   + (OWED_W + 1)'(rd_err_ur[VC1]);
  assign axi_events = (OWED_W + 1)'(axi_owed_q) + (OWED_W + 1)'(wr_err_axi[VC0])
                    + (OWED_W + 1)'(cpl_err_axi[VC0]) + (OWED_W + 1)'(wr_err_axi[VC1])
                    + (OWED_W + 1)'(cpl_err_axi[VC1]);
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
  always_comb begin
    if (wr_log[VC0].valid) begin
      hdr_log_o = wr_log[VC0];
    end else if (rd_log[VC0].valid) begin
      hdr_log_o = rd_log[VC0];
    end else if (wr_log[VC1].valid) begin
      hdr_log_o = wr_log[VC1];
    end else begin
      hdr_log_o = rd_log[VC1];
    end
  end

  assign drained_o = (&wr_idle) && wdata_idle && (&rd_idle) && (np_total == '0) && (&cpl_idle)
                  && (ur_owed_q == '0) && (axi_owed_q == '0);

  assign vc1_idle_o = wr_idle[VC1] && wdata_vc1_idle && rd_idle[VC1]
                   && (np_count[VC1] == '0) && cpl_idle[VC1];

  // Posted TLPs dropped by containment before issue
  discard_t discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else begin
      discard_q <= wr_discard[VC0] + wr_discard[VC1];
    end
  end

  assign discard_o = discard_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // R beats owed by issued reads of each ID
  logic [VCS-1:0][BEATS_W+$clog2(M_RD_OUT):0] r_owed_q;

  for (genvar v = 0; v < VCS; v++) begin : g_r_owed
    logic ar_take;
    logic r_take;

    assign ar_take = m_axi_arvalid && m_axi_arready && (m_axi_arid == AXI_ID_W'(v));
    assign r_take  = m_axi_rvalid && m_axi_rready && (m_axi_rid == AXI_ID_W'(v));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        r_owed_q[v] <= '0;
      end else begin
        r_owed_q[v] <= r_owed_q[v] + (ar_take ? $bits(r_owed_q[v])'(m_axi_arlen) + 1'b1 : '0)
                     - $bits(r_owed_q[v])'(r_take);
      end
    end

    `FRP_ASSERT(a_ib_r_owed, (m_axi_rvalid && (m_axi_rid == AXI_ID_W'(v))) |-> (r_owed_q[v] != '0))
  end

  `FRP_ASSERT(a_ib_drained_quiet, drained_o |-> (r_owed_q == '0))
  `FRP_ASSERT(a_ib_no_take_in_ctm, ctm_i.active |-> !(|pq_ready_o || |npq_ready_o))
  `FRP_ASSERT(a_ib_no_take_link_down, !dl_up_i |-> !(|pq_ready_o || |npq_ready_o))
  for (genvar v = 0; v < VCS; v++) begin : g_pq_hold
    `FRP_ASSERT_HANDSHAKE(a_ib_pq_hold, pq_valid_i[v], pq_ready_o[v], pq_i[v], clk_i,
                          rst_ni && !ctm_i.active && dl_up_i)
  end
  `FRP_ASSERT_KNOWN(a_ib_known, {drained_o, vc1_idle_o, err_o, hdr_log_o.valid})

  // AXI IDs name the VC of the TLP: the AW and AR registers are loaded one
  // at a time, a write or read on ID v is one that VC v has outstanding, and
  // B and R of ID v are owed to VC v
  `FRP_ASSERT(a_ib_aw_one, $onehot0(awvalid_vc))
  `FRP_ASSERT(a_ib_wr_out_max, 32'(wr_out_total) <= M_WR_OUT)
  `FRP_ASSERT(a_ib_rd_out_max, 32'(np_total) <= M_RD_OUT)
  `FRP_ASSERT(a_ib_ar_one, $onehot0(arvalid_vc))
  `FRP_ASSERT(a_ib_awid_vc, m_axi_awvalid |-> (m_axi_awid < AXI_ID_W'(VCS))
                                              && !wr_idle[m_axi_awid[0]])
  `FRP_ASSERT(a_ib_arid_vc, m_axi_arvalid |-> (m_axi_arid < AXI_ID_W'(VCS))
                                              && (np_count[m_axi_arid[0]] != '0))
  `FRP_ASSERT(a_ib_bid_vc, m_axi_bvalid |-> (m_axi_bid < AXI_ID_W'(VCS)))
  `FRP_ASSERT(a_ib_rid_vc, m_axi_rvalid |-> (m_axi_rid < AXI_ID_W'(VCS)))

  // A VC1 TLP carries a TC of the VC1 map, which cannot change while VC1 is
  // in use. TC0 traffic, messages included, is VC0.
  `FRP_ASSERT(a_ib_aw_tc_vc1, (m_axi_awvalid && (m_axi_awid == AXI_ID_W'(VC1)) && cfg_q.vc.vc1_en)
                              |-> cfg_q.vc.tc_map[VC1][m_axi_awuser])
  `FRP_ASSERT(a_ib_ar_tc_vc1, (m_axi_arvalid && (m_axi_arid == AXI_ID_W'(VC1)) && cfg_q.vc.vc1_en)
                              |-> cfg_q.vc.tc_map[VC1][m_axi_aruser])
  `FRP_ASSERT(a_ib_msg_vc0, !msg_valid_vc[VC1])
  `FRP_ASSERT(a_ib_cpl_vc, ib_cpl_valid_o |-> (ib_cpl_o.vc == cpl_sel))
  `FRP_ASSERT(a_ib_cd_owed_range, (cd_owed_q >= -1) && (cd_owed_q <= 2))

  // Cover points
  `FRP_COVER(cov_issued_write_done_in_ctm,
             ctm_i.active && m_axi_wvalid && m_axi_wready && m_axi_wlast)
  `FRP_COVER(cov_issued_write_b_in_ctm, ctm_i.active && m_axi_bvalid && m_axi_bready)
  `FRP_COVER(cov_payload_sunk_in_ctm, ctm_i.active && |(pqd_valid_i & pqd_ready_o) && !m_axi_wvalid)
  `FRP_COVER(cov_vc1_cpl_passes_vc0, cpl_take && (cpl_sel == VC1) && cpl_valid_vc[VC0])
  `FRP_COVER(cov_vc1_read_passes_vc0, rd_grant[VC1] && np_held[VC0] && !rd_request[VC0])

endmodule
