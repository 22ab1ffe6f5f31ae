// =============================================================================
// frp_rx_buf.sv : receive posted, non-posted and completion queues
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
#(
    parameter int unsigned PQ_HDRS         = frp_pkg::PQ_HDRS,
    parameter int unsigned PQ_BYTES        = frp_pkg::PQ_BYTES,
    parameter int unsigned NPQ_HDRS        = frp_pkg::NPQ_HDRS,
    parameter int unsigned CPLQ_HDRS       = frp_pkg::CPLQ_HDRS,
    parameter int unsigned CPL_RING_BYTES  = frp_pkg::CPL_RING_BYTES,
    parameter int unsigned PQ1_HDRS        = frp_pkg::PQ1_HDRS,
    parameter int unsigned PQ1_BYTES       = frp_pkg::PQ1_BYTES,
    parameter int unsigned NPQ1_HDRS       = frp_pkg::NPQ1_HDRS,
    parameter int unsigned CPL_RING1_BYTES = frp_pkg::CPL_RING1_BYTES
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the UpdateFC interval, the root ID, the tag mode and the map are used
    input  frp_cfg_t                                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctm_t                                          ctm_i,
    input  logic                                          dl_up_i,
    input  vc_state_e                                     vc1_state_i,
    input  rx_tlp_beat_t                                  rx_tlp_i,
    input  rx_chk_beat_t                                  rx_chk_i,
    output logic          [     VCS-1:0]                  pq_valid_o,
    input  logic          [     VCS-1:0]                  pq_ready_i,
    output rx_req_t       [     VCS-1:0]                  pq_o,
    output logic          [     VCS-1:0]                  pqd_valid_o,
    input  logic          [     VCS-1:0]                  pqd_ready_i,
    output payload_beat_t [     VCS-1:0]                  pqd_o,
    output logic          [     VCS-1:0]                  npq_valid_o,
    input  logic          [     VCS-1:0]                  npq_ready_i,
    output rx_req_t       [     VCS-1:0]                  npq_o,
    output logic                                          cq_valid_o,
    input  logic                                          cq_ready_i,
    output rx_cpl_t                                       cq_o,
    input  logic                                          ring_rd_i,
    input  vc_e                                           ring_rd_vc_i,
    input  logic          [RING_PTR_W-2:0]                ring_rd_granule_i,
    output logic          [    BEAT_W-1:0]                ring_rd_data_o,
    input  logic          [     VCS-1:0][RING_PTR_W-1:0]  ring_release_i,
    input  tag_open_t                                     tag_open_i,
    input  tag_close_t                                    tag_close_i,
    output logic          [     VCS-1:0][  CPL_GRAN_W:0]  resv_return_o,
    output cpl_stray_t                                    cpl_stray_o,
    output hdr_log_t                                      cpl_log_o,
    output logic          [     VCS-1:0][  FC_TYPES-1:0]  updfc_req_o,
    output fc_credit_t    [     VCS-1:0][  FC_TYPES-1:0]  updfc_credit_o,
    input  logic          [     VCS-1:0][  FC_TYPES-1:0]  updfc_sent_i,
    output logic                                          vc1_idle_o,
    output logic                                          drained_o,
    output discard_t                                      discard_o,
    output err_cnt_t                                      err_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // The sizes below replace those of the packages. Pointer and struct widths
  // stay those of the full size, and a smaller ring uses their low bits.
  localparam int unsigned RING_GRANULES = CPL_RING_BYTES / GRANULE_BYTES;
  localparam int unsigned RING1_GRANULES = CPL_RING1_BYTES / GRANULE_BYTES;

  function automatic int unsigned size_max(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  localparam int unsigned HQ_HDRS = size_max(size_max(PQ_HDRS, NPQ_HDRS),
                                             size_max(PQ1_HDRS, NPQ1_HDRS));
  localparam int unsigned HQ_CNT_W = $clog2(HQ_HDRS) + 1;
  localparam int unsigned CQ_CNT_W = $clog2(CPLQ_HDRS) + 1;

  // Refused sizes. Stamp ageing counts on PQ_HDRS + 2 within a sixteenth of
  // the stamp range, the ring must take the largest reservation of one read,
  // and the header queue keeps one header per RCB of the ring as at full size.
  if (PQ_HDRS != 2 ** $clog2(PQ_HDRS) || PQ_HDRS < 16 || PQ_HDRS > 64) begin : g_bad_pq_hdrs
    $error("frp_rx_buf: PQ_HDRS %0d is not a power of two from 16 to 64", PQ_HDRS);
  end
  if (NPQ_HDRS != 2 ** $clog2(NPQ_HDRS) || NPQ_HDRS < 16 || NPQ_HDRS > 64) begin : g_bad_npq_hdrs
    $error("frp_rx_buf: NPQ_HDRS %0d is not a power of two from 16 to 64", NPQ_HDRS);
  end
  if (PQ_HDRS + 2 > 2 ** (STAMP_W - 4)) begin : g_bad_stamp_range
    $error("frp_rx_buf: PQ_HDRS %0d is too deep for %0d-bit stamps", PQ_HDRS, STAMP_W);
  end
  if (PQ_BYTES != 2 ** $clog2(PQ_BYTES) || PQ_BYTES < MPS_BYTES
      || PQ_BYTES > frp_pkg::PQ_BYTES) begin : g_bad_pq_bytes
    $error("frp_rx_buf: PQ_BYTES %0d is not a power of two from %0d to %0d", PQ_BYTES,
           MPS_BYTES, frp_pkg::PQ_BYTES);
  end
  if (CPL_RING_BYTES != 2 ** $clog2(CPL_RING_BYTES) || RING_GRANULES < 2 ** CPL_GRAN_W
      || CPL_RING_BYTES > frp_pkg::CPL_RING_BYTES) begin : g_bad_ring_bytes
    $error("frp_rx_buf: CPL_RING_BYTES %0d is not a power of two from %0d to %0d",
           CPL_RING_BYTES, GRANULE_BYTES * 2 ** CPL_GRAN_W, frp_pkg::CPL_RING_BYTES);
  end
  // No credit covers the completion headers, and small completions of short
  // reads arrive faster than the tracker takes them, whatever the ring's size.
  // The full depth holds the worst burst, so no size goes below it.
  if (CPLQ_HDRS < frp_pkg::CPLQ_HDRS || CPLQ_HDRS > 1024) begin : g_bad_cplq_hdrs
    $error("frp_rx_buf: CPLQ_HDRS %0d is outside %0d to 1024", CPLQ_HDRS, frp_pkg::CPLQ_HDRS);
  end

  // VC1 sizes. Its payload rings are in their own register-file tiles, which
  // are 64 rows deep, so neither ring goes below 64 rows of 128 bytes.
  localparam int unsigned TILE_BYTES = 64 * BEAT_BYTES;

  if (PQ1_HDRS != 2 ** $clog2(PQ1_HDRS) || PQ1_HDRS < 16 || PQ1_HDRS > 64) begin : g_bad_pq1_hdrs
    $error("frp_rx_buf: PQ1_HDRS %0d is not a power of two from 16 to 64", PQ1_HDRS);
  end
  if (NPQ1_HDRS != 2 ** $clog2(NPQ1_HDRS) || NPQ1_HDRS < 16 || NPQ1_HDRS > 64)
  begin : g_bad_npq1_hdrs
    $error("frp_rx_buf: NPQ1_HDRS %0d is not a power of two from 16 to 64", NPQ1_HDRS);
  end
  if (PQ1_BYTES != 2 ** $clog2(PQ1_BYTES) || PQ1_BYTES < TILE_BYTES
      || PQ1_BYTES > frp_pkg::PQ_BYTES) begin : g_bad_pq1_bytes
    $error("frp_rx_buf: PQ1_BYTES %0d is not a power of two from %0d to %0d", PQ1_BYTES,
           TILE_BYTES, frp_pkg::PQ_BYTES);
  end
  if (CPL_RING1_BYTES != 2 ** $clog2(CPL_RING1_BYTES) || RING1_GRANULES < 2 ** CPL_GRAN_W
      || CPL_RING1_BYTES < TILE_BYTES || CPL_RING1_BYTES > frp_pkg::CPL_RING_BYTES)
  begin : g_bad_ring1_bytes
    $error("frp_rx_buf: CPL_RING1_BYTES %0d is not a power of two from %0d to %0d",
           CPL_RING1_BYTES, size_max(TILE_BYTES, GRANULE_BYTES * 2 ** CPL_GRAN_W),
           frp_pkg::CPL_RING_BYTES);
  end

  logic clear;
  logic vc1_off;

  assign clear   = ctm_i.clear;
  assign vc1_off = (vc1_state_i == VC_OFF);

  // ===========================================================================
  // Early completion check
  // ===========================================================================

  logic     [VCS-1:0][RX_SLOTS-1:0]   cpl_pass;
  hdr_log_t                           stray_log;
  logic     [RX_SLOTS-1:0][HDR_W-1:0] front_hdr;

  frp_rx_buf_cpl_check u_cpl_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .block_i      (ctm_i.active),
      .tag10_i      (cfg_i.tag10_en),
      .root_id_i    (cfg_i.root_id),
      .vc_cfg_i     (cfg_i.vc),
      .rx_tlp_i     (rx_tlp_i),
      .rx_chk_i     (rx_chk_i),
      .tag_open_i   (tag_open_i),
      .tag_close_i  (tag_close_i),
      .beat_hdr_i   (front_hdr),
      .pass_o       (cpl_pass),
      .resv_return_o(resv_return_o),
      .stray_count_o(cpl_stray_o),
      .stray_log_o  (stray_log)
  );

  // ===========================================================================
  // Per-VC storage
  // ===========================================================================

  // Each VC has its own front, commit, payload rings, header queues, payload
  // reader and credits. Only the completion header queue is shared.
  tlp_end_t [VCS-1:0][RX_SLOTS-1:0]                cq_end;
  logic     [VCS-1:0][RX_SLOTS-1:0]                overflow;
  logic     [VCS-1:0][RX_SLOTS-1:0]                refused;
  logic     [VCS-1:0][  PUSH_W-1:0]                cq_push;
  logic     [VCS-1:0][RX_SLOTS-1:0]                cq_take;
  rx_cpl_t  [VCS-1:0][RX_SLOTS-1:0]                cq_entry;
  logic     [VCS-1:0][ STAMP_W-1:0]                p_count;
  logic     [VCS-1:0][DISCARD_W-1:0]               discard_d;
  logic     [VCS-1:0]                              held;
  /* verilator lint_off UNUSEDSIGNAL */  // read for VC1 only
  logic     [VCS-1:0]                              credit_full;
  logic     [VCS-1:0][RX_SLOTS-1:0][HDR_W-1:0]     vc_front_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [VCS-1:0]                              posted_full;
  logic     [  PUSH_W-1:0]                         cq_base;
  logic     [CQ_CNT_W-1:0]                         cq_count;
  logic     [VCS-1:0][BEAT_W-1:0]                  c_rd_data;

  assign front_hdr = vc_front_hdr[VC0];

  for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
    localparam vc_e         V_VC         = vc_e'(vc);
    localparam int unsigned V_PQ_HDRS    = (vc == 0) ? PQ_HDRS : PQ1_HDRS;
    localparam int unsigned V_PQ_BYTES   = (vc == 0) ? PQ_BYTES : PQ1_BYTES;
    localparam int unsigned V_NPQ_HDRS   = (vc == 0) ? NPQ_HDRS : NPQ1_HDRS;
    localparam int unsigned V_RING_BYTES = (vc == 0) ? CPL_RING_BYTES : CPL_RING1_BYTES;
    localparam int unsigned P_ROWS       = V_PQ_BYTES / BEAT_BYTES;
    localparam int unsigned C_ROWS       = V_RING_BYTES / BEAT_BYTES;
    localparam int unsigned P_DWA_W      = $clog2(P_ROWS) + POS_W;
    localparam int unsigned C_DWA_W      = $clog2(C_ROWS) + POS_W;

    // VC1 credit state is held at reset while VC1 is off, and its UpdateFCs
    // wait for VC_READY. Its receive side is open from the start of its
    // FC_INIT1, so a TLP taken in VC_INIT1 or VC_INIT2 is counted as in
    // VC_READY.
    logic credit_clear;
    logic credit_up;

    if (vc == 0) begin : g_vc0_state
      assign credit_clear = clear;
      assign credit_up    = dl_up_i;
    end else begin : g_vc1_state
      assign credit_clear = clear || vc1_off;
      assign credit_up    = dl_up_i && (vc1_state_i == VC_READY);
    end

    // =========================================================================
    // Framing, payload runs and allocation
    // =========================================================================

    logic                       beat_valid;
    logic        [  BEAT_W-1:0] beat_data;
    seg_t        [    SEGS-1:0] seg;
    tlp_end_t    [RX_SLOTS-1:0] tlp_end;
    logic                       open_start;
    logic        [   SEG_W-1:0] open_seg;
    rcv_credit_t                rcv;
    logic                       rewind_p;
    logic        [ P_PTR_W-1:0] rewind_p_ptr;
    logic                       rewind_c;
    logic        [ C_PTR_W-1:0] rewind_c_ptr;

    frp_rx_buf_front #(
        .VC(V_VC)
    ) u_front (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear),
        .block_i       (ctm_i.active),
        .rx_chk_i      (rx_chk_i),
        .cpl_pass_i    (cpl_pass[vc]),
        .rewind_p_i    (rewind_p),
        .rewind_p_ptr_i(rewind_p_ptr),
        .rewind_c_i    (rewind_c),
        .rewind_c_ptr_i(rewind_c_ptr),
        .valid_o       (beat_valid),
        .data_o        (beat_data),
        .seg_o         (seg),
        .end_o         (tlp_end),
        .open_start_o  (open_start),
        .open_seg_o    (open_seg),
        .rcv_o         (rcv),
        .hdr_o         (vc_front_hdr[vc])
    );

    assign cq_end[vc] = tlp_end;

    // =========================================================================
    // Room, credit and commit
    // =========================================================================

    logic       [ HQ_CNT_W-1:0]      pq_count;
    logic       [ HQ_CNT_W-1:0]      npq_count;
    fc_credit_t [          1:0]      available;
    logic       [  P_PTR_W-1:0]      p_free_ptr_q;
    logic       [     SEGS-1:0]      seg_fit;
    logic       [ RX_SLOTS-1:0]      pq_take;
    logic       [ RX_SLOTS-1:0]      npq_take;
    logic       [ RX_SLOTS-1:0]      job_take;
    rx_req_t    [ RX_SLOTS-1:0]      pq_entry;
    rx_req_t    [ RX_SLOTS-1:0]      npq_entry;
    job_t       [ RX_SLOTS-1:0]      job_entry;
    logic       [ RX_SLOTS-1:0]      drop;
    logic       [ RX_SLOTS-1:0][1:0] fc_index;
    logic       [   PUSH_W-1:0]      v_cq_base;
    logic                            v_cq_stop;

    if (vc == 0) begin : g_cq_first
      assign v_cq_base = '0;
      assign v_cq_stop = 1'b0;
    end else begin : g_cq_behind
      assign v_cq_base = cq_base;
      assign v_cq_stop = |refused[VC0];
    end

    frp_rx_buf_commit #(
        .PQ_HDRS       (V_PQ_HDRS),
        .PQ_BYTES      (V_PQ_BYTES),
        .NPQ_HDRS      (V_NPQ_HDRS),
        .CPLQ_HDRS     (CPLQ_HDRS),
        .CPL_RING_BYTES(V_RING_BYTES),
        .HQ_CNT_W      (HQ_CNT_W),
        .CQ_CNT_W      (CQ_CNT_W),
        .VC            (V_VC)
    ) u_commit (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear),
        .seg_i         (seg),
        .tlp_end_i     (tlp_end),
        .open_start_i  (open_start),
        .open_seg_i    (open_seg),
        .p_free_ptr_i  (p_free_ptr_q),
        .ring_release_i(ring_release_i[vc]),
        .available_i   (available),
        .pq_count_i    (pq_count),
        .npq_count_i   (npq_count),
        .cq_count_i    (cq_count),
        .cq_base_i     (v_cq_base),
        .cq_stop_i     (v_cq_stop),
        .seg_fit_o     (seg_fit),
        .pq_take_o     (pq_take),
        .npq_take_o    (npq_take),
        .job_take_o    (job_take),
        .cq_push_o     (cq_push[vc]),
        .cq_take_o     (cq_take[vc]),
        .pq_entry_o    (pq_entry),
        .npq_entry_o   (npq_entry),
        .cq_entry_o    (cq_entry[vc]),
        .job_entry_o   (job_entry),
        .p_count_o     (p_count[vc]),
        .discard_next_o(discard_d[vc]),
        .overflow_o    (overflow[vc]),
        .refused_o     (refused[vc]),
        .drop_o        (drop),
        .fc_index_o    (fc_index),
        .rewind_p_o    (rewind_p),
        .rewind_p_ptr_o(rewind_p_ptr),
        .rewind_c_o    (rewind_c),
        .rewind_c_ptr_o(rewind_c_ptr)
    );

    // =========================================================================
    // Payload stores
    // =========================================================================

    logic [SEGS-1:0]              p_wr_seg;
    logic [SEGS-1:0]              c_wr_seg;
    logic [SEGS-1:0][  POS_W-1:0] seg_lo;
    logic [SEGS-1:0][  POS_W-1:0] seg_hi;
    logic [SEGS-1:0][P_DWA_W-1:0] p_dst;
    logic [SEGS-1:0][C_DWA_W-1:0] c_dst;

    always_comb begin
      for (int unsigned index = 0; index < SEGS; index++) begin
        p_wr_seg[index] = seg[index].valid && (seg[index].ring == RING_P) && seg_fit[index];
        c_wr_seg[index] = seg[index].valid && (seg[index].ring == RING_CPL) && seg_fit[index];
        seg_lo[index]   = seg[index].lo;
        seg_hi[index]   = seg[index].hi;
        p_dst[index]    = seg[index].dst[P_DWA_W-1:0];
        c_dst[index]    = seg[index].dst[C_DWA_W-1:0];
      end
    end

    // No write past the oldest unread granule of either ring
    localparam int unsigned P_FIT_W = $clog2(V_PQ_BYTES / GRANULE_BYTES) + 1;
    localparam int unsigned C_FIT_W = $clog2(V_RING_BYTES / GRANULE_BYTES) + 1;

    for (genvar index = 0; index < SEGS; index++) begin : g_write_check
      logic [P_FIT_W-1:0] p_used;
      logic [C_FIT_W-1:0] c_used;

      assign p_used = P_FIT_W'(P_PTR_W'(seg[index].tail) - p_free_ptr_q);
      assign c_used = C_FIT_W'(seg[index].tail - ring_release_i[vc]);

      `FRP_ASSERT(a_rxb_p_write_free,
                  p_wr_seg[index] |-> (32'(p_used) <= V_PQ_BYTES / GRANULE_BYTES))
      `FRP_ASSERT(a_rxb_c_write_free,
                  c_wr_seg[index] |-> (32'(c_used) <= V_RING_BYTES / GRANULE_BYTES))
    end

    logic               p_rd;
    logic [P_PTR_W-2:0] p_rd_granule;
    logic [ BEAT_W-1:0] p_rd_data;

    frp_rx_buf_ring #(
        .ROWS(P_ROWS),
        .SEGS(SEGS)
    ) u_p_ring (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_data_i   (beat_data),
        .wr_seg_i    (p_wr_seg),
        .wr_lo_i     (seg_lo),
        .wr_hi_i     (seg_hi),
        .wr_dst_i    (p_dst),
        .rd_i        (p_rd),
        .rd_granule_i(p_rd_granule[P_DWA_W-3:0]),
        .rd_data_o   (p_rd_data)
    );

    frp_rx_buf_ring #(
        .ROWS(C_ROWS),
        .SEGS(SEGS)
    ) u_c_ring (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .wr_data_i   (beat_data),
        .wr_seg_i    (c_wr_seg),
        .wr_lo_i     (seg_lo),
        .wr_hi_i     (seg_hi),
        .wr_dst_i    (c_dst),
        .rd_i        (ring_rd_i && (ring_rd_vc_i == V_VC)),
        .rd_granule_i(ring_rd_granule_i[C_DWA_W-3:0]),
        .rd_data_o   (c_rd_data[vc])
    );

    // =========================================================================
    // Posted queue and payload
    // =========================================================================

    logic pq_head_valid;
    logic job_valid;
    logic job_ready;
    job_t job;
    logic p_done;
    job_t p_done_job;
    logic pread_busy;
    logic [HQ_CNT_W-1:0] job_count;
    /* verilator lint_off UNUSEDSIGNAL */
    rx_req_t pq_peek_unused;
    job_t job_peek_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    frp_rx_buf_hdrq #(
        .WIDTH($bits(rx_req_t)),
        .DEPTH(V_PQ_HDRS),
        .CNT_W(HQ_CNT_W)
    ) u_pq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .flush_i     (ctm_i.active),
        .push_valid_i(pq_take),
        .push_data_i (pq_entry),
        .out_valid_o (pq_head_valid),
        .out_ready_i (pq_ready_i[vc] && !ctm_i.active),
        .out_data_o  (pq_o[vc]),
        .count_o     (pq_count),
        .peek_i      ('0),
        .peek_o      (pq_peek_unused)
    );

    assign pq_valid_o[vc] = pq_head_valid && !ctm_i.active;

    frp_rx_buf_hdrq #(
        .WIDTH($bits(job_t)),
        .DEPTH(V_PQ_HDRS),
        .CNT_W(HQ_CNT_W)
    ) u_job (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .flush_i     (ctm_i.active),
        .push_valid_i(job_take),
        .push_data_i (job_entry),
        .out_valid_o (job_valid),
        .out_ready_i (job_ready && !ctm_i.active),
        .out_data_o  (job),
        .count_o     (job_count),
        .peek_i      ('0),
        .peek_o      (job_peek_unused)
    );

    frp_rx_buf_pread u_pread (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .job_valid_i (job_valid && !ctm_i.active),
        .job_ready_o (job_ready),
        .job_i       (job),
        .rd_o        (p_rd),
        .rd_granule_o(p_rd_granule),
        .rd_data_i   (p_rd_data),
        .done_o      (p_done),
        .done_job_o  (p_done_job),
        .pqd_valid_o (pqd_valid_o[vc]),
        .pqd_ready_i (pqd_ready_i[vc]),
        .pqd_o       (pqd_o[vc]),
        .busy_o      (pread_busy)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p_free_ptr_q <= '0;
      end else if (clear) begin
        p_free_ptr_q <= '0;
      end else if (p_done) begin
        p_free_ptr_q <= p_done_job.base + P_PTR_W'(p_done_job.granules);
      end
    end

    // =========================================================================
    // Non-posted queue
    // =========================================================================

    // The bridge reads no request in containment, so the non-posted queue is
    // emptied here like the posted one.
    logic                             npq_head_valid;
    rx_req_t                          npq_head;
    /* verilator lint_off UNUSEDSIGNAL */  // only the stamp is read
    rx_req_t                          npq_peek;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    [$clog2(V_NPQ_HDRS)-1:0] np_peek_index;

    frp_rx_buf_hdrq #(
        .WIDTH($bits(rx_req_t)),
        .DEPTH(V_NPQ_HDRS),
        .CNT_W(HQ_CNT_W)
    ) u_npq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .flush_i     (ctm_i.active),
        .push_valid_i(npq_take),
        .push_data_i (npq_entry),
        .out_valid_o (npq_head_valid),
        .out_ready_i (npq_ready_i[vc] && !ctm_i.active),
        .out_data_o  (npq_head),
        .count_o     (npq_count),
        .peek_i      (np_peek_index),
        .peek_o      (npq_peek)
    );

    assign npq_valid_o[vc] = npq_head_valid && !ctm_i.active;

    frp_rx_buf_np_age #(
        .DEPTH(V_NPQ_HDRS),
        .CNT_W(HQ_CNT_W)
    ) u_np_age (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .flush_i     (ctm_i.active),
        .p_count_i   (p_count[vc]),
        .npq_count_i (npq_count),
        .npq_valid_i (npq_valid_o[vc]),
        .npq_ready_i (npq_ready_i[vc]),
        .peek_stamp_i(npq_peek.stamp),
        .npq_head_i  (npq_head),
        .peek_index_o(np_peek_index),
        .npq_o       (npq_o[vc])
    );

    // =========================================================================
    // Credits
    // =========================================================================

    logic [RX_SLOTS-1:0][GCNT_W-1:0] end_granules;

    always_comb begin
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        end_granules[slot] = tlp_end[slot].granules;
      end
    end

    frp_rx_buf_credit #(
        .PQ_HDRS (V_PQ_HDRS),
        .PQ_BYTES(V_PQ_BYTES),
        .NPQ_HDRS(V_NPQ_HDRS)
    ) u_credit (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (credit_clear),
        .dl_up_i        (credit_up),
        .interval_i     (cfg_i.updfc_interval),
        .rcv_i          (rcv),
        .drop_i         (drop),
        .fc_index_i     (fc_index),
        .end_granules_i (end_granules),
        .pq_valid_i     (pq_valid_o[vc]),
        .pq_ready_i     (pq_ready_i[vc]),
        .pq_hdr_i       (pq_o[vc].hdr),
        .npq_valid_i    (npq_valid_o[vc]),
        .npq_ready_i    (npq_ready_i[vc]),
        .npq_hdr_i      (npq_o[vc].hdr),
        .done_i         (p_done),
        .done_granules_i(p_done_job.granules),
        .available_o    (available),
        .updfc_req_o    (updfc_req_o[vc]),
        .updfc_credit_o (updfc_credit_o[vc]),
        .updfc_sent_i   (updfc_sent_i[vc])
    );

    // =========================================================================
    // Status
    // =========================================================================

    localparam fc_credit_t [1:0] ADVERTISED = '{
        '{hdr: FC_HDR_W'(V_NPQ_HDRS), data: FC_DATA_W'(V_NPQ_HDRS)},
        '{hdr: FC_HDR_W'(V_PQ_HDRS), data: FC_DATA_W'(V_PQ_BYTES / GRANULE_BYTES)}
    };

    assign held[vc] = (pq_count != '0) || (npq_count != '0) || (job_count != '0) || pread_busy;
    assign credit_full[vc] = (available == ADVERTISED);
    assign posted_full[vc] = (pq_count == HQ_CNT_W'(V_PQ_HDRS)) || (available[FC_P].hdr == '0)
                          || (available[FC_P].data == '0);

    // Never more space advertised than the VC's own queues hold. A receiver
    // overflow takes the available credits below zero until the TLP's credits
    // are returned, so they are read as signed. A VC1 disabled while not idle
    // has its credits cleared ahead of the containment that empties its
    // queues, so the check waits for both.
    logic                        credit_checked;
    logic signed [FC_HDR_W-1:0]  ph_left;
    logic signed [FC_DATA_W-1:0] pd_left;
    logic signed [FC_HDR_W-1:0]  nph_left;
    logic signed [FC_DATA_W-1:0] npd_left;

    assign credit_checked = !ctm_i.active && !((vc != 0) && vc1_off);
    assign ph_left        = available[FC_P].hdr;
    assign pd_left        = available[FC_P].data;
    assign nph_left       = available[FC_NP].hdr;
    assign npd_left       = available[FC_NP].data;

    `FRP_ASSERT(a_rxb_credit_within_adv,
                credit_checked |-> ((32'(ph_left) <= $signed(V_PQ_HDRS))
                && (32'(pd_left) <= $signed(V_PQ_BYTES / GRANULE_BYTES))
                && (32'(nph_left) <= $signed(V_NPQ_HDRS))
                && (32'(npd_left) <= $signed(V_NPQ_HDRS))))
    `FRP_ASSERT(a_rxb_credit_covers_queue,
                credit_checked
                |-> ((32'($signed({1'b0, pq_count})) + 32'(ph_left) <= $signed(V_PQ_HDRS))
                && (32'($signed({1'b0, npq_count})) + 32'(nph_left) <= $signed(V_NPQ_HDRS))))
  end

  // ===========================================================================
  // Completion header queue
  // ===========================================================================

  // The queue is shared by both VCs. The completions of VC1 in a beat are
  // placed behind every kept completion of VC0, counted from stage B, so
  // their places do not wait for the commit of VC0.
  rx_cpl_t [RX_SLOTS-1:0] cq_push_data;
  logic    [RX_SLOTS-1:0] cq_push_valid;

  always_comb begin
    cq_base = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      cq_base = cq_base + PUSH_W'(cq_end[VC0][slot].valid && cq_end[VC0][slot].keep
                                  && (cq_end[VC0][slot].dest == RXQ_CPL));
    end

    cq_push_data  = cq_entry[VC0];
    cq_push_valid = cq_take[VC0];
    for (int unsigned place = 0; place < RX_SLOTS; place++) begin
      for (int unsigned other = 0; other <= place; other++) begin
        if ((PUSH_W'(place) >= cq_base) && (PUSH_W'(place) - cq_base == PUSH_W'(other))) begin
          cq_push_data[place]  = cq_entry[VC1][other];
          cq_push_valid[place] = cq_push_valid[place] || cq_take[VC1][other];
        end
      end
    end
  end

  rx_cpl_t cq_head;

  frp_rx_buf_cplq #(
      .DEPTH(CPLQ_HDRS)
  ) u_cq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(cq_push_valid),
      .push_data_i (cq_push_data),
      .out_valid_o (cq_valid_o),
      .out_ready_i (cq_ready_i),
      .out_data_o  (cq_head),
      .count_o     (cq_count)
  );

  // Each VC ages the stamps of its own completions on its own posted count
  rx_cpl_t [VCS-1:0] cq_aged;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_cpl_age
    frp_rx_buf_cpl_age #(
        .CQ_CNT_W(CQ_CNT_W),
        .VC      (vc_e'(vc))
    ) u_cpl_age (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear),
        .p_count_i (p_count[vc]),
        .cq_count_i(cq_count),
        .cq_valid_i(cq_valid_o),
        .cq_ready_i(cq_ready_i),
        .cq_head_i (cq_head),
        .cq_o      (cq_aged[vc])
    );
  end

  assign cq_o = cq_aged[cq_head.vc];

  // VC1 completions held in the queue
  //
  // The VC1 takes are packed from place 0 and come last, so the next count
  // is picked from one formed for every count, as in the queue.
  logic [CQ_CNT_W-1:0]               cq1_count_q;
  logic [  RX_SLOTS:0]               cq1_end;
  logic [  RX_SLOTS:0][CQ_CNT_W-1:0] cq1_step;
  logic [CQ_CNT_W-1:0]               cq1_count_d;

  assign cq1_end = packed_end(cq_take[VC1]);

  always_comb begin
    cq1_count_d = '0;
    for (int unsigned step = 0; step <= RX_SLOTS; step++) begin
      cq1_step[step] = cq1_count_q + CQ_CNT_W'(step)
                     - CQ_CNT_W'(cq_valid_o && cq_ready_i && (cq_head.vc == VC1));
      cq1_count_d    = cq1_count_d | (cq1_step[step] & {CQ_CNT_W{cq1_end[step]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq1_count_q <= '0;
    end else if (clear) begin
      cq1_count_q <= '0;
    end else begin
      cq1_count_q <= cq1_count_d;
    end
  end

  // ===========================================================================
  // Completion ring reads
  // ===========================================================================

  // One read a cycle over both rings, its data two cycles later
  vc_e [1:0] ring_rd_vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_rd_vc_q <= '{default: VC0};
    end else begin
      if (ring_rd_i) begin
        ring_rd_vc_q[0] <= ring_rd_vc_i;
      end
      ring_rd_vc_q[1] <= ring_rd_vc_q[0];
    end
  end

  assign ring_rd_data_o = c_rd_data[ring_rd_vc_q[1]];

  // ===========================================================================
  // Status
  // ===========================================================================

  err_cnt_t                err_q;
  tlp_hdr_t                refused_hdr;
  logic                    refused_valid_q;
  tlp_hdr_t                refused_hdr_q;
  logic     [RX_SLOTS-1:0] refused_any;
  logic     [RX_SLOTS-1:0] overflow_any;

  assign refused_any  = refused[VC0] | refused[VC1];
  assign overflow_any = overflow[VC0] | overflow[VC1];

  always_comb begin
    refused_hdr = '0;
    for (int slot = RX_SLOTS - 1; slot >= 0; slot--) begin
      if (refused_any[slot]) begin
        refused_hdr = refused[VC1][slot] ? cq_end[VC1][slot].hdr : cq_end[VC0][slot].hdr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q           <= '0;
      refused_valid_q <= 1'b0;
    end else if (clear) begin
      err_q           <= '0;
      refused_valid_q <= 1'b0;
    end else begin
      err_q                  <= '0;
      err_q[ERR_RX_OVERFLOW] <= frp_err_count(overflow_any | refused_any);
      refused_valid_q        <= |refused_any;
    end
  end

  always_ff @(posedge clk_i) begin
    refused_hdr_q <= refused_hdr;
  end

  // Completion errors go to the tracker, which keeps the completion log
  always_comb begin
    cpl_log_o = stray_log;
    if (refused_valid_q) begin
      cpl_log_o.valid = 1'b1;
      cpl_log_o.err   = ERR_RX_OVERFLOW;
      cpl_log_o.hdr   = refused_hdr_q;
    end
  end

  assign err_o = err_q;
  assign drained_o = !held[VC0] && !held[VC1] && (cq_count == '0);

  // Nothing of VC1 held here: its queues, reader and completions empty and
  // every credit it advertised back
  assign vc1_idle_o = !held[VC1] && (cq1_count_q == '0) && credit_full[VC1];

  // Posted headers flushed by containment, those pushed in the same cycle too
  discard_t discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else begin
      discard_q <= ctm_i.active ? discard_d[VC0] + discard_d[VC1] : '0;
    end
  end

  assign discard_o = discard_q;

  `FRP_ASSERT(a_rxb_pq_stamp_order, pq_valid_o[VC0] |-> !$isunknown(pq_o[VC0].stamp))
  `FRP_ASSERT(a_rxb_pq1_stamp_order, pq_valid_o[VC1] |-> !$isunknown(pq_o[VC1].stamp))
  `FRP_ASSERT(a_rxb_front_idle_when_clear, clear |=> !g_vc[0].beat_valid && !g_vc[1].beat_valid)
  `FRP_ASSERT(a_rxb_cq_push_split,
              (cq_push[VC1] != '0) |-> (cq_push[VC0] == cq_base))
  `FRP_ASSERT(a_rxb_cq1_count_range, cq1_count_q <= cq_count)
  `FRP_ASSERT(a_rxb_cq_push_places,
              $countones(cq_push_valid) == int'(cq_push[VC0]) + int'(cq_push[VC1]))
  `FRP_ASSERT(a_rxb_cq1_count_step,
              cq1_count_d == cq1_count_q + CQ_CNT_W'(cq_push[VC1])
              - CQ_CNT_W'(cq_valid_o && cq_ready_i && (cq_head.vc == VC1)))
  `FRP_ASSERT(a_rxb_ring_rd_vc_known, ring_rd_i |-> !$isunknown(ring_rd_vc_i))

  `FRP_COVER(cov_rx_posted_full, posted_full[VC0])
  `FRP_COVER(cov_rx_posted1_full, posted_full[VC1])
  `FRP_COVER(cov_rx_overflow, |overflow_any)
  `FRP_COVER(cov_rx_cpl_refused, |refused_any)
  `FRP_COVER(cov_rx_cpl_both_vcs, (cq_push[VC0] != '0) && (cq_push[VC1] != '0))

endmodule
