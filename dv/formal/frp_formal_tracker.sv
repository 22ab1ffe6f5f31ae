// =============================================================================
// frp_formal_tracker.sv : tracker entry life cycle harness
// =============================================================================

module frp_formal_tracker
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input frp_cfg_t                 cfg_i,
    input logic                     clear_i,
    input logic                     contain_i,
    input logic     [   TICK_W-1:0] tick_i,
    input logic                     alloc_i,
    input alloc_t                   alloc_info_i,
    input logic                     np_done_valid_i,
    input logic     [TAG_IDX_W-1:0] np_done_index_i,
    input logic                     cq_valid_i,
    input rx_cpl_t                  cq_i,
    input logic     [  STAMP_W-1:0] p_retired_i,
    input logic                     chunk_full_i,
    input logic     [  CHUNK_W-1:0] chunk_slot_i,
    input logic     [TAG_IDX_W-1:0] rd_index_i,
    input logic                     rd_taken_i,
    input logic     [TAG_IDX_W-1:0] wr_index_i,
    input logic                     wr_taken_i,
    input logic     [TAG_IDX_W-1:0] watch_i
);

  localparam int unsigned WIDE_TICK_W = TICK_W + 1;
  localparam int unsigned COUNT_W = $clog2(TAGS + 1) + 1;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                       tag_avail;
  logic       [      VCS-1:0] tag_avail_vc;
  logic       [TAG_IDX_W-1:0] tag_index;
  logic       [          1:0] tag_gen;
  logic                       np_cancel_valid;
  logic       [TAG_IDX_W-1:0] np_cancel_index;
  logic                       cq_ready;
  logic                       chunk_claim;
  vc_e                        chunk_claim_vc;
  vc_e                        chunk_vc;
  logic                       chunk_push;
  chunk_t                     chunk;
  logic                       chunk_garbage;
  logic                       chunk_link;
  logic       [  CHUNK_W-1:0] chunk_link_from;
  tag_close_t                 tag_close;
  logic                       rd_done;
  axi_resp_e                  rd_resp;
  logic                       rd_ones;
  logic                       rd_ordered;
  logic       [  CHUNK_W-1:0] rd_chunk_head;
  logic       [          7:0] rd_chunks;
  logic                       wr_done;
  axi_resp_e                  wr_resp;
  logic                       idle;
  logic                       vc1_open;
  hdr_log_t                   hdr_log;
  err_vec_t                   err;

  // Both VCs see the same retired count, so the order properties below hold
  // for an entry of either VC. The VC0 entry share is left to the top-level
  // assertions.
  assign tag_avail = tag_avail_vc[VC1];

  frp_ob_tracker_table u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .clear_i          (clear_i),
      .contain_i        (contain_i),
      .tick_i           (tick_i),
      .tag_avail_o      (tag_avail_vc),
      .tag_index_o      (tag_index),
      .tag_gen_o        (tag_gen),
      .alloc_i          (alloc_i),
      .alloc_info_i     (alloc_info_i),
      .np_done_valid_i  (np_done_valid_i),
      .np_done_index_i  (np_done_index_i),
      .np_cancel_valid_o(np_cancel_valid),
      .np_cancel_index_o(np_cancel_index),
      .cq_valid_i       (cq_valid_i),
      .cq_ready_o       (cq_ready),
      .cq_i             (cq_i),
      .p_retired_i      ({VCS{p_retired_i}}),
      .chunk_full_i     ({VCS{chunk_full_i}}),
      .chunk_claim_o    (chunk_claim),
      .chunk_claim_vc_o (chunk_claim_vc),
      .chunk_vc_o       (chunk_vc),
      .chunk_slot_i     (chunk_slot_i),
      .chunk_push_o     (chunk_push),
      .chunk_o          (chunk),
      .chunk_garbage_o  (chunk_garbage),
      .chunk_link_o     (chunk_link),
      .chunk_link_from_o(chunk_link_from),
      .tag_close_o      (tag_close),
      .rd_index_i       (rd_index_i),
      .rd_done_o        (rd_done),
      .rd_resp_o        (rd_resp),
      .rd_ones_o        (rd_ones),
      .rd_ordered_o     (rd_ordered),
      .rd_chunk_head_o  (rd_chunk_head),
      .rd_chunks_o      (rd_chunks),
      .rd_taken_i       (rd_taken_i),
      .wr_index_i       (wr_index_i),
      .wr_done_o        (wr_done),
      .wr_resp_o        (wr_resp),
      .wr_taken_i       (wr_taken_i),
      .idle_o           (idle),
      .vc1_open_o       (vc1_open),
      .hdr_log_o        (hdr_log),
      .err_o            (err)
  );

  // ===========================================================================
  // Life cycle of the watched index
  // ===========================================================================

  // Outcomes come from the completion stage or the timeout scan, which the
  // ports do not show apart, so they are read inside the table.
  logic                   alloc_watch;
  logic                   cpl_outcome;
  logic                   scan_outcome;
  logic                   outcome;
  logic                   left;
  logic                   taken;
  logic                   tick_step;
  logic                   used_q;
  logic                   done_q;
  logic                   left_q;
  logic                   taken_q;
  logic                   ready;
  logic                   ready_q;
  logic [     TICK_W-1:0] tick_prev_q;
  logic [WIDE_TICK_W-1:0] ticks_q;
  logic [WIDE_TICK_W-1:0] ticks;
  logic                   life_over;

  assign alloc_watch = alloc_i && (tag_index == watch_i);
  assign cpl_outcome = u_dut.c_outcome_we && (u_dut.c_index == watch_i);
  assign scan_outcome = u_dut.s_outcome_we && (u_dut.scan_q == watch_i);
  assign outcome = cpl_outcome || scan_outcome;
  assign left = np_done_valid_i && (np_done_index_i == watch_i);
  assign taken = (rd_taken_i && (rd_index_i == watch_i)) || (wr_taken_i && (wr_index_i == watch_i));
  assign tick_step = (tick_i != tick_prev_q);
  assign ready = done_q && left_q && taken_q;

  // Ticks since the entry first had its outcome, had left and was taken
  always_comb begin
    ticks = '0;
    if (ready_q) begin
      ticks = ticks_q + WIDE_TICK_W'(tick_step);
      if (ticks_q == '1) begin
        ticks = ticks_q;
      end
    end
  end

  assign life_over = ready && ((cfg_i.quarantine == '0) || (ticks >= WIDE_TICK_W'(cfg_i.quarantine)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= 1'b0;
      done_q      <= 1'b0;
      left_q      <= 1'b0;
      taken_q     <= 1'b0;
      ready_q     <= 1'b0;
      ticks_q     <= '0;
      tick_prev_q <= '0;
    end else begin
      tick_prev_q <= tick_i;
      if (clear_i) begin
        used_q  <= 1'b0;
        done_q  <= 1'b0;
        left_q  <= 1'b0;
        taken_q <= 1'b0;
        ready_q <= 1'b0;
        ticks_q <= '0;
      end else if (alloc_watch) begin
        used_q  <= 1'b1;
        done_q  <= 1'b0;
        left_q  <= 1'b0;
        taken_q <= 1'b0;
        ready_q <= 1'b0;
        ticks_q <= '0;
      end else begin
        done_q  <= done_q || outcome;
        left_q  <= left_q || left;
        taken_q <= taken_q || taken;
        ready_q <= ready;
        ticks_q <= ticks;
      end
    end
  end

  // ===========================================================================
  // Free list contents
  // ===========================================================================

  // Copies of the watched index in the free FIFO, and entries in use. An
  // index is held by the fresh counter, the FIFO or a busy entry.
  localparam int unsigned FIFO_PTR_W = $clog2(TAGS);

  logic [COUNT_W-1:0] copies;
  logic [COUNT_W-1:0] busy_count;
  logic               fresh_watch;

  always_comb begin
    copies = '0;
    for (int slot = 0; slot < TAGS; slot++) begin
      if (((FIFO_PTR_W'(slot) - u_dut.u_free.rd_ptr_q) < FIFO_PTR_W'(u_dut.u_free.count_q))
          || (u_dut.u_free.count_q == TAGS)) begin
        if (u_dut.u_free.mem_q[slot][TAG_IDX_W-1:0] == watch_i) begin
          copies = copies + 1'b1;
        end
      end
    end
  end

  always_comb begin
    busy_count = '0;
    for (int entry = 0; entry < TAGS; entry++) begin
      busy_count = busy_count + COUNT_W'(u_dut.busy_q[entry]);
    end
  end

  assign fresh_watch = ({1'b0, watch_i} >= u_dut.fresh_q);

  logic              watch_busy;
  logic              watch_quar;
  logic              watch_done;
  logic [TICK_W-1:0] quar_ticks;

  assign watch_busy = u_dut.busy_q[watch_i];
  assign watch_quar = u_dut.quar_q[watch_i];
  assign watch_done = u_dut.done_q[watch_i];
  assign quar_ticks = tick_i - u_dut.tick_q[watch_i];

  // Cycles the watched entry has waited past its completion timeout. The
  // scan visits every entry once in TAGS cycles whatever completions arrive,
  // so the outcome is written at most TAGS cycles after the timeout is due.
  localparam int unsigned LATE_MAX = TAGS;
  localparam int unsigned LATE_W = $clog2(LATE_MAX + 2);

  logic [TICK_W-1:0] age_ticks;
  logic              expired;
  logic [LATE_W-1:0] late_q;

  assign age_ticks = tick_i - u_dut.tick_q[watch_i];
  assign expired   = watch_busy && !watch_done && !contain_i && (cfg_i.cpl_timeout != '0)
                  && (age_ticks >= cfg_i.cpl_timeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else if (!expired || clear_i) begin
      late_q <= '0;
    end else if (late_q != '1) begin
      late_q <= late_q + 1'b1;
    end
  end

  // Cycles until the scan reaches the watched entry
  logic [TAG_IDX_W-1:0] scan_distance;

  assign scan_distance = watch_i - u_dut.scan_q;

  // A completion and the scan on the watched entry in one cycle with its
  // timeout due. The completion comes first: its outcome stands, and
  // otherwise the timeout is taken.
  logic      meet;
  logic      meet_q;
  axi_resp_e meet_resp_q;

  assign meet = u_dut.c_we && (u_dut.c_index == watch_i) && (u_dut.scan_q == watch_i) && expired
             && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meet_q      <= 1'b0;
      meet_resp_q <= AXI_OKAY;
    end else begin
      meet_q      <= meet;
      meet_resp_q <= u_dut.c_outcome ? u_dut.c_resp : AXI_SLVERR;
    end
  end

`ifdef FORMAL

  logic                     init_q = 1'b1;
  logic     [TAG_IDX_W-1:0] watch_q;
  frp_cfg_t                 cfg_q;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    watch_q <= watch_i;
    cfg_q   <= cfg_i;
  end

  // Environment
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q);
      assume (cfg_i == cfg_q);
      assume ((tick_i == tick_prev_q) || (tick_i == tick_prev_q + 1'b1));
    end
    assume (!alloc_i || tag_avail);
    assume (!alloc_i || (alloc_info_i.tick == tick_i));
    if (np_done_valid_i) begin
      assume (u_dut.busy_q[np_done_index_i] && !u_dut.left_q[np_done_index_i]);
    end
    if (rd_taken_i) begin
      assume (u_dut.busy_q[rd_index_i]);
    end
    if (wr_taken_i) begin
      assume (u_dut.busy_q[wr_index_i]);
    end
  end

  // Proved
  always_comb begin
    if (rst_ni && !init_q) begin
      p_alloc_idle : assert (!alloc_watch || !watch_busy);
      p_alloc_after_life : assert (!alloc_watch || !used_q || life_over);
      p_one_outcome : assert (!outcome || (!done_q && !(cpl_outcome && scan_outcome)));
      p_serialized : assert (!meet_q || (watch_done && (u_dut.resp_q[watch_i] == meet_resp_q)));
      p_timeout_in_time : assert (32'(late_q) <= LATE_MAX);
    end
  end

`ifdef FRP_TRACKER_ORDER

  // ===========================================================================
  // Completion order of the watched entry
  // ===========================================================================

  // The retired count moves as the inbound bridge moves it: never past the
  // issue count, which rises by at most one a cycle, and never more than
  // BEHIND_MAX behind it. The lead over the retired count is kept at its
  // largest. A completion reaches the entry with its stamp at most AGED_MAX
  // behind the retired count or AHEAD_MAX ahead of it, as the receive buffers
  // and the bridge bound it. The harness keeps the posted TLPs the entry's
  // stamp still owes, which stays exact however long the entry waits.
  localparam int unsigned BEHIND_MAX = 2 ** (STAMP_W - 2);
  localparam int unsigned AGED_MAX = 2 ** (STAMP_W - 2) + 2 ** (STAMP_W - 4);
  localparam int unsigned AHEAD_MAX = BEHIND_MAX + 6;

  logic [STAMP_W-1:0] retired_q;
  logic [STAMP_W-1:0] lead_q;
  logic [STAMP_W-1:0] step;
  logic [STAMP_W-1:0] lead_next;
  logic [STAMP_W-1:0] owed_q;
  logic [STAMP_W-1:0] owed_now;
  logic [STAMP_W-1:0] passed_gap;
  logic [STAMP_W-1:0] entry_ahead;
  logic [STAMP_W-1:0] entry_behind;
  logic [TAG_IDX_W:0] since_q;
  logic               restamp;
  logic               watch_stamped;

  assign step          = p_retired_i - retired_q;
  assign lead_next     = ((lead_q + 1'b1 - step) > STAMP_W'(BEHIND_MAX)) ? STAMP_W'(BEHIND_MAX)
                                                                       : lead_q + 1'b1 - step;
  assign owed_now      = (owed_q > step) ? owed_q - step : '0;
  assign restamp       = u_dut.c_we && (u_dut.c_index == watch_i) && u_dut.c_append && !u_dut.c_ro;
  assign entry_ahead   = u_dut.cpl_q.stamp - p_retired_i;
  assign entry_behind  = p_retired_i - u_dut.cpl_q.stamp;
  assign watch_stamped = u_dut.busy_q[watch_i] && u_dut.stamp_valid_q[watch_i];
  assign passed_gap    = p_retired_i - u_dut.stamp_q[watch_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
      lead_q    <= '0;
      owed_q    <= '0;
      since_q   <= '0;
    end else begin
      retired_q <= p_retired_i;
      lead_q    <= lead_next;
      if (restamp) begin
        owed_q  <= (entry_ahead <= STAMP_W'(AHEAD_MAX)) ? entry_ahead : '0;
        since_q <= '0;
      end else begin
        owed_q  <= owed_now;
        since_q <= ((owed_now == '0) && !u_dut.ordered_q[watch_i]) ? since_q + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      assume (step <= lead_q + 1'b1);
      assume (!clear_i);
      if (restamp) begin
        assume ((entry_ahead <= STAMP_W'(AHEAD_MAX)) || (entry_behind <= STAMP_W'(AGED_MAX)));
      end
    end
    if (init_q) begin
      assume (p_retired_i == '0);
    end
  end

  // Proved: the entry reads as ordered exactly when its stamp owes nothing
  always_comb begin
    if (rst_ni && !init_q) begin
      p_cpl_ordered : assert (!(watch_stamped && (rd_index_i == watch_i) && rd_ordered)
          || (owed_now == '0));
      p_cpl_released : assert (!(watch_stamped && (rd_index_i == watch_i) && (owed_now == '0))
          || rd_ordered);
    end
  end

  // Lemmas: a count above zero is the stamp's exact gap, the flag is kept
  // only once nothing is owed, and an entry that owes nothing and has no
  // flag is near the retired count and met by the scan within TAGS cycles.
  always_comb begin
    if (rst_ni && !init_q) begin
      l_lead : assert (lead_q <= STAMP_W'(BEHIND_MAX));
      l_owed : assert (!watch_stamped || (owed_q == '0)
          || ((STAMP_W'(u_dut.stamp_q[watch_i] - retired_q) == owed_q)
              && (owed_q <= STAMP_W'(AHEAD_MAX)) && !u_dut.ordered_q[watch_i]));
      l_passed : assert (!watch_stamped || (owed_now != '0) || u_dut.ordered_q[watch_i]
          || ((32'(passed_gap) + 32'(lead_next) <= BEHIND_MAX + 32'(since_q))
              && (32'(since_q) + 32'(scan_distance) <= TAGS)));
    end
  end

`endif

  // Lemmas: the table's flags follow the watched life cycle, the watched
  // index is held exactly once, and the free list never overflows.
  always_comb begin
    if (rst_ni && !init_q) begin
      l_held_once : assert (32'(copies) + 32'(watch_busy) + 32'(fresh_watch) == 1);
      l_total : assert (32'(u_dut.u_free.count_q) + 32'(busy_count) <= 32'(u_dut.fresh_q));
      l_fresh : assert ((fresh_watch == !used_q) && (32'(u_dut.fresh_q) <= TAGS));
      l_fifo :
      assert (u_dut.u_free.wr_ptr_q == FIFO_PTR_W'(u_dut.u_free.rd_ptr_q + u_dut.u_free.count_q));
      l_flags :
      assert (!watch_busy || ((watch_done == done_q) && (u_dut.left_q[watch_i] == left_q)
          && (u_dut.taken_q[watch_i] == taken_q)));
      l_ready : assert (!ready_q || ready);
      l_freed : assert (watch_busy || !used_q || life_over);
      l_quar :
      assert (!watch_busy || !watch_quar || (ready && (WIDE_TICK_W'(quar_ticks) <= ticks)));
      l_late : assert (!expired || (32'(late_q) + 32'(scan_distance) < LATE_MAX));
    end
  end

`else

  // Environment, checked on the stimulus
  m_alloc_avail :
  assume property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> tag_avail);
  m_alloc_tick :
  assume property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> (alloc_info_i.tick == tick_i));
  m_tick_step :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (tick_i == tick_prev_q) || (tick_i == tick_prev_q + 1'b1));
  m_done_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      np_done_valid_i |-> (u_dut.busy_q[np_done_index_i] && !u_dut.left_q[np_done_index_i]));
  m_taken_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_taken_i |-> u_dut.busy_q[rd_index_i]) and (wr_taken_i |-> u_dut.busy_q[wr_index_i]));

  // Same properties as the proof
  p_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_watch |-> !watch_busy);
  p_alloc_after_life :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_watch && used_q) |-> life_over);
  p_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outcome |-> (!done_q && !(cpl_outcome && scan_outcome)));
  p_serialized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meet_q |-> (watch_done && (u_dut.resp_q[watch_i] == meet_resp_q)));
  p_timeout_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(late_q) <= LATE_MAX);

  // Lemmas of the proof
  l_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(copies) + 32'(watch_busy) + 32'(fresh_watch) == 1);
  l_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(u_dut.u_free.count_q) + 32'(busy_count) <= 32'(u_dut.fresh_q));
  l_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fresh_watch == !used_q) && (32'(u_dut.fresh_q) <= TAGS));
  l_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_free.wr_ptr_q == FIFO_PTR_W'(u_dut.u_free.rd_ptr_q + u_dut.u_free.count_q));
  l_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_busy || ((watch_done == done_q) && (u_dut.left_q[watch_i] == left_q)
          && (u_dut.taken_q[watch_i] == taken_q)));
  l_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_q || ready);
  l_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_busy || !used_q || life_over);
  l_quar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_busy || !watch_quar || (ready && (WIDE_TICK_W'(quar_ticks) <= ticks)));
  l_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !expired || (32'(late_q) + 32'(scan_distance) < LATE_MAX));

`endif

endmodule
