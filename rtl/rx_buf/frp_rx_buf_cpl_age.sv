// =============================================================================
// frp_rx_buf_cpl_age.sv : completion stamp ageing by queue marks
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_cpl_age
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
#(
    parameter int unsigned CQ_CNT_W = $clog2(frp_pkg::CPLQ_HDRS) + 1,
    parameter vc_e         VC       = VC0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic    [ STAMP_W-1:0] p_count_i,
    input  logic    [CQ_CNT_W-1:0] cq_count_i,
    input  logic                   cq_valid_i,
    input  logic                   cq_ready_i,
    input  rx_cpl_t                cq_head_i,
    output rx_cpl_t                cq_o
);

  // Completion stamp ageing
  //
  // A completion waits here while the tracker's chunk ring is full, which
  // lasts as long as the fabric holds its read data, and any number of posted
  // TLPs can pass it meanwhile. The queue sits in RAM and cannot be searched,
  // so marks record the queue count and the posted count every CPL_MARK_GAP
  // posted TLPs. Every completion counted by a mark has a stamp at or before
  // the mark's, so once the oldest mark is STAMP_AGE old its completions are
  // aged. A completion is covered before it is CPL_MARK_GAP + STAMP_AGE +
  // 3 * RX_SLOTS posted TLPs old, less than half the stamp range, so its
  // stamp is read correctly until then. An aged head leaves with the stamp
  // of an aged request.
  //
  // The queue is shared by both VCs and each VC keeps its own marks on its
  // own posted count. A mark counts the completions of either VC, and once
  // it is ripe the completions of this VC among them are aged. The head is
  // given the stamp of this instance only when it is of this VC.
  localparam int unsigned MARK_IDX_W = $clog2(CPL_MARKS + 1);

  logic [CPL_MARKS-1:0]               cpl_mark_valid_q;
  logic [CPL_MARKS-1:0][CQ_CNT_W-1:0] cpl_mark_count_q;
  logic [CPL_MARKS-1:0][ STAMP_W-1:0] cpl_mark_stamp_q;
  logic [CPL_MARKS-1:0]               cpl_mark_valid_d;
  logic [CPL_MARKS-1:0][CQ_CNT_W-1:0] cpl_mark_count_d;
  logic [CPL_MARKS-1:0][ STAMP_W-1:0] cpl_mark_stamp_d;
  logic [  STAMP_W-1:0]               cpl_last_mark_q;
  logic [ CQ_CNT_W-1:0]               cpl_aged_q;
  logic [ CQ_CNT_W-1:0]               cpl_aged_d;
  logic [  STAMP_W-1:0]               cpl_mark_age;
  logic [  STAMP_W-1:0]               cpl_mark_gap;
  logic [  STAMP_W-1:0]               cpl_head_age;
  logic                               cpl_mark_ripe;
  logic                               cpl_mark_take;
  logic                               cq_pop;

  assign cq_pop        = cq_valid_i && cq_ready_i;
  assign cpl_mark_age  = p_count_i - cpl_mark_stamp_q[0];
  assign cpl_mark_gap  = p_count_i - cpl_last_mark_q;
  assign cpl_mark_ripe = cpl_mark_valid_q[0] && (cpl_mark_age >= STAMP_W'(STAMP_AGE));
  assign cpl_mark_take = (cpl_mark_gap >= STAMP_W'(CPL_MARK_GAP));

  always_comb begin
    logic [MARK_IDX_W-1:0] open_marks;

    cpl_mark_valid_d = cpl_mark_valid_q;
    cpl_mark_count_d = cpl_mark_count_q;
    cpl_mark_stamp_d = cpl_mark_stamp_q;
    cpl_aged_d       = cpl_aged_q - CQ_CNT_W'(cq_pop && (cpl_aged_q != '0));

    // Pop from every mark
    for (int unsigned mark = 0; mark < CPL_MARKS; mark++) begin
      if (cq_pop && (cpl_mark_count_q[mark] != '0)) begin
        cpl_mark_count_d[mark] = cpl_mark_count_q[mark] - 1'b1;
      end
    end

    // Oldest mark ripe
    if (cpl_mark_ripe) begin
      cpl_aged_d = cpl_mark_count_d[0];
      for (int unsigned mark = 0; mark + 1 < CPL_MARKS; mark++) begin
        cpl_mark_valid_d[mark] = cpl_mark_valid_d[mark+1];
        cpl_mark_count_d[mark] = cpl_mark_count_d[mark+1];
        cpl_mark_stamp_d[mark] = cpl_mark_stamp_d[mark+1];
      end
      cpl_mark_valid_d[CPL_MARKS-1] = 1'b0;
    end

    // New mark behind the open ones
    open_marks = '0;
    for (int unsigned mark = 0; mark < CPL_MARKS; mark++) begin
      open_marks = open_marks + MARK_IDX_W'(cpl_mark_valid_d[mark]);
    end
    if (cpl_mark_take) begin
      for (int unsigned mark = 0; mark < CPL_MARKS; mark++) begin
        if (open_marks == MARK_IDX_W'(mark)) begin
          cpl_mark_valid_d[mark] = 1'b1;
          cpl_mark_count_d[mark] = cq_count_i - CQ_CNT_W'(cq_pop);
          cpl_mark_stamp_d[mark] = p_count_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_mark_valid_q <= '0;
      cpl_mark_count_q <= '0;
      cpl_mark_stamp_q <= '0;
      cpl_last_mark_q  <= '0;
      cpl_aged_q       <= '0;
    end else if (clear_i) begin
      cpl_mark_valid_q <= '0;
      cpl_mark_count_q <= '0;
      cpl_mark_stamp_q <= '0;
      cpl_last_mark_q  <= '0;
      cpl_aged_q       <= '0;
    end else begin
      cpl_mark_valid_q <= cpl_mark_valid_d;
      cpl_mark_count_q <= cpl_mark_count_d;
      cpl_mark_stamp_q <= cpl_mark_stamp_d;
      cpl_aged_q       <= cpl_aged_d;
      if (cpl_mark_take) begin
        cpl_last_mark_q <= p_count_i;
      end
    end
  end

  assign cpl_head_age = p_count_i - cq_head_i.stamp;

  always_comb begin
    cq_o = cq_head_i;
    if ((cpl_aged_q != '0) || (cpl_head_age >= STAMP_W'(STAMP_AGE))) begin
      cq_o.stamp = p_count_i - STAMP_W'(STAMP_AGE);
    end
  end
  `FRP_ASSERT(a_rxb_cq_stamp_recent,
              (cq_valid_i && (cq_head_i.vc == VC))
              |-> (32'(STAMP_W'(p_count_i - cq_o.stamp)) <= STAMP_AGE))
  `FRP_ASSERT(a_rxb_cpl_aged_range,
              cpl_aged_q <= (cpl_mark_valid_q[0] ? cpl_mark_count_q[0] : cq_count_i))
  `FRP_ASSERT(a_rxb_cpl_mark_room,
              cpl_mark_take |-> (!cpl_mark_valid_q[CPL_MARKS-1] || cpl_mark_ripe))
  `FRP_ASSERT(a_rxb_cpl_mark_young,
              cpl_mark_valid_q[0] |-> (32'(cpl_mark_age) < STAMP_AGE + RX_SLOTS))
  `FRP_ASSERT(a_rxb_cpl_mark_gap, 32'(cpl_mark_gap) < CPL_MARK_GAP + RX_SLOTS)
  `FRP_ASSERT(a_rxb_cpl_cover_bound,
              32'(CPL_MARK_GAP + STAMP_AGE + 3 * RX_SLOTS) < 2 ** (STAMP_W - 1))

  // The coverage summary merges the instances of a module by source line, so
  // each VC's point is written on a line of its own.
  if (VC == VC0) begin : g_cov_vc0
    `FRP_COVER(cov_rx_cpl_aged, cq_valid_i && (cq_head_i.vc == VC) && (cpl_aged_q != '0))
  end else begin : g_cov_vc1
    `FRP_COVER(cov_rx_cpl1_aged, cq_valid_i && (cq_head_i.vc == VC) && (cpl_aged_q != '0))
  end

endmodule
