// =============================================================================
// frp_rx_buf_credit.sv : receive credit returns and UpdateFC
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_credit
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
#(
    parameter int unsigned PQ_HDRS  = frp_pkg::PQ_HDRS,
    parameter int unsigned PQ_BYTES = frp_pkg::PQ_BYTES,
    parameter int unsigned NPQ_HDRS = frp_pkg::NPQ_HDRS
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  logic                                   dl_up_i,
    input  logic        [        15:0]             interval_i,
    input  rcv_credit_t                            rcv_i,
    input  logic        [RX_SLOTS-1:0]             drop_i,
    input  logic        [RX_SLOTS-1:0][       1:0] fc_index_i,
    input  logic        [RX_SLOTS-1:0][GCNT_W-1:0] end_granules_i,
    input  logic                                   pq_valid_i,
    input  logic                                   pq_ready_i,
    input  tlp_hdr_t                               pq_hdr_i,
    input  logic                                   npq_valid_i,
    input  logic                                   npq_ready_i,
    input  tlp_hdr_t                               npq_hdr_i,
    input  logic                                   done_i,
    input  logic        [  GCNT_W-1:0]             done_granules_i,
    output fc_credit_t  [         1:0]             available_o,
    output logic        [FC_TYPES-1:0]             updfc_req_o,
    output fc_credit_t  [FC_TYPES-1:0]             updfc_credit_o,
    input  logic        [FC_TYPES-1:0]             updfc_sent_i
);

  localparam int unsigned P_GRANULES = PQ_BYTES / GRANULE_BYTES;
  localparam int unsigned RET_W = 3;

  // ===========================================================================
  // Credits received
  // ===========================================================================

  logic [1:0][    RET_W-1:0] rcv_hdr;
  logic [1:0][FC_DATA_W-1:0] rcv_data;

  always_comb begin
    for (int unsigned kind = 0; kind < 2; kind++) begin
      rcv_hdr[kind]  = RET_W'(rcv_i.hdr[kind]);
      rcv_data[kind] = rcv_i.data[kind];
    end
  end

  // ===========================================================================
  // Credits returned
  // ===========================================================================

  logic [         1:0][    RET_W-1:0] ret_hdr;
  logic [         1:0][FC_DATA_W-1:0] ret_data;
  logic [         1:0][    RET_W-1:0] ret_hdr_q;
  logic [         1:0][FC_DATA_W-1:0] ret_data_q;
  logic [RX_SLOTS-1:0]                drop_q;
  logic [RX_SLOTS-1:0]                drop_np_q;
  logic [RX_SLOTS-1:0][   GCNT_W-1:0] drop_gran_q;
  logic [         1:0][    RET_W-1:0] drop_hdr;
  logic [         1:0][FC_DATA_W-1:0] drop_data;
  logic                               pq_pop;
  logic                               npq_pop;

  assign pq_pop  = pq_valid_i && pq_ready_i;
  assign npq_pop = npq_valid_i && npq_ready_i;

  // The dropped TLPs are registered before their credits are summed, which
  // keeps the sums off the commit decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else if (clear_i) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      drop_np_q[slot]   <= (fc_index_i[slot] == 2'(FC_NP));
      drop_gran_q[slot] <= end_granules_i[slot];
    end
  end

  always_comb begin
    drop_hdr  = '0;
    drop_data = '0;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        logic same;
        same            = drop_q[slot] && (drop_np_q[slot] == kind[0]);
        drop_hdr[kind]  = drop_hdr[kind] + RET_W'(same);
        drop_data[kind] = drop_data[kind] + (same ? FC_DATA_W'(drop_gran_q[slot]) : '0);
      end
    end
  end

  // Posted header credits
  //
  // A posted TLP with data returns its header credit only once its header has
  // been popped and its payload read, whichever comes last. Either side may
  // lead, and the payload job queue is no deeper than the header queue, so
  // this keeps both within the advertised 64 headers. lead_q counts payloads
  // read minus headers with data popped, and the header credit comes back
  // from the side that closes a TLP.
  localparam int unsigned LEAD_W = $clog2(PQ_HDRS) + 2;
  localparam logic signed [LEAD_W-1:0] LEAD_MAX = LEAD_W'(PQ_HDRS);
  localparam logic signed [LEAD_W-1:0] LEAD_MIN = -LEAD_W'(PQ_HDRS + 1);

  logic signed [LEAD_W-1:0] lead_q;
  logic                     pq_pop_data;
  logic                     ph_back;

  assign pq_pop_data = pq_pop && (tlp_granules(pq_hdr_i) != '0);

  always_comb begin
    if (lead_q > 0) begin
      ph_back = pq_pop_data;
    end else if (lead_q < 0) begin
      ph_back = done_i;
    end else begin
      ph_back = pq_pop_data && done_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else if (clear_i) begin
      lead_q <= '0;
    end else begin
      lead_q <= lead_q + LEAD_W'(done_i) - LEAD_W'(pq_pop_data);
    end
  end

  // The data credits of a finished posted payload are returned a cycle
  // later than its header, which keeps the payload reader's issue decision
  // off the credit adder.
  logic [FC_DATA_W-1:0] p_done_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_done_data_q <= '0;
    end else if (clear_i) begin
      p_done_data_q <= '0;
    end else begin
      p_done_data_q <= done_i ? FC_DATA_W'(done_granules_i) : '0;
    end
  end

  always_comb begin
    ret_hdr        = drop_hdr;
    ret_data       = drop_data;
    ret_hdr[FC_P]  = ret_hdr[FC_P] + RET_W'(pq_pop && !pq_pop_data) + RET_W'(ph_back);
    ret_data[FC_P] = ret_data[FC_P] + p_done_data_q;
    ret_hdr[FC_NP] = ret_hdr[FC_NP] + RET_W'(npq_pop);
  end

  // Returned credits reach the counters one cycle late, which keeps the
  // commit and the pops off the counter adders. A later return only delays
  // the UpdateFC that advertises it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_hdr_q  <= '0;
      ret_data_q <= '0;
    end else if (clear_i) begin
      ret_hdr_q  <= '0;
      ret_data_q <= '0;
    end else begin
      ret_hdr_q  <= ret_hdr;
      ret_data_q <= ret_data;
    end
  end

  // The data credits of a popped request are registered beside the other
  // returns and added to them after the register, which keeps the read of
  // the queue head off the return adder. They reach the counters in the
  // same cycle as before.
  logic [FC_DATA_W-1:0]                np_pop_data;
  logic [FC_DATA_W-1:0]                np_pop_data_q;
  logic [          1:0][FC_DATA_W-1:0] ret_data_sum;

  assign np_pop_data = npq_pop ? FC_DATA_W'(tlp_granules(npq_hdr_i)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_pop_data_q <= '0;
    end else if (clear_i) begin
      np_pop_data_q <= '0;
    end else begin
      np_pop_data_q <= np_pop_data;
    end
  end

  always_comb begin
    ret_data_sum        = ret_data_q;
    ret_data_sum[FC_NP] = ret_data_q[FC_NP] + np_pop_data_q;
  end

  frp_rx_buf_fc #(
      .RET_W  (RET_W),
      .ADV_PH (PQ_HDRS),
      .ADV_PD (P_GRANULES),
      .ADV_NPH(NPQ_HDRS),
      .ADV_NPD(NPQ_HDRS)
  ) u_fc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .dl_up_i       (dl_up_i),
      .interval_i    (interval_i),
      .rcv_hdr_i     (rcv_hdr),
      .rcv_data_i    (rcv_data),
      .ret_hdr_i     (ret_hdr_q),
      .ret_data_i    (ret_data_sum),
      .available_o   (available_o),
      .updfc_req_o   (updfc_req_o),
      .updfc_credit_o(updfc_credit_o),
      .updfc_sent_i  (updfc_sent_i)
  );

  `FRP_ASSERT(a_rxb_np_return,
              ($past(rst_ni) && !$past(clear_i)) |->
              (ret_data_sum[FC_NP] == $past(ret_data[FC_NP] + np_pop_data)))
  `FRP_ASSERT(a_rxb_lead_range, (lead_q <= LEAD_MAX) && (lead_q >= LEAD_MIN))
  `FRP_ASSERT_KNOWN(a_rxb_updfc_known, updfc_req_o)

endmodule
