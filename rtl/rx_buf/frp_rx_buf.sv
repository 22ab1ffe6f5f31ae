// =============================================================================
// frp_rx_buf.sv : receive posted, non-posted and completion queues
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the UpdateFC interval is used here
    input  frp_cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctm_t                           ctm_i,
    input  logic                           dl_up_i,
    input  rx_chk_beat_t                   rx_chk_i,
    output logic                           pq_valid_o,
    input  logic                           pq_ready_i,
    output rx_req_t                        pq_o,
    output logic                           pqd_valid_o,
    input  logic                           pqd_ready_i,
    output payload_beat_t                  pqd_o,
    output logic                           npq_valid_o,
    input  logic                           npq_ready_i,
    output rx_req_t                        npq_o,
    output logic                           cq_valid_o,
    input  logic                           cq_ready_i,
    output rx_cpl_t                        cq_o,
    input  logic                           ring_rd_i,
    input  logic          [RING_PTR_W-2:0] ring_rd_granule_i,
    output logic          [    BEAT_W-1:0] ring_rd_data_o,
    input  logic          [RING_PTR_W-1:0] ring_release_i,
    output logic          [  FC_TYPES-1:0] updfc_req_o,
    output fc_credit_t    [  FC_TYPES-1:0] updfc_credit_o,
    input  logic          [  FC_TYPES-1:0] updfc_sent_i,
    output logic                           drained_o,
    output err_vec_t                       err_o
);

  localparam int unsigned RET_W = 3;
  localparam int unsigned HQ_CNT_W = $clog2(PQ_HDRS) + 1;
  localparam int unsigned CQ_CNT_W = $clog2(CPLQ_HDRS) + 1;

  logic clear;
  assign clear = ctm_i.clear;

  // ===========================================================================
  // Framing, payload runs and allocation
  // ===========================================================================

  logic                    beat_valid;
  logic     [  BEAT_W-1:0] beat_data;
  seg_t     [    SEGS-1:0] seg;
  tlp_end_t [RX_SLOTS-1:0] tlp_end;
  logic                    open_start;
  logic     [   SEG_W-1:0] open_seg;

  frp_rx_buf_front u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .block_i     (ctm_i.active),
      .rx_chk_i    (rx_chk_i),
      .valid_o     (beat_valid),
      .data_o      (beat_data),
      .seg_o       (seg),
      .end_o       (tlp_end),
      .open_start_o(open_start),
      .open_seg_o  (open_seg)
  );

  // ===========================================================================
  // Free space
  // ===========================================================================

  // A TLP is written only if all of its payload fits below the oldest unread
  // granule, so a duplicate or a bad TLP never overwrites queued data.
  logic [P_PTR_W-1:0] p_free_ptr_q;
  logic [   SEGS-1:0] seg_fit;
  logic               open_fit_q;

  always_comb begin
    for (int unsigned index = 0; index < SEGS; index++) begin
      logic [P_PTR_W-1:0] p_used;
      logic [C_PTR_W-1:0] c_used;
      p_used = P_PTR_W'(seg[index].base) + P_PTR_W'(seg[index].granules) - p_free_ptr_q;
      c_used = seg[index].base + C_PTR_W'(seg[index].granules) - ring_release_i;
      unique case (seg[index].ring)
        RING_P:   seg_fit[index] = (p_used <= P_PTR_W'(P_GRANULES));
        RING_CPL: seg_fit[index] = (c_used <= C_PTR_W'(RING_GRANULES));
        default:  seg_fit[index] = 1'b1;
      endcase
      if (index == 0) begin
        seg_fit[index] = open_fit_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_fit_q <= 1'b1;
    end else if (clear) begin
      open_fit_q <= 1'b1;
    end else if (open_start) begin
      open_fit_q <= seg_fit[open_seg];
    end
  end

  // ===========================================================================
  // Payload stores
  // ===========================================================================

  logic [SEGS-1:0]            p_wr_seg;
  logic [SEGS-1:0]            c_wr_seg;
  logic [SEGS-1:0][POS_W-1:0] seg_lo;
  logic [SEGS-1:0][POS_W-1:0] seg_hi;
  logic [SEGS-1:0][DWA_W-2:0] p_dst;
  logic [SEGS-1:0][DWA_W-1:0] c_dst;

  always_comb begin
    for (int unsigned index = 0; index < SEGS; index++) begin
      p_wr_seg[index] = seg[index].valid && (seg[index].ring == RING_P) && seg_fit[index];
      c_wr_seg[index] = seg[index].valid && (seg[index].ring == RING_CPL) && seg_fit[index];
      seg_lo[index]   = seg[index].lo;
      seg_hi[index]   = seg[index].hi;
      p_dst[index]    = seg[index].dst[DWA_W-2:0];
      c_dst[index]    = seg[index].dst;
    end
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
      .rd_granule_i(p_rd_granule),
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
      .rd_i        (ring_rd_i),
      .rd_granule_i(ring_rd_granule_i),
      .rd_data_o   (ring_rd_data_o)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================

  logic       [HQ_CNT_W-1:0]                pq_count;
  logic       [HQ_CNT_W-1:0]                npq_count;
  logic       [CQ_CNT_W-1:0]                cq_count;
  fc_credit_t [         1:0]                received;
  fc_credit_t [         1:0]                allocated;
  logic       [ STAMP_W-1:0]                p_count_q;

  logic       [RX_SLOTS-1:0]                commit;
  logic       [RX_SLOTS-1:0]                overflow;
  logic       [RX_SLOTS-1:0]                counted;
  logic       [RX_SLOTS-1:0][          1:0] fc_index;
  logic       [RX_SLOTS-1:0][  STAMP_W-1:0] stamp;
  logic       [         1:0][    RET_W-1:0] rcv_hdr;
  logic       [         1:0][FC_DATA_W-1:0] rcv_data;
  logic       [         1:0][    RET_W-1:0] drop_hdr;
  logic       [         1:0][FC_DATA_W-1:0] drop_data;
  logic       [  PUSH_W-1:0]                p_posted;

  always_comb begin
    fc_credit_t [1:0] running;
    logic [PUSH_W-1:0] p_seen;
    logic [PUSH_W-1:0] np_seen;
    logic [PUSH_W-1:0] c_seen;

    running   = received;
    p_seen    = '0;
    np_seen   = '0;
    c_seen    = '0;
    p_posted  = '0;
    rcv_hdr   = '0;
    rcv_data  = '0;
    drop_hdr  = '0;
    drop_data = '0;

    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic credit_bad;
      logic space_ok;
      /* verilator lint_off UNUSEDSIGNAL */
      // Local copy of the record, read field by field
      tlp_end_t tlp;
      /* verilator lint_on UNUSEDSIGNAL */
      tlp = tlp_end[slot];

      fc_index[slot] = (tlp.dest == RXQ_NP) ? 2'(FC_NP) : 2'(FC_P);
      counted[slot] = tlp.valid && tlp.ok && (tlp.dest inside {RXQ_P, RXQ_NP});

      // Receiver overflow against what this side advertised
      credit_bad = 1'b0;
      if (counted[slot]) begin
        fc_credit_t limit;
        running[fc_index[slot]].hdr = running[fc_index[slot]].hdr + FC_HDR_W'(1);
        running[fc_index[slot]].data = running[fc_index[slot]].data + FC_DATA_W'(tlp.granules);
        limit.hdr = allocated[fc_index[slot]].hdr - running[fc_index[slot]].hdr;
        limit.data = allocated[fc_index[slot]].data - running[fc_index[slot]].data;
        credit_bad = limit.hdr[FC_HDR_W-1] || limit.data[FC_DATA_W-1];
        rcv_hdr[fc_index[slot]] = rcv_hdr[fc_index[slot]] + RET_W'(1);
        rcv_data[fc_index[slot]] = rcv_data[fc_index[slot]] + FC_DATA_W'(tlp.granules);
      end

      // Header slots, counted against every kept TLP ahead in the beat
      unique case (tlp.dest)
        RXQ_P:   space_ok = (pq_count + HQ_CNT_W'(p_seen)) < HQ_CNT_W'(PQ_HDRS);
        RXQ_NP:  space_ok = (npq_count + HQ_CNT_W'(np_seen)) < HQ_CNT_W'(NPQ_HDRS);
        RXQ_CPL: space_ok = (cq_count + CQ_CNT_W'(c_seen)) < CQ_CNT_W'(CPLQ_HDRS);
        default: space_ok = 1'b0;
      endcase
      space_ok = space_ok && seg_fit[tlp.seg];

      if (tlp.valid && tlp.keep) begin
        unique case (tlp.dest)
          RXQ_P:   p_seen = p_seen + PUSH_W'(1);
          RXQ_NP:  np_seen = np_seen + PUSH_W'(1);
          RXQ_CPL: c_seen = c_seen + PUSH_W'(1);
          default: c_seen = c_seen;
        endcase
      end

      commit[slot]   = tlp.valid && tlp.keep && space_ok && !credit_bad;
      overflow[slot] = counted[slot] && (credit_bad || (tlp.keep && !space_ok));
      stamp[slot]    = p_count_q + STAMP_W'(p_posted);
      if (commit[slot] && tlp.dest == RXQ_P) begin
        p_posted = p_posted + PUSH_W'(1);
      end

      // Credits of an accepted TLP that is not queued come back at once
      if (counted[slot] && !commit[slot]) begin
        drop_hdr[fc_index[slot]]  = drop_hdr[fc_index[slot]] + RET_W'(1);
        drop_data[fc_index[slot]] = drop_data[fc_index[slot]] + FC_DATA_W'(tlp.granules);
      end
    end
  end

  // ===========================================================================
  // Queue entries, packed in arrival order
  // ===========================================================================

  logic    [  PUSH_W-1:0] pq_push;
  logic    [  PUSH_W-1:0] npq_push;
  logic    [  PUSH_W-1:0] cq_push;
  logic    [  PUSH_W-1:0] job_push;
  rx_req_t [RX_SLOTS-1:0] pq_entry;
  rx_req_t [RX_SLOTS-1:0] npq_entry;
  rx_cpl_t [RX_SLOTS-1:0] cq_entry;
  job_t    [RX_SLOTS-1:0] job_entry;

  always_comb begin
    pq_push   = '0;
    npq_push  = '0;
    cq_push   = '0;
    job_push  = '0;
    pq_entry  = '0;
    npq_entry = '0;
    cq_entry  = '0;
    job_entry = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // Local copy of the record, read field by field
      tlp_end_t tlp;
      /* verilator lint_on UNUSEDSIGNAL */
      tlp = tlp_end[slot];
      if (commit[slot]) begin
        unique case (tlp.dest)
          RXQ_P: begin
            pq_entry[pq_push] = '{hdr: tlp.hdr, ur: 1'b0, stamp: stamp[slot]};
            pq_push           = pq_push + PUSH_W'(1);
            if (tlp.granules != '0) begin
              job_entry[job_push] = '{base: P_PTR_W'(tlp.base), granules: tlp.granules};
              job_push            = job_push + PUSH_W'(1);
            end
          end
          RXQ_NP: begin
            npq_entry[npq_push] = '{hdr: tlp.hdr, ur: tlp.ur, stamp: stamp[slot]};
            npq_push            = npq_push + PUSH_W'(1);
          end
          RXQ_CPL: begin
            cq_entry[cq_push] = '{
                hdr: tlp.hdr,
                granule: tlp.base[C_PTR_W-2:0],
                stamp: stamp[slot]
            };
            cq_push = cq_push + PUSH_W'(1);
          end
          default: cq_push = cq_push;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_count_q <= '0;
    end else if (clear) begin
      p_count_q <= '0;
    end else begin
      p_count_q <= p_count_q + STAMP_W'(p_posted);
    end
  end

  // ===========================================================================
  // Posted queue and payload
  // ===========================================================================

  logic pq_head_valid;
  logic job_valid;
  logic job_ready;
  job_t job;
  logic p_done;
  job_t p_done_job;
  logic pread_busy;
  logic [HQ_CNT_W-1:0] job_count;

  frp_rx_buf_hdrq #(
      .WIDTH($bits(rx_req_t)),
      .DEPTH(PQ_HDRS)
  ) u_pq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .flush_i     (ctm_i.active),
      .push_count_i(pq_push),
      .push_data_i (pq_entry),
      .out_valid_o (pq_head_valid),
      .out_ready_i (pq_ready_i && !ctm_i.active),
      .out_data_o  (pq_o),
      .count_o     (pq_count)
  );

  assign pq_valid_o = pq_head_valid && !ctm_i.active;

  frp_rx_buf_hdrq #(
      .WIDTH($bits(job_t)),
      .DEPTH(PQ_HDRS)
  ) u_job (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .flush_i     (ctm_i.active),
      .push_count_i(job_push),
      .push_data_i (job_entry),
      .out_valid_o (job_valid),
      .out_ready_i (job_ready && !ctm_i.active),
      .out_data_o  (job),
      .count_o     (job_count)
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
      .pqd_valid_o (pqd_valid_o),
      .pqd_ready_i (pqd_ready_i),
      .pqd_o       (pqd_o),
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

  // ===========================================================================
  // Non-posted and completion queues
  // ===========================================================================

  frp_rx_buf_hdrq #(
      .WIDTH($bits(rx_req_t)),
      .DEPTH(NPQ_HDRS)
  ) u_npq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .flush_i     (1'b0),
      .push_count_i(npq_push),
      .push_data_i (npq_entry),
      .out_valid_o (npq_valid_o),
      .out_ready_i (npq_ready_i),
      .out_data_o  (npq_o),
      .count_o     (npq_count)
  );

  frp_rx_buf_cplq u_cq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_count_i(cq_push),
      .push_data_i (cq_entry),
      .out_valid_o (cq_valid_o),
      .out_ready_i (cq_ready_i),
      .out_data_o  (cq_o),
      .count_o     (cq_count)
  );

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic [1:0][    RET_W-1:0] ret_hdr;
  logic [1:0][FC_DATA_W-1:0] ret_data;
  logic                      pq_pop;
  logic                      npq_pop;

  assign pq_pop  = pq_valid_o && pq_ready_i;
  assign npq_pop = npq_valid_o && npq_ready_i;

  always_comb begin
    ret_hdr         = drop_hdr;
    ret_data        = drop_data;
    ret_hdr[FC_P]   = ret_hdr[FC_P] + RET_W'(pq_pop);
    ret_data[FC_P]  = ret_data[FC_P] + (p_done ? FC_DATA_W'(p_done_job.granules) : '0);
    ret_hdr[FC_NP]  = ret_hdr[FC_NP] + RET_W'(npq_pop);
    ret_data[FC_NP] = ret_data[FC_NP] + (npq_pop ? FC_DATA_W'(tlp_granules(npq_o.hdr)) : '0);
  end

  frp_rx_buf_fc #(
      .RET_W(RET_W)
  ) u_fc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .dl_up_i       (dl_up_i),
      .interval_i    (cfg_i.updfc_interval),
      .rcv_hdr_i     (rcv_hdr),
      .rcv_data_i    (rcv_data),
      .ret_hdr_i     (ret_hdr),
      .ret_data_i    (ret_data),
      .received_o    (received),
      .allocated_o   (allocated),
      .updfc_req_o   (updfc_req_o),
      .updfc_credit_o(updfc_credit_o),
      .updfc_sent_i  (updfc_sent_i)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  err_vec_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (clear) begin
      err_q <= '0;
    end else begin
      err_q                  <= '0;
      err_q[ERR_RX_OVERFLOW] <= |overflow;
    end
  end

  assign err_o = err_q;
  assign drained_o = (pq_count == '0) && (npq_count == '0) && (cq_count == '0)
                   && (job_count == '0) && !pread_busy;

  `FRP_ASSERT(a_rxb_pq_stamp_order, pq_valid_o |-> !$isunknown(pq_o.stamp))
  `FRP_ASSERT(a_rxb_open_fit_known, !$isunknown(open_fit_q))
  `FRP_ASSERT(a_rxb_push_limits, (pq_push <= PUSH_W'(RX_SLOTS)) && (npq_push <= PUSH_W'(RX_SLOTS)))
  `FRP_ASSERT(a_rxb_front_idle_when_clear, clear |=> !beat_valid)
  `FRP_ASSERT_KNOWN(a_rxb_updfc_known, updfc_req_o)

endmodule
