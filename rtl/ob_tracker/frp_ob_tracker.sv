// =============================================================================
// frp_ob_tracker.sv : outbound tracker, AXI slave and tags
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
#(
    parameter int unsigned CPL_RING_BYTES  = frp_pkg::CPL_RING_BYTES,
    parameter int unsigned CPL_RING1_BYTES = frp_pkg::CPL_RING1_BYTES
) (
    input logic                clk_i,
    input logic                rst_ni,
    input frp_cfg_t            cfg_i,
    input ctm_t                ctm_i,
    input logic                dl_up_i,
    input mps_e      [VCS-1:0] tx_mps_i,
    input vc_state_e           vc1_state_i,

    // AXI4 slave
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic [           2:0] s_axi_awuser,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic [           2:0] s_axi_aruser,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // transmit queues
    output logic                          ob_p_valid_o,
    input  logic          [      VCS-1:0] ob_p_ready_i,
    output tx_req_t                       ob_p_o,
    output logic                          ob_pd_valid_o,
    input  logic                          ob_pd_ready_i,
    output payload_beat_t                 ob_pd_o,
    output logic                          ob_np_valid_o,
    input  logic          [      VCS-1:0] ob_np_ready_i,
    output tx_req_t                       ob_np_o,
    output logic                          np_cancel_valid_o,
    output logic          [TAG_IDX_W-1:0] np_cancel_index_o,
    input  logic                          np_done_valid_i,
    input  logic          [TAG_IDX_W-1:0] np_done_index_i,
    input  logic                          np_done_discard_i,

    // completions from the receive buffers
    input  logic                     cq_valid_i,
    output logic                     cq_ready_o,
    input  rx_cpl_t                  cq_i,
    output logic                                   ring_rd_o,
    output vc_e                                    ring_rd_vc_o,
    output logic    [RING_PTR_W-2:0]               ring_rd_granule_o,
    input  logic    [    BEAT_W-1:0]               ring_rd_data_i,
    output logic    [       VCS-1:0][RING_PTR_W-1:0] ring_release_o,
    input  logic    [       VCS-1:0][   STAMP_W-1:0] p_retired_i,

    // early completion check in the receive buffers
    output tag_open_t                          tag_open_o,
    output tag_close_t                         tag_close_o,
    input  logic       [VCS-1:0][CPL_GRAN_W:0] resv_return_i,
    input  cpl_stray_t                cpl_stray_i,
    input  hdr_log_t                  cpl_log_i,

    // status
    output hdr_log_t hdr_log_o,
    output logic     drained_o,
    output logic     vc1_idle_o,
    output discard_t discard_o,
    output err_vec_t err_o
);

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // The window decode, offset add and completion checks start from this
  // local copy, so their paths do not depend on where the configuration is
  // driven. A register write reaches the tracker one cycle later.
  frp_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ===========================================================================
  // Coarse timer
  // ===========================================================================

  localparam int unsigned PRESCALE_W = 10;

  // The table scan takes its own copy of the tick, because the request
  // sides load the tick into every entry and the scan subtract would
  // otherwise start behind that fan-out
  logic [PRESCALE_W-1:0] prescale_q;
  logic [    TICK_W-1:0] tick_q;
  (* keep *) logic [TICK_W-1:0] tick_scan_q;
  logic                  clear;
  logic                  contain;

  assign clear   = ctm_i.clear;
  assign contain = ctm_i.active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q  <= '0;
      tick_q      <= '0;
      tick_scan_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (prescale_q == '1) begin
        tick_q      <= tick_q + 1'b1;
        tick_scan_q <= tick_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Address hold during containment
  // ===========================================================================

  // Containment can end only in a cycle in which the tracker reports
  // drained, and an address taken in a cycle keeps it busy. So during
  // containment both address channels are held until the tracker has been
  // seen drained for one cycle, then open until the next handshake on
  // either channel. A stream of addresses therefore cannot postpone the
  // end of containment, and each address still gets its SLVERR.
  logic addr_open_q;
  logic hold;
  logic addr_take;

  assign hold      = contain && !addr_open_q;
  assign addr_take = (s_axi_awvalid && s_axi_awready) || (s_axi_arvalid && s_axi_arready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_open_q <= 1'b0;
    end else if (clear || !contain) begin
      addr_open_q <= 1'b0;
    end else if (hold) begin
      addr_open_q <= drained_o;
    end else if (addr_take) begin
      addr_open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Wires
  // ===========================================================================

  logic          [      VCS-1:0] tag_avail;
  logic          [TAG_IDX_W-1:0] tag_index;
  logic          [          1:0] tag_gen;
  logic                          rd_tag_req;
  logic                          wr_tag_req;
  logic                          rd_tag_grant;
  logic                          wr_tag_grant;
  logic                          grant_wr_q;
  logic                          alloc;
  alloc_t                        alloc_info;
  alloc_t                        rd_alloc_info;
  alloc_t                        wr_alloc_info;

  logic          [      VCS-1:0] chunk_full;
  logic                          chunk_claim;
  vc_e                           chunk_claim_vc;
  vc_e                           chunk_vc;
  logic          [  CHUNK_W-1:0] chunk_slot;
  logic                          chunk_push;
  chunk_t                        chunk;
  logic                          chunk_garbage;
  logic                          chunk_link;
  logic          [  CHUNK_W-1:0] chunk_link_from;
  logic signed   [      VCS-1:0][CREDIT_W-1:0] credit;
  logic          [      VCS-1:0] admit;
  logic          [   RESV_W-1:0] admit_granules;

  vc_e                           walk_vc;
  logic                          walk_rd;
  logic          [  CHUNK_W-1:0] walk_slot;
  chunk_t                        walk_chunk;
  logic          [  CHUNK_W-1:0] walk_next;
  logic                          consume;
  logic          [  CHUNK_W-1:0] consume_slot;

  logic          [TAG_IDX_W-1:0] rd_index;
  logic                          rd_done;
  axi_resp_e                     rd_resp;
  logic                          rd_ones;
  logic                          rd_ordered;
  logic          [  CHUNK_W-1:0] rd_chunk_head;
  logic          [          7:0] rd_chunks;
  logic                          rd_taken;
  logic          [TAG_IDX_W-1:0] wr_index;
  logic                          wr_done;
  axi_resp_e                     wr_resp;
  logic                          wr_taken;

  logic                          rburst_valid;
  logic                          rburst_ready;
  rd_burst_t                     rburst;
  logic                          rentry_valid;
  logic                          rentry_ready;
  entry_ref_t                    rentry;
  logic          [      VCS-1:0] r_beat;
  vc_e                           b_vc;
  logic                          rd_vc_err;
  logic                          wr_vc_err;
  logic                          rd_vc1_held;
  logic                          wr_vc1_held;
  logic                          wr_vc1_take;

  logic                          wdone_valid;
  logic                          wdone_ready;
  wr_burst_t                     wdone;
  logic                          wentry_valid;
  logic                          wentry_ready;
  entry_ref_t                    wentry;

  logic                          rd_np_valid;
  logic                          rd_np_ready;
  tx_req_t                       rd_np;
  logic                          wr_np_valid;
  logic                          wr_np_ready;
  tx_req_t                       wr_np;
  logic                          p_valid;
  logic                          p_ready;
  tx_req_t                       p_req;
  logic                          p_left;
  logic                          pd_valid;
  logic                          pd_ready;
  payload_beat_t                 pd_beat;

  logic                          idle_table;
  logic                          vc1_open;
  hdr_log_t                      table_log;
  err_vec_t                      table_err;
  logic                          idle_rd;
  logic                          idle_wr;
  logic                          idle_rdata;
  logic                          idle_bresp;

  // ===========================================================================
  // Tag arbitration
  // ===========================================================================

  // Reads and non-posted writes take turns when both want a tag
  assign rd_tag_grant = rd_tag_req && (!wr_tag_req || !grant_wr_q);
  assign wr_tag_grant = wr_tag_req && !rd_tag_grant;
  assign alloc        = rd_tag_grant || wr_tag_grant;
  assign alloc_info   = wr_tag_grant ? wr_alloc_info : rd_alloc_info;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wr_q <= 1'b0;
    end else if (clear) begin
      grant_wr_q <= 1'b0;
    end else if (rd_tag_req && wr_tag_req) begin
      grant_wr_q <= !grant_wr_q;
    end
  end

  // The early check opens its record of a request one cycle after the tag
  // is taken, which keeps the grant off its write decode. No completion can
  // come back that fast.
  logic      open_valid_q;
  tag_open_t open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
    end else if (clear) begin
      open_valid_q <= 1'b0;
    end else begin
      open_valid_q <= alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    open_q.valid    <= 1'b0;
    open_q.vc       <= alloc_info.vc;
    open_q.index    <= tag_index;
    open_q.gen      <= cfg_q.tag10_en ? tag_gen : 2'b00;
    open_q.dws      <= (alloc_info.kind == KIND_DW_WR) ? '0 : CPL_DWS_W'(alloc_info.dw_count);
    open_q.granules <= CPL_GRAN_W'(alloc_info.resv);
  end

  always_comb begin
    tag_open_o       = open_q;
    tag_open_o.valid = open_valid_q;
  end

  // ===========================================================================
  // Read requests
  // ===========================================================================

  frp_ob_tracker_rd_req #(
      .VC0_GRANULES(CPL_RING_BYTES / GRANULE_BYTES),
      .VC1_GRANULES(CPL_RING1_BYTES / GRANULE_BYTES)
  ) u_rd_req (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_q),
      .clear_i         (clear),
      .contain_i       (contain),
      .dl_up_i         (dl_up_i),
      .hold_i          (hold),
      .tick_i          (tick_q),
      .vc1_state_i     (vc1_state_i),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_aruser    (s_axi_aruser),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .tag_avail_i     (tag_avail),
      .tag_index_i     (tag_index),
      .tag_gen_i       (tag_gen),
      .tag_req_o       (rd_tag_req),
      .tag_grant_i     (rd_tag_grant),
      .alloc_info_o    (rd_alloc_info),
      .credit_i        (credit),
      .admit_o         (admit),
      .admit_granules_o(admit_granules),
      .r_beat_i        (r_beat),
      .np_valid_o      (rd_np_valid),
      .np_ready_i      (rd_np_ready),
      .np_o            (rd_np),
      .burst_valid_o   (rburst_valid),
      .burst_ready_i   (rburst_ready),
      .burst_o         (rburst),
      .entry_valid_o   (rentry_valid),
      .entry_ready_i   (rentry_ready),
      .entry_o         (rentry),
      .vc_err_o        (rd_vc_err),
      .vc1_held_o      (rd_vc1_held),
      .idle_o          (idle_rd)
  );

  // ===========================================================================
  // Write requests
  // ===========================================================================

  frp_ob_tracker_wr_req u_wr_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_q),
      .clear_i      (clear),
      .contain_i    (contain),
      .dl_up_i      (dl_up_i),
      .hold_i       (hold),
      .mps_i        (tx_mps_i),
      .tick_i       (tick_q),
      .vc1_state_i  (vc1_state_i),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .tag_avail_i  (tag_avail[VC0]),
      .tag_index_i  (tag_index),
      .tag_gen_i    (tag_gen),
      .tag_req_o    (wr_tag_req),
      .tag_grant_i  (wr_tag_grant),
      .alloc_info_o (wr_alloc_info),
      .p_valid_o    (p_valid),
      .p_ready_i    (p_ready),
      .p_o          (p_req),
      .p_left_o     (p_left),
      .pd_valid_o   (pd_valid),
      .pd_ready_i   (pd_ready),
      .pd_o         (pd_beat),
      .np_valid_o   (wr_np_valid),
      .np_ready_i   (wr_np_ready),
      .np_o         (wr_np),
      .wdone_valid_o(wdone_valid),
      .wdone_ready_i(wdone_ready),
      .wdone_o      (wdone),
      .entry_valid_o(wentry_valid),
      .entry_ready_i(wentry_ready),
      .entry_o      (wentry),
      .discard_o    (discard_o),
      .vc_err_o     (wr_vc_err),
      .vc1_take_o   (wr_vc1_take),
      .vc1_held_o   (wr_vc1_held),
      .idle_o       (idle_wr)
  );

  // ===========================================================================
  // Transmit queue outputs
  // ===========================================================================

  // During containment the queued requests are dropped here and the
  // tracker answers them, so the outputs go quiet.
  logic np_pick_wr_q;
  logic np_pick_wr;

  assign np_pick_wr = wr_np_valid && (!rd_np_valid || np_pick_wr_q);

  // A request is taken by the ready of its own VC
  logic np_ready;
  logic p_vc_ready;

  assign np_ready   = ob_np_ready_i[ob_np_o.vc];
  assign p_vc_ready = ob_p_ready_i[p_req.vc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_pick_wr_q <= 1'b0;
    end else if (clear) begin
      np_pick_wr_q <= 1'b0;
    end else if (ob_np_valid_o && np_ready) begin
      np_pick_wr_q <= !np_pick_wr;
    end
  end

  assign ob_np_valid_o = (rd_np_valid || wr_np_valid) && !contain;
  assign ob_np_o       = np_pick_wr ? wr_np : rd_np;
  assign rd_np_ready   = contain || (!np_pick_wr && np_ready);
  assign wr_np_ready   = contain || (np_pick_wr && np_ready);

  assign ob_p_valid_o  = p_valid && !contain;
  assign ob_p_o        = p_req;
  assign p_ready       = contain || p_vc_ready;
  assign ob_pd_valid_o = pd_valid && !contain;
  assign ob_pd_o       = pd_beat;
  assign pd_ready      = contain || ob_pd_ready_i;

  // ===========================================================================
  // Tracker entries
  // ===========================================================================

  frp_ob_tracker_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_q),
      .clear_i          (clear),
      .contain_i        (contain),
      .tick_i           (tick_scan_q),
      .tag_avail_o      (tag_avail),
      .tag_index_o      (tag_index),
      .tag_gen_o        (tag_gen),
      .alloc_i          (alloc),
      .alloc_info_i     (alloc_info),
      .np_done_valid_i  (np_done_valid_i),
      .np_done_index_i  (np_done_index_i),
      .np_cancel_valid_o(np_cancel_valid_o),
      .np_cancel_index_o(np_cancel_index_o),
      .cq_valid_i       (cq_valid_i),
      .cq_ready_o       (cq_ready_o),
      .cq_i             (cq_i),
      .p_retired_i      (p_retired_i),
      .chunk_full_i     (chunk_full),
      .chunk_claim_o    (chunk_claim),
      .chunk_claim_vc_o (chunk_claim_vc),
      .chunk_vc_o       (chunk_vc),
      .chunk_slot_i     (chunk_slot),
      .chunk_push_o     (chunk_push),
      .chunk_o          (chunk),
      .chunk_garbage_o  (chunk_garbage),
      .chunk_link_o     (chunk_link),
      .chunk_link_from_o(chunk_link_from),
      .tag_close_o      (tag_close_o),
      .rd_index_i       (rd_index),
      .rd_done_o        (rd_done),
      .rd_resp_o        (rd_resp),
      .rd_ones_o        (rd_ones),
      .rd_ordered_o     (rd_ordered),
      .rd_chunk_head_o  (rd_chunk_head),
      .rd_chunks_o      (rd_chunks),
      .rd_taken_i       (rd_taken),
      .wr_index_i       (wr_index),
      .wr_done_o        (wr_done),
      .wr_resp_o        (wr_resp),
      .wr_taken_i       (wr_taken),
      .idle_o           (idle_table),
      .vc1_open_o       (vc1_open),
      .hdr_log_o        (table_log),
      .err_o            (table_err)
  );

  // ===========================================================================
  // Completion ring
  // ===========================================================================

  // One ring per VC. A completion's chunk goes to the ring of its VC, and the
  // R side walks the ring of the burst it serves.
  localparam int unsigned RING1_GRANULES = CPL_RING1_BYTES / GRANULE_BYTES;

  logic   [VCS-1:0][CHUNK_W-1:0] ring_slot;
  chunk_t [VCS-1:0]              ring_walk_chunk;
  logic   [VCS-1:0][CHUNK_W-1:0] ring_walk_next;

  assign chunk_slot = ring_slot[chunk_vc];
  assign walk_chunk = ring_walk_chunk[walk_vc];
  assign walk_next  = ring_walk_next[walk_vc];

  frp_ob_tracker_ring #(
      .RING_GRANULES(CPL_RING_BYTES / GRANULE_BYTES)
  ) u_ring (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .claim_i         (chunk_claim && (chunk_claim_vc == VC0)),
      .push_i          (chunk_push && (chunk_vc == VC0)),
      .chunk_i         (chunk),
      .garbage_i       (chunk_garbage),
      .link_i          (chunk_link && (chunk_vc == VC0)),
      .link_from_i     (chunk_link_from),
      .slot_o          (ring_slot[VC0]),
      .full_o          (chunk_full[VC0]),
      .admit_i         (admit[VC0]),
      .admit_granules_i(admit_granules),
      .resv_return_i   (resv_return_i[VC0]),
      .credit_o        (credit[VC0]),
      .walk_rd_i       (walk_rd && (walk_vc == VC0)),
      .walk_slot_i     (walk_slot),
      .walk_chunk_o    (ring_walk_chunk[VC0]),
      .walk_next_o     (ring_walk_next[VC0]),
      .consume_i       (consume && (walk_vc == VC0)),
      .consume_slot_i  (consume_slot),
      .release_o       (ring_release_o[VC0])
  );

  frp_ob_tracker_ring #(
      .RING_GRANULES(RING1_GRANULES),
      .CHUNK_SLOTS  (RING1_GRANULES)
  ) u_ring1 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .claim_i         (chunk_claim && (chunk_claim_vc == VC1)),
      .push_i          (chunk_push && (chunk_vc == VC1)),
      .chunk_i         (chunk),
      .garbage_i       (chunk_garbage),
      .link_i          (chunk_link && (chunk_vc == VC1)),
      .link_from_i     (chunk_link_from),
      .slot_o          (ring_slot[VC1]),
      .full_o          (chunk_full[VC1]),
      .admit_i         (admit[VC1]),
      .admit_granules_i(admit_granules),
      .resv_return_i   (resv_return_i[VC1]),
      .credit_o        (credit[VC1]),
      .walk_rd_i       (walk_rd && (walk_vc == VC1)),
      .walk_slot_i     (walk_slot),
      .walk_chunk_o    (ring_walk_chunk[VC1]),
      .walk_next_o     (ring_walk_next[VC1]),
      .consume_i       (consume && (walk_vc == VC1)),
      .consume_slot_i  (consume_slot),
      .release_o       (ring_release_o[VC1])
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  frp_ob_tracker_rdata u_rdata (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .contain_i        (contain),
      .burst_valid_i    (rburst_valid),
      .burst_ready_o    (rburst_ready),
      .burst_i          (rburst),
      .entry_valid_i    (rentry_valid),
      .entry_ready_o    (rentry_ready),
      .entry_i          (rentry),
      .alloc_i          (rd_tag_grant),
      .alloc_index_i    (tag_index),
      .alloc_dw_count_i (rd_alloc_info.dw_count),
      .vc_cfg_i         (cfg_q.vc),
      .rd_index_o       (rd_index),
      .rd_done_i        (rd_done),
      .rd_resp_i        (rd_resp),
      .rd_ones_i        (rd_ones),
      .rd_ordered_i     (rd_ordered),
      .rd_chunk_head_i  (rd_chunk_head),
      .rd_chunks_i      (rd_chunks),
      .rd_taken_o       (rd_taken),
      .walk_vc_o        (walk_vc),
      .walk_rd_o        (walk_rd),
      .walk_slot_o      (walk_slot),
      .walk_chunk_i     (walk_chunk),
      .walk_next_i      (walk_next),
      .consume_o        (consume),
      .consume_slot_o   (consume_slot),
      .ring_rd_o        (ring_rd_o),
      .ring_rd_vc_o     (ring_rd_vc_o),
      .ring_rd_granule_o(ring_rd_granule_o),
      .ring_rd_data_i   (ring_rd_data_i),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .r_beat_o         (r_beat),
      .idle_o           (idle_rdata)
  );

  // ===========================================================================
  // Write responses
  // ===========================================================================

  frp_ob_tracker_bresp u_bresp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .wdone_valid_i  (wdone_valid),
      .wdone_ready_o  (wdone_ready),
      .wdone_i        (wdone),
      .entry_valid_i  (wentry_valid),
      .entry_ready_o  (wentry_ready),
      .entry_i        (wentry),
      .posted_accept_i(p_left),
      .wr_index_o     (wr_index),
      .wr_done_i      (wr_done),
      .wr_resp_i      (wr_resp),
      .wr_taken_o     (wr_taken),
      .s_axi_bid      (s_axi_bid),
      .b_vc_o         (b_vc),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .idle_o         (idle_bresp)
  );

  // Bus attributes have no PCIe meaning here, and a discarded request is
  // freed like one that left
  logic axi_unused;

  assign axi_unused = ^{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_arlock, s_axi_arcache,
                        s_axi_arprot, np_done_discard_i};

  assign drained_o = idle_table && idle_rd && idle_wr && idle_rdata && idle_bresp;

  // ===========================================================================
  // VC1 idle
  // ===========================================================================

  // VC1 bursts past the decode, until the last R beat or the B. Every VC1
  // entry belongs to such a burst, and bursts in the decode registers are
  // added from their own flags.
  localparam int unsigned VC1_COUNT_W = $clog2(RBURSTS + 1) + 1;

  logic [VC1_COUNT_W-1:0] vc1_reads_q;
  logic [VC1_COUNT_W-1:0] vc1_writes_q;
  logic                   vc1_read_in;
  logic                   vc1_read_out;
  logic                   vc1_write_out;

  assign vc1_read_in   = rburst_valid && (rburst.vc == VC1);
  assign vc1_read_out  = r_beat[VC1] && s_axi_rlast;
  assign vc1_write_out = s_axi_bvalid && s_axi_bready && (b_vc == VC1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_reads_q  <= '0;
      vc1_writes_q <= '0;
    end else if (clear) begin
      vc1_reads_q  <= '0;
      vc1_writes_q <= '0;
    end else begin
      vc1_reads_q  <= vc1_reads_q + VC1_COUNT_W'(vc1_read_in) - VC1_COUNT_W'(vc1_read_out);
      vc1_writes_q <= vc1_writes_q + VC1_COUNT_W'(wr_vc1_take) - VC1_COUNT_W'(vc1_write_out);
    end
  end

  assign vc1_idle_o = (vc1_reads_q == '0) && (vc1_writes_q == '0) && !rd_vc1_held && !wr_vc1_held;

  // ===========================================================================
  // Completion errors
  // ===========================================================================

  // Up to five stray completions end in one beat, and the completion stage
  // can find one more in the same cycle. Each one must count, so they are
  // held in a count and reported one pulse per cycle.
  localparam int unsigned UNEXP_W = 16;

  logic [UNEXP_W-1:0] unexp_q;
  logic [UNEXP_W-1:0] unexp_sum;
  logic               unexp_pulse;

  assign unexp_pulse = (unexp_q != '0);
  assign unexp_sum   = unexp_q + UNEXP_W'(cpl_stray_i) + UNEXP_W'(table_err[ERR_UNEXP_CPL]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unexp_q <= '0;
    end else if (clear) begin
      unexp_q <= '0;
    end else if (unexp_sum < unexp_q) begin
      unexp_q <= '1;
    end else begin
      unexp_q <= unexp_sum - UNEXP_W'(unexp_pulse);
    end
  end

  // An unmapped TC can be found on both channels in one cycle, and both
  // channels together can find more than one a cycle for a while, so the
  // count saturates like the one above.
  logic [UNEXP_W-1:0] unmapped_q;
  logic [UNEXP_W-1:0] unmapped_sum;
  logic               unmapped_pulse;

  assign unmapped_pulse = (unmapped_q != '0);
  assign unmapped_sum   = unmapped_q + UNEXP_W'(rd_vc_err) + UNEXP_W'(wr_vc_err);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unmapped_q <= '0;
    end else if (clear) begin
      unmapped_q <= '0;
    end else if (unmapped_sum < unmapped_q) begin
      unmapped_q <= '1;
    end else begin
      unmapped_q <= unmapped_sum - UNEXP_W'(unmapped_pulse);
    end
  end

  always_comb begin
    err_o                  = table_err;
    err_o[ERR_UNEXP_CPL]   = unexp_pulse;
    err_o[ERR_VC_UNMAPPED] = unmapped_pulse;
  end

  // The completion stage's own log comes first in the rare cycle both have one
  always_comb begin
    hdr_log_o = table_log.valid ? table_log : cpl_log_i;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_one_grant, !(rd_tag_grant && wr_tag_grant))
  `FRP_ASSERT(a_grant_avail, alloc |-> tag_avail[VC1])
  `FRP_ASSERT(a_grant_vc0_share, wr_tag_grant |-> tag_avail[VC0])
  `FRP_ASSERT(
      a_np_hold,
      (ob_np_valid_o && !np_ready && !ctm_i.active) |=> (ob_np_valid_o || ctm_i.active || !dl_up_i))
  `FRP_ASSERT(
      a_p_hold,
      (ob_p_valid_o && !p_vc_ready && !ctm_i.active) |=> (ob_p_valid_o || ctm_i.active || !dl_up_i))
  `FRP_ASSERT(a_vc1_reads_count, !((vc1_reads_q == '0) && vc1_read_out && !vc1_read_in))
  `FRP_ASSERT(a_vc1_writes_count, !((vc1_writes_q == '0) && vc1_write_out && !wr_vc1_take))
  // Every VC1 entry without its outcome belongs to a counted burst. During
  // containment the R side answers bursts whose entries stay open until the
  // clear.
  `FRP_ASSERT(a_vc1_idle_entries, (vc1_idle_o && !contain) |-> !vc1_open)
  // TC0 is always VC0, and I/O and configuration requests are TC0 on VC0
  hdr_dw0_t p_dw0;
  hdr_dw0_t np_dw0;

  assign p_dw0  = frp_hdr_dw0(ob_p_o.hdr);
  assign np_dw0 = frp_hdr_dw0(ob_np_o.hdr);

  logic dw0_unused;

  assign dw0_unused = ^{p_dw0, np_dw0};

  `FRP_ASSERT(a_p_tc0_vc0, (ob_p_valid_o && (p_dw0.tc == '0)) |-> (ob_p_o.vc == VC0))
  `FRP_ASSERT(a_np_tc0_vc0, (ob_np_valid_o && (np_dw0.tc == '0)) |-> (ob_np_o.vc == VC0))
  `FRP_ASSERT(a_np_dw_tc0, (ob_np_valid_o && (np_dw0.kind != TYPE_MEM)) |-> (np_dw0.tc == '0))
  `FRP_ASSERT(a_np_write_vc0, wr_np_valid |-> (wr_np.vc == VC0))
  // Address hold during containment
  `FRP_ASSERT(a_ctm_hold, (ctm_i.active && !addr_open_q) |-> !(s_axi_awready || s_axi_arready))
  `FRP_ASSERT(a_ctm_hold_entry, $rose(ctm_i.active) |-> !addr_open_q)
  `FRP_ASSERT(a_ctm_open_drained, (ctm_i.active && !addr_open_q && !drained_o) |=> !addr_open_q)
  `FRP_ASSERT(a_ctm_one_take, (ctm_i.active && addr_take) |=> !(s_axi_awready || s_axi_arready))
  `FRP_ASSERT(a_ctm_no_take_drained, addr_take |-> !drained_o)
  `FRP_ASSERT(a_tick_copy, tick_scan_q == tick_q)
  `FRP_ASSERT_KNOWN(a_ctm_known, ctm_i)
  `FRP_ASSERT_KNOWN(a_dl_up_known, dl_up_i)

endmodule
