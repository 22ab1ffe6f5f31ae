// =============================================================================
// frp_rx_buf_np_age.sv : non-posted request stamp ageing
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_np_age
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
#(
    parameter int unsigned DEPTH = frp_pkg::NPQ_HDRS,
    parameter int unsigned CNT_W = $clog2(DEPTH) + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        flush_i,
    input  logic    [      STAMP_W-1:0] p_count_i,
    input  logic    [        CNT_W-1:0] npq_count_i,
    input  logic                        npq_valid_i,
    input  logic                        npq_ready_i,
    input  logic    [      STAMP_W-1:0] peek_stamp_i,
    input  rx_req_t                     npq_head_i,
    output logic    [$clog2(DEPTH)-1:0] peek_index_o,
    output rx_req_t                     npq_o
);

  logic [  CNT_W-1:0] np_aged_q;
  logic [STAMP_W-1:0] np_age;
  logic               np_aged;
  logic               np_pop;

  assign np_pop  = npq_valid_i && npq_ready_i;

  // Stamp ageing
  //
  // A request may wait in the queue while any number of posted TLPs pass it,
  // and its stamp would then fall more than a stamp range behind the count.
  // Stamps rise from the head, so the aged requests are a prefix of the
  // queue. The first request not yet known aged is checked in every cycle,
  // and an aged head leaves with a stamp of STAMP_AGE behind the count, which
  // the bridge sees as ordered. The count rises by at most RX_SLOTS a cycle,
  // so a request is checked well before its gap can wrap.
  assign np_age  = p_count_i - peek_stamp_i;
  assign np_aged = (np_aged_q < npq_count_i) && (np_age >= STAMP_W'(STAMP_AGE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_aged_q <= '0;
    end else if (clear_i || flush_i) begin
      np_aged_q <= '0;
    end else begin
      np_aged_q <= np_aged_q + CNT_W'(np_aged) - CNT_W'(np_pop && ((np_aged_q != '0) || np_aged));
    end
  end

  // First request not yet known aged
  assign peek_index_o = np_aged_q[$clog2(DEPTH)-1:0];

  // A head that becomes head behind a popped one may not have been compared
  // yet, so its own age is checked as it leaves as well.
  logic [STAMP_W-1:0] np_head_age;

  assign np_head_age = p_count_i - npq_head_i.stamp;

  always_comb begin
    npq_o = npq_head_i;
    if ((np_aged_q != '0) || (np_head_age >= STAMP_W'(STAMP_AGE))) begin
      npq_o.stamp = p_count_i - STAMP_W'(STAMP_AGE);
    end
  end

  `FRP_ASSERT(a_rxb_np_stamp_recent,
              npq_valid_i |-> (32'(STAMP_W'(p_count_i - npq_o.stamp)) <= STAMP_AGE))
  `FRP_ASSERT(a_rxb_np_aged_range, np_aged_q <= npq_count_i)

endmodule
