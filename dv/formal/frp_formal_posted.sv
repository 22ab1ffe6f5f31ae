// =============================================================================
// frp_formal_posted.sv : inbound posted retirement and ordering harness
// =============================================================================

module frp_formal_posted
  import frp_pkg::*;
  import frp_ib_bridge_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input logic           block_i,
    input logic           dl_up_i,
    input frp_cfg_t       cfg_i,
    input logic           pq_valid_i,
    input rx_req_t        pq_i,
    input logic           wdesc_ready_i,
    input logic           awready_i,
    input logic           bvalid_i,
    input logic     [1:0] bresp_i,
    input logic           npq_valid_i,
    input rx_req_t        npq_i,
    input logic           desc_ready_i,
    input logic           arready_i,
    input mps_e           mps_i,
    input logic           watch_i
);

  // A request arrives with a stamp at most PASS_MAX behind the posted TLPs
  // taken and at most QUEUE_MAX ahead of them, as the receive buffers give
  // it. It may then wait for any number of cycles. The unit itself bounds
  // the TLPs issued behind a write owed a B.
  localparam int unsigned PASS_MAX = 2 ** (STAMP_W - 1) - 2;
  localparam int unsigned QUEUE_MAX = (PQ_HDRS < 2 ** (STAMP_W - 4)) ? PQ_HDRS : 2 ** (STAMP_W - 4);
  localparam int unsigned OWED_MAX = QUEUE_MAX + P_BEHIND_MAX + 2;
  localparam int unsigned OUT_PTR_W = $clog2(M_WR_OUT);

  // Stage B kinds of the posted path, as the unit encodes them
  localparam logic [2:0] KIND_MSI = 3'd1;
  localparam logic [2:0] KIND_MSG = 3'd2;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                      pq_ready;
  logic                      wdesc_valid;
  wr_desc_t                  wdesc;
  logic     [AXI_ADDR_W-1:0] awaddr;
  logic     [           7:0] awlen;
  tc_t                       awtc;
  logic                      awvalid;
  logic                      wr_request;
  logic                      bready;
  logic                      msg_valid;
  tlp_hdr_t                  msg;
  logic     [   STAMP_W-1:0] p_retired;
  logic                      wr_err_ur;
  logic                      wr_err_axi;
  hdr_log_t                  wr_hdr_log;
  logic                      wr_idle;
  logic                      npq_ready;
  logic                      desc_valid;
  np_desc_t                  desc;
  logic                      desc_held;
  logic     [AXI_ADDR_W-1:0] araddr;
  logic     [           7:0] arlen;
  tc_t                       artc;
  logic                      arvalid;
  logic                      rd_request;
  logic                      rd_err_ur;
  hdr_log_t                  rd_hdr_log;
  logic                      rd_idle;

  frp_ib_bridge_wr u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .block_i      (block_i),
      .dl_up_i      (dl_up_i),
      .cfg_i        (cfg_i),
      .pq_valid_i   (pq_valid_i),
      .pq_ready_o   (pq_ready),
      .pq_i         (pq_i),
      .wdesc_valid_o(wdesc_valid),
      .wdesc_ready_i(wdesc_ready_i),
      .wdesc_o      (wdesc),
      .issue_request_o(wr_request),
      .issue_grant_i(wr_request),
      .awaddr_o     (awaddr),
      .awlen_o      (awlen),
      .awtc_o       (awtc),
      .awvalid_o    (awvalid),
      .awready_i    (awready_i),
      .aw_free_i    (!awvalid || awready_i),
      .out_room_i   (1'b1),
      .out_count_o  (),
      .bid_i        ('0),
      .bresp_i      (bresp_i),
      .bvalid_i     (bvalid_i),
      .bready_o     (bready),
      .msg_valid_o  (msg_valid),
      .msg_o        (msg),
      .p_retired_o  (p_retired),
      .err_ur_o     (wr_err_ur),
      .err_axi_o    (wr_err_axi),
      .hdr_log_o    (wr_hdr_log),
      .idle_o       (wr_idle)
  );

  frp_ib_bridge_rd u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .block_i     (block_i),
      .dl_up_i     (dl_up_i),
      .cfg_i       (cfg_i),
      .p_retired_i (p_retired),
      .mps_i       (mps_i),
      .npq_valid_i (npq_valid_i),
      .npq_ready_o (npq_ready),
      .npq_i       (npq_i),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready_i),
      .desc_o      (desc),
      .desc_held_o (desc_held),
      .issue_request_o(rd_request),
      .issue_grant_i(rd_request),
      .araddr_o    (araddr),
      .arlen_o     (arlen),
      .artc_o      (artc),
      .arvalid_o   (arvalid),
      .arready_i   (arready_i),
      .ar_free_i   (!arvalid || arready_i),
      .err_ur_o    (rd_err_ur),
      .hdr_log_o   (rd_hdr_log),
      .idle_o      (rd_idle)
  );

  // ===========================================================================
  // Posted arrivals and writes owed a B response
  // ===========================================================================

  // Issue, kind and the AXI push are decisions of stage B, read inside.
  logic               pq_take;
  logic               issue;
  logic               push;
  logic               b_pop;
  logic               aw_fire;
  logic               msi_issue;
  logic               msg_issue;
  logic [STAMP_W-1:0] issued;
  logic [STAMP_W-1:0] taken_q;
  logic [        8:0] pending_q;
  logic [        8:0] aw_owed_q;
  logic               blocked_q;
  logic [        1:0] in_flight;

  assign pq_take   = pq_valid_i && pq_ready;
  assign issue     = u_wr.b_issue;
  assign push      = u_wr.out_push;
  assign b_pop     = bvalid_i && bready;
  assign aw_fire   = awvalid && awready_i;
  assign msi_issue = push && (u_wr.b_kind_q == KIND_MSI);
  assign msg_issue = issue && (u_wr.b_kind_q == KIND_MSG);
  assign issued    = u_wr.issued_q;
  assign in_flight = 2'(u_wr.a_valid_q) + 2'(u_wr.b_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      pending_q <= '0;
      aw_owed_q <= '0;
      blocked_q <= 1'b0;
    end else if (flush_i) begin
      taken_q   <= '0;
      pending_q <= '0;
      aw_owed_q <= '0;
      blocked_q <= 1'b0;
    end else begin
      taken_q   <= taken_q + STAMP_W'(pq_take);
      pending_q <= pending_q + 9'(push) - 9'(b_pop);
      aw_owed_q <= aw_owed_q + 9'(aw_fire) - 9'(b_pop);
      blocked_q <= blocked_q || block_i;
    end
  end

  // ===========================================================================
  // Watched posted TLP
  // ===========================================================================

  // A TLP taken while watch_i is high and no other is watched is followed
  // to its end. A write ends at its own B response, found by counting the B
  // responses owed ahead of it, and a drop or a message ends at its issue.
  logic               w_valid_q;
  logic [STAMP_W-1:0] w_num_q;
  logic               w_issued_q;
  logic               w_write_q;
  logic [        8:0] w_ahead_q;
  logic               w_done_q;
  logic               w_issue;
  logic               w_open;
  logic               w_earlier;

  assign w_issue = w_valid_q && !w_issued_q && issue && (issued == w_num_q);
  assign w_open  = w_valid_q && !w_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q  <= 1'b0;
      w_num_q    <= '0;
      w_issued_q <= 1'b0;
      w_write_q  <= 1'b0;
      w_ahead_q  <= '0;
      w_done_q   <= 1'b0;
    end else if (flush_i) begin
      w_valid_q  <= 1'b0;
      w_issued_q <= 1'b0;
      w_write_q  <= 1'b0;
      w_ahead_q  <= '0;
      w_done_q   <= 1'b0;
    end else if (!w_valid_q || w_done_q) begin
      w_valid_q  <= 1'b0;
      w_issued_q <= 1'b0;
      w_write_q  <= 1'b0;
      w_done_q   <= 1'b0;
      if (pq_take && watch_i) begin
        w_valid_q <= 1'b1;
        w_num_q   <= taken_q;
      end
    end else if (w_issue) begin
      w_issued_q <= 1'b1;
      w_write_q  <= push;
      w_ahead_q  <= pending_q - 9'(b_pop);
      w_done_q   <= !push;
    end else if (w_write_q && !w_done_q && b_pop) begin
      if (w_ahead_q == '0) begin
        w_done_q <= 1'b1;
      end else begin
        w_ahead_q <= w_ahead_q - 1'b1;
      end
    end
  end

  // The watched TLP came before the one now at stage B
  logic [STAMP_W-1:0] retired_gap;

  assign retired_gap = w_num_q - p_retired;
  assign w_earlier   = w_issued_q;

  // ===========================================================================
  // Requests at the read stages
  // ===========================================================================

  // For the request at each stage, the posted TLPs received before it and
  // not yet taken (ahead) or not yet retired (owed), and whether the watched
  // TLP came before it. The counts stop at zero, so they stay exact however
  // long the request waits and however far the stamp falls behind.
  logic               np_take;
  logic               w_select;
  logic [STAMP_W-1:0] retired_next;
  logic [STAMP_W-1:0] retired_step;
  logic [STAMP_W-1:0] taken_next;
  logic [STAMP_W-1:0] a_ahead_q;
  logic [STAMP_W-1:0] b_ahead_q;
  logic [STAMP_W-1:0] a_owed_q;
  logic [STAMP_W-1:0] b_owed_q;
  logic               a_before_q;
  logic               b_before_q;
  logic [STAMP_W-1:0] a_ahead;
  logic [STAMP_W-1:0] a_owed;
  logic               a_before;
  logic [STAMP_W-1:0] a_watch_gap;
  logic [STAMP_W-1:0] b_watch_gap;

  function automatic logic [STAMP_W-1:0] less(input logic [STAMP_W-1:0] count,
                                               input logic [STAMP_W-1:0] step);
    return (count > step) ? count - step : '0;
  endfunction

  function automatic logic [STAMP_W-1:0] above(input logic [STAMP_W-1:0] stamp,
                                                input logic [STAMP_W-1:0] count);
    logic [STAMP_W-1:0] gap;
    gap = stamp - count;
    return gap[STAMP_W-1] ? '0 : gap;
  endfunction

  // Stamp of an arriving request
  logic stamp_window;

  assign stamp_window = (STAMP_W'(npq_i.stamp - taken_q) <= STAMP_W'(QUEUE_MAX))
                     || (STAMP_W'(taken_q - npq_i.stamp) < STAMP_W'(PASS_MAX));

  assign np_take      = npq_valid_i && npq_ready;
  assign w_select     = (!w_valid_q || w_done_q) && pq_take && watch_i;
  assign retired_next = u_wr.oldest_valid ? u_wr.oldest : issued;
  assign retired_step = retired_next - p_retired;
  assign taken_next   = taken_q + STAMP_W'(pq_take);
  assign a_watch_gap  = u_rd.a_stamp_q - w_num_q;
  assign b_watch_gap  = u_rd.b_stamp_q - w_num_q;

  // Stage A after this cycle's takes and retirements
  assign a_ahead      = less(a_ahead_q, STAMP_W'(pq_take));
  assign a_owed       = less(a_owed_q, retired_step);
  assign a_before     = w_select ? (a_ahead_q != '0) : a_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_ahead_q  <= '0;
      a_owed_q   <= '0;
      a_before_q <= 1'b0;
      b_ahead_q  <= '0;
      b_owed_q   <= '0;
      b_before_q <= 1'b0;
    end else if (flush_i) begin
      a_ahead_q  <= '0;
      a_owed_q   <= '0;
      a_before_q <= 1'b0;
      b_ahead_q  <= '0;
      b_owed_q   <= '0;
      b_before_q <= 1'b0;
    end else begin
      if (np_take) begin
        a_ahead_q <= above(npq_i.stamp, taken_next);
        a_owed_q  <= above(npq_i.stamp, retired_next);
        if (w_select) begin
          a_before_q <= ($signed(npq_i.stamp - taken_q) > 0);
        end else begin
          a_before_q <= w_valid_q && !w_done_q && ($signed(npq_i.stamp - w_num_q) > 0);
        end
      end else begin
        a_ahead_q  <= a_ahead;
        a_owed_q   <= a_owed;
        a_before_q <= a_before;
      end
      if (u_rd.a_advance) begin
        b_ahead_q  <= a_ahead;
        b_owed_q   <= a_owed;
        b_before_q <= a_before;
      end else begin
        b_ahead_q  <= less(b_ahead_q, STAMP_W'(pq_take));
        b_owed_q   <= less(b_owed_q, retired_step);
        b_before_q <= w_select ? (b_ahead_q != '0) : b_before_q;
      end
    end
  end

  // A request that was ordered in the last cycle and is still held
  logic a_held_ordered_q;
  logic b_took_ordered_q;
  logic b_held_ordered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_held_ordered_q <= 1'b0;
      b_took_ordered_q <= 1'b0;
      b_held_ordered_q <= 1'b0;
    end else begin
      a_held_ordered_q <= u_rd.a_valid_q && u_rd.a_ordered && !u_rd.a_advance && !flush_i
                       && !block_i;
      b_took_ordered_q <= u_rd.a_advance && u_rd.a_ordered && !flush_i && !block_i;
      b_held_ordered_q <= u_rd.b_valid_q && u_rd.ordered && !u_rd.b_issue && !flush_i
                       && !block_i;
    end
  end

  // ===========================================================================
  // Outstanding write numbers relative to the watched TLP
  // ===========================================================================

  // Offsets are taken back from the issue count, so an older number has a
  // larger offset. Slot positions count from the FIFO head.
  logic [M_WR_OUT-1:0] slot_live;
  logic [M_WR_OUT-1:0] slot_recent;
  logic [M_WR_OUT-1:0] slot_order;
  logic [ STAMP_W-1:0] w_offset;
  logic [ STAMP_W-1:0] behind;

  assign w_offset = issued - w_num_q;
  assign behind   = issued - p_retired;

  // A live slot holds an older number, so a larger offset, than the slot
  // behind it
  logic [M_WR_OUT-1:0] slot_sorted;

  always_comb begin
    for (int slot = 0; slot < M_WR_OUT; slot++) begin
      logic [OUT_PTR_W-1:0] next;
      logic [OUT_PTR_W-1:0] next_position;
      next = OUT_PTR_W'(slot + 1);
      next_position = next - u_wr.u_outstanding.rd_ptr_q;
      slot_sorted[slot] = (next_position == '0)
          || (9'(next_position) >= 9'(u_wr.u_outstanding.count_q))
          || ((issued - u_wr.u_outstanding.mem_q[slot]) > (issued - u_wr.u_outstanding.mem_q[next]));
    end
  end

  always_comb begin
    for (int slot = 0; slot < M_WR_OUT; slot++) begin
      logic [OUT_PTR_W-1:0] position;
      logic [  STAMP_W-1:0] offset;
      position = OUT_PTR_W'(slot) - u_wr.u_outstanding.rd_ptr_q;
      offset = issued - u_wr.u_outstanding.mem_q[slot];
      slot_live[slot] = (9'(position) < 9'(u_wr.u_outstanding.count_q))
                     || (u_wr.u_outstanding.count_q == M_WR_OUT);
      slot_recent[slot] = (offset != '0) && (offset <= behind);
      slot_order[slot] = (offset != '0)
          && (!(w_write_q && !w_done_q)
              || ((9'(position) < w_ahead_q) ? (offset > w_offset)
                  : (9'(position) == w_ahead_q) ? (offset == w_offset) : (offset < w_offset)));
    end
  end

`ifdef FORMAL

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Environment
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (blocked_q) begin
      assume (block_i || flush_i);
    end
    if (bvalid_i) begin
      assume (aw_owed_q != '0);
    end
    if (npq_valid_i) begin
      assume (stamp_window);
    end
  end

`ifdef FRP_POSTED_BOUND

  // The bound task proves the write path alone: the FIFO of writes owed a B
  // holds their numbers in issue order, none older than the retired count,
  // and the retired count stays within P_BEHIND_MAX of the issue count.
  always_comb begin
    if (rst_ni && !init_q) begin
      l_pending : assert (9'(u_wr.u_outstanding.count_q) == pending_q);
      l_aw_owed :
      assert ((10'(pending_q) == 10'(aw_owed_q) + 10'(u_wr.aw_valid_q)) && (pending_q <= 9'(M_WR_OUT)));
      l_fifo :
      assert (u_wr.u_outstanding.wr_ptr_q
          == OUT_PTR_W'(u_wr.u_outstanding.rd_ptr_q + u_wr.u_outstanding.count_q));
      l_retired : assert (behind <= STAMP_W'(P_BEHIND_MAX));
      l_behind_flag : assert (u_wr.behind_full_q || (behind < STAMP_W'(P_BEHIND_MAX)));
      l_write_recent : assert (&(~slot_live | slot_recent));
      l_write_sorted : assert (&slot_sorted);
    end
  end

`else

  // What the bound task proves
  always_comb begin
    if (rst_ni && !init_q) begin
      assume (behind <= STAMP_W'(P_BEHIND_MAX));
      assume (u_wr.behind_full_q || (behind < STAMP_W'(P_BEHIND_MAX)));
      assume (&(~slot_live | slot_recent));
      assume (&slot_sorted);
    end
  end

  // Proved
  always_comb begin
    if (rst_ni && !init_q) begin
      p_retired_behind : assert (!w_open || !retired_gap[STAMP_W-1]);
      p_msi_fenced : assert (!(msi_issue && w_earlier) || w_done_q);
      p_msg_fenced : assert (!(msg_issue && w_earlier) || w_done_q);
      p_read_ordered : assert (!(u_rd.ar_push && w_open) || !b_before_q);
      p_read_taken : assert (!u_rd.ar_push || (b_ahead_q == '0));
      p_read_released : assert (!(u_rd.b_valid_q && (b_owed_q == '0)) || u_rd.ordered);
      p_read_stays_ordered :
      assert ((!a_held_ordered_q || u_rd.a_ordered) && (!b_took_ordered_q || u_rd.ordered)
          && (!b_held_ordered_q || u_rd.ordered));
    end
  end

  // Lemmas of the read stages: a count above zero is the stamp's exact gap,
  // a kept result means nothing is owed, and a request owed nothing that has
  // not kept its result sees it from the compare.
  always_comb begin
    if (rst_ni && !init_q) begin
      l_retired_step : assert (flush_i || (retired_step <= behind));
      l_a_owed :
      assert (!u_rd.a_valid_q || (a_owed_q == '0)
          || ((STAMP_W'(u_rd.a_stamp_q - p_retired) == a_owed_q) && (a_owed_q <= STAMP_W'(OWED_MAX))));
      l_a_ahead :
      assert (!u_rd.a_valid_q || (a_ahead_q == '0)
          || ((STAMP_W'(u_rd.a_stamp_q - taken_q) == a_ahead_q) && (a_ahead_q <= STAMP_W'(QUEUE_MAX))
              && (a_owed_q == STAMP_W'(a_ahead_q + taken_q - p_retired))));
      l_a_kept : assert (!u_rd.a_valid_q || !u_rd.a_ordered_q || (a_owed_q == '0));
      l_a_fresh :
      assert (!u_rd.a_valid_q || u_rd.a_ordered_q || (a_owed_q != '0) || !u_rd.a_gap[STAMP_W-1]);
      l_a_watch :
      assert (!(u_rd.a_valid_q && w_open && a_before_q)
          || ((a_watch_gap != '0) && (a_watch_gap <= a_owed_q)));
      l_b_owed :
      assert (!u_rd.b_valid_q || (b_owed_q == '0)
          || ((STAMP_W'(u_rd.b_stamp_q - p_retired) == b_owed_q) && (b_owed_q <= STAMP_W'(OWED_MAX))));
      l_b_ahead :
      assert (!u_rd.b_valid_q || (b_ahead_q == '0)
          || ((STAMP_W'(u_rd.b_stamp_q - taken_q) == b_ahead_q) && (b_ahead_q <= STAMP_W'(QUEUE_MAX))
              && (b_owed_q == STAMP_W'(b_ahead_q + taken_q - p_retired))));
      l_b_kept : assert (!u_rd.b_valid_q || !u_rd.b_ordered_q || (b_owed_q == '0));
      l_b_fresh :
      assert (!u_rd.b_valid_q || u_rd.b_ordered_q || (b_owed_q != '0) || !u_rd.b_gap[STAMP_W-1]);
      l_b_watch :
      assert (!(u_rd.b_valid_q && w_open && b_before_q)
          || ((b_watch_gap != '0) && (b_watch_gap <= b_owed_q)));
    end
  end

  // Lemmas: the pipeline holds the TLPs taken and not issued, the FIFO holds
  // the writes owed a B in issue order, and the watched TLP sits in its place.
  always_comb begin
    if (rst_ni && !init_q) begin
      l_taken :
      assert (blocked_q ? (STAMP_W'(taken_q - issued) <= 2)
          : (taken_q - issued == STAMP_W'(in_flight)));
      l_pending : assert (9'(u_wr.u_outstanding.count_q) == pending_q);
      l_aw_owed :
      assert ((10'(pending_q) == 10'(aw_owed_q) + 10'(u_wr.aw_valid_q)) && (pending_q <= 9'(M_WR_OUT)));
      l_slots : assert (&(~slot_live | slot_order));
      l_watch_taken :
      assert (!w_open || (STAMP_W'(taken_q - w_num_q) != '0)
          && (STAMP_W'(taken_q - w_num_q) <= STAMP_W'(P_BEHIND_MAX) + 2));
      l_watch_waits :
      assert (!w_valid_q || w_issued_q || (STAMP_W'(w_num_q - issued) < 2'(in_flight))
          || (blocked_q && (STAMP_W'(w_num_q - issued) <= 2)));
      l_watch_issued :
      assert (!w_issued_q || w_done_q || ((w_offset != '0) && (w_offset <= STAMP_W'(P_BEHIND_MAX))));
      l_watch_write : assert (!(w_write_q && !w_done_q) || (w_ahead_q < pending_q));
      l_watch_drop : assert (!w_issued_q || w_write_q || w_done_q);
      l_watch_idle : assert (w_valid_q || !(w_issued_q || w_write_q || w_done_q));
      l_watch_done : assert (w_issued_q || !(w_write_q || w_done_q));
      l_fifo :
      assert (u_wr.u_outstanding.wr_ptr_q
          == OUT_PTR_W'(u_wr.u_outstanding.rd_ptr_q + u_wr.u_outstanding.count_q));
    end
  end

`endif

`else

  // Environment, checked on the stimulus
  m_block_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) blocked_q |-> (block_i || flush_i));
  m_b_owed :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> (aw_owed_q != '0));
  m_stamp_window :
  assume property (@(posedge clk_i) disable iff (!rst_ni) npq_valid_i |-> stamp_window);

  // Same properties as the proof
  p_retired_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_open |-> !retired_gap[STAMP_W-1]);
  p_msi_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (msi_issue && w_earlier) |-> w_done_q);
  p_msg_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (msg_issue && w_earlier) |-> w_done_q);
  p_read_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_rd.ar_push && w_open) |-> !b_before_q);
  p_read_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_rd.ar_push |-> (b_ahead_q == '0));
  p_read_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_rd.b_valid_q && (b_owed_q == '0)) |-> u_rd.ordered);
  p_read_stays_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!a_held_ordered_q || u_rd.a_ordered) && (!b_took_ordered_q || u_rd.ordered)
          && (!b_held_ordered_q || u_rd.ordered));

  // Lemmas of the proof
  l_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      blocked_q ? (STAMP_W'(taken_q - issued) <= 2) : (taken_q - issued == STAMP_W'(in_flight)));
  l_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      9'(u_wr.u_outstanding.count_q) == pending_q);
  l_aw_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (10'(pending_q) == 10'(aw_owed_q) + 10'(u_wr.aw_valid_q)) && (pending_q <= 9'(M_WR_OUT)));
  l_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &(~slot_live | slot_order));
  l_watch_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_open || (STAMP_W'(taken_q - w_num_q) != '0)
          && (STAMP_W'(taken_q - w_num_q) <= STAMP_W'(P_BEHIND_MAX) + 2));
  l_watch_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_valid_q || w_issued_q || (STAMP_W'(w_num_q - issued) < 2'(in_flight)) || (blocked_q
          && (STAMP_W'(w_num_q - issued) <= 2)));
  l_watch_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_issued_q || w_done_q || ((w_offset != '0) && (w_offset <= STAMP_W'(P_BEHIND_MAX))));
  l_watch_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(w_write_q && !w_done_q) || (w_ahead_q < pending_q));
  l_watch_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_issued_q || w_write_q || w_done_q);
  l_watch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_q || !(w_issued_q || w_write_q || w_done_q));
  l_watch_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_issued_q || !(w_write_q || w_done_q));
  l_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) behind <= STAMP_W'(P_BEHIND_MAX));
  l_behind_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_wr.behind_full_q || (behind < STAMP_W'(P_BEHIND_MAX)));
  l_write_recent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &(~slot_live | slot_recent));
  l_write_sorted : assert property (@(posedge clk_i) disable iff (!rst_ni) &slot_sorted);
  l_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_wr.u_outstanding.wr_ptr_q == OUT_PTR_W'(u_wr.u_outstanding.rd_ptr_q + u_wr.u_outstanding.count_q));
  l_retired_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i || (retired_step <= behind));
  l_a_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.a_valid_q || (a_owed_q == '0)
          || ((STAMP_W'(u_rd.a_stamp_q - p_retired) == a_owed_q) && (a_owed_q <= STAMP_W'(OWED_MAX))));
  l_a_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.a_valid_q || (a_ahead_q == '0)
          || ((STAMP_W'(u_rd.a_stamp_q - taken_q) == a_ahead_q) && (a_ahead_q <= STAMP_W'(QUEUE_MAX))
              && (a_owed_q == STAMP_W'(a_ahead_q + taken_q - p_retired))));
  l_a_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.a_valid_q || !u_rd.a_ordered_q || (a_owed_q == '0));
  l_a_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.a_valid_q || u_rd.a_ordered_q || (a_owed_q != '0) || !u_rd.a_gap[STAMP_W-1]);
  l_a_watch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_rd.a_valid_q && w_open && a_before_q) || ((a_watch_gap != '0) && (a_watch_gap <= a_owed_q)));
  l_b_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.b_valid_q || (b_owed_q == '0)
          || ((STAMP_W'(u_rd.b_stamp_q - p_retired) == b_owed_q) && (b_owed_q <= STAMP_W'(OWED_MAX))));
  l_b_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.b_valid_q || (b_ahead_q == '0)
          || ((STAMP_W'(u_rd.b_stamp_q - taken_q) == b_ahead_q) && (b_ahead_q <= STAMP_W'(QUEUE_MAX))
              && (b_owed_q == STAMP_W'(b_ahead_q + taken_q - p_retired))));
  l_b_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.b_valid_q || !u_rd.b_ordered_q || (b_owed_q == '0));
  l_b_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rd.b_valid_q || u_rd.b_ordered_q || (b_owed_q != '0) || !u_rd.b_gap[STAMP_W-1]);
  l_b_watch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_rd.b_valid_q && w_open && b_before_q) || ((b_watch_gap != '0) && (b_watch_gap <= b_owed_q)));

`endif

endmodule
