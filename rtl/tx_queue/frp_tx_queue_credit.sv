// =============================================================================
// frp_tx_queue_credit.sv : partner credit gate for one type
// =============================================================================

`include "frp_assert.svh"

module frp_tx_queue_credit
  import frp_pkg::*;
  import frp_tx_queue_pkg::*;
#(
    parameter int unsigned FC_TYPE = FC_P
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      dl_up_i,
    input  logic                      init_valid_i,
    input  fc_credit_t                init_i,
    input  dl_fc_slot_t [  SLOTS-1:0] rx_fc_i,
    input  logic        [DCRED_W-1:0] need_data_i,
    output logic                      ok_o,
    input  logic                      consume_i,
    output logic                      blocked_o,
    output logic        [  SLOTS-1:0] fcpe_o
);

  localparam logic [FC_HDR_W-1:0] HDR_HALF = FC_HDR_W'(1) << (FC_HDR_W - 1);
  localparam logic [FC_DATA_W-1:0] DATA_HALF = FC_DATA_W'(1) << (FC_DATA_W - 1);

  // ===========================================================================
  // State
  // ===========================================================================

  logic                 loaded_q;
  logic                 hdr_inf_q;
  logic                 data_inf_q;
  logic [ FC_HDR_W-1:0] hdr_limit_q;
  logic [FC_DATA_W-1:0] data_limit_q;
  logic [ FC_HDR_W-1:0] hdr_used_q;
  logic [FC_DATA_W-1:0] data_used_q;
  logic [ FC_HDR_W-1:0] hdr_avail_q;
  logic [FC_DATA_W-1:0] data_avail_q;

  // ===========================================================================
  // Gate
  // ===========================================================================

  logic                 update;
  logic [ FC_HDR_W-1:0] hdr_after;
  logic [FC_DATA_W-1:0] data_after;
  logic [ FC_HDR_W-1:0] hdr_room;
  logic [FC_DATA_W-1:0] data_room;
  logic                 hdr_ok;
  logic                 data_ok;

  // A TLP fits while (limit - (consumed + needed)) mod 2^N is at most 2^(N-1).
  // The limit less the consumed count is kept in a register of its own, so
  // the gate takes one subtract from flops ahead of the grant.
  assign hdr_after  = hdr_used_q + FC_HDR_W'(1);
  assign data_after = data_used_q + FC_DATA_W'(need_data_i);
  assign hdr_room   = hdr_avail_q - FC_HDR_W'(1);
  assign data_room  = data_avail_q - FC_DATA_W'(need_data_i);
  assign hdr_ok     = hdr_inf_q || (hdr_room <= HDR_HALF);
  assign data_ok    = data_inf_q || (need_data_i == '0) || (data_room <= DATA_HALF);

  // No TLP is granted in a cycle in which an UpdateFC of the type arrives. An
  // UpdateFC may lower the limit, and the grant would be checked against the
  // old one.
  assign ok_o       = loaded_q && hdr_ok && data_ok && !update;
  assign blocked_o  = loaded_q && !ok_o;

  // ===========================================================================
  // UpdateFC
  // ===========================================================================

  logic       [SLOTS-1:0] slot_update;
  logic       [SLOTS-1:0] update_bad;
  logic                   update_good;
  fc_credit_t             update_value;
  fc_credit_t             update_avail;

  // The credits an UpdateFC would leave available may not exceed half the
  // counter range, and an infinite field must stay zero. A bad UpdateFC is
  // dropped whole. The compare is against the consumed count, not the old
  // limit, so a series of small steps cannot build up an over-advertisement,
  // and a passing UpdateFC never sets the limit below the consumed count.
  // Each UpdateFC of a beat is checked alone and the last good one is kept.
  always_comb begin
    update_good  = 1'b0;
    update_value = '0;
    update_avail = '0;
    for (int e = 0; e < SLOTS; e++) begin
      logic [ FC_HDR_W-1:0] hdr_offer;
      logic [FC_DATA_W-1:0] data_offer;
      logic                 hdr_bad;
      logic                 data_bad;
      slot_update[e] = rx_fc_i[e].valid && (rx_fc_i[e].fc_type == 2'(FC_TYPE))
                    && (rx_fc_i[e].kind == FC_KIND_UPDATE) && loaded_q && dl_up_i && !init_valid_i;
      hdr_offer = rx_fc_i[e].hdr - hdr_used_q;
      data_offer = rx_fc_i[e].data - data_used_q;
      hdr_bad = hdr_inf_q ? (rx_fc_i[e].hdr != '0) : (hdr_offer > HDR_HALF);
      data_bad = data_inf_q ? (rx_fc_i[e].data != '0) : (data_offer > DATA_HALF);
      update_bad[e] = slot_update[e] && (hdr_bad || data_bad);
      if (slot_update[e] && !update_bad[e]) begin
        update_good       = 1'b1;
        update_value.hdr  = rx_fc_i[e].hdr;
        update_value.data = rx_fc_i[e].data;
        update_avail.hdr  = hdr_offer;
        update_avail.data = data_offer;
      end
    end
  end

  assign update = |slot_update;

  // An initial value above half the range is flagged by link control. The
  // limit is held to half the range so that the gate still opens.
  fc_credit_t init_limit;

  assign init_limit.hdr  = (init_i.hdr > HDR_HALF) ? HDR_HALF : init_i.hdr;
  assign init_limit.data = (init_i.data > DATA_HALF) ? DATA_HALF : init_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      hdr_inf_q    <= 1'b0;
      data_inf_q   <= 1'b0;
      hdr_limit_q  <= '0;
      data_limit_q <= '0;
      hdr_used_q   <= '0;
      data_used_q  <= '0;
      hdr_avail_q  <= '0;
      data_avail_q <= '0;
    end else if (clear_i) begin
      loaded_q     <= 1'b0;
      hdr_inf_q    <= 1'b0;
      data_inf_q   <= 1'b0;
      hdr_limit_q  <= '0;
      data_limit_q <= '0;
      hdr_used_q   <= '0;
      data_used_q  <= '0;
      hdr_avail_q  <= '0;
      data_avail_q <= '0;
    end else if (init_valid_i) begin
      loaded_q     <= 1'b1;
      hdr_inf_q    <= (init_i.hdr == '0);
      data_inf_q   <= (init_i.data == '0);
      hdr_limit_q  <= init_limit.hdr;
      data_limit_q <= init_limit.data;
      hdr_used_q   <= '0;
      data_used_q  <= '0;
      hdr_avail_q  <= init_limit.hdr;
      data_avail_q <= init_limit.data;
    end else begin
      if (update_good) begin
        hdr_limit_q  <= hdr_inf_q ? hdr_limit_q : update_value.hdr;
        data_limit_q <= data_inf_q ? data_limit_q : update_value.data;
      end
      if (consume_i) begin
        hdr_used_q  <= hdr_after;
        data_used_q <= data_after;
      end

      // No TLP is granted in the cycle of an UpdateFC
      if (consume_i) begin
        hdr_avail_q  <= hdr_room;
        data_avail_q <= data_room;
      end else if (update_good) begin
        hdr_avail_q  <= hdr_inf_q ? hdr_avail_q : update_avail.hdr;
        data_avail_q <= data_inf_q ? data_avail_q : update_avail.data;
      end
    end
  end

  assign fcpe_o = update_bad;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [ FC_HDR_W-1:0] hdr_left;
  logic [FC_DATA_W-1:0] data_left;

  logic                 consume_only;

  assign hdr_left     = hdr_limit_q - hdr_used_q;
  assign data_left    = data_limit_q - data_used_q;
  assign consume_only = consume_i && !clear_i && !init_valid_i;

  logic update_only;

  assign update_only = update_good && !clear_i;

  `FRP_ASSERT(a_txq_credit_consume_ok, consume_i |-> ok_o)
  `FRP_ASSERT(a_txq_credit_avail, (hdr_avail_q == hdr_left) && (data_avail_q == data_left))
  `FRP_ASSERT(a_txq_credit_no_race, !(consume_i && update))
  // never more in flight than the partner advertised
  `FRP_ASSERT(a_txq_credit_hdr_within, (consume_only && !hdr_inf_q) |=> (hdr_left <= HDR_HALF))
  `FRP_ASSERT(a_txq_credit_data_within, (consume_only && !data_inf_q) |=> (data_left <= DATA_HALF))
  // an accepted UpdateFC never leaves more than half the range available
  `FRP_ASSERT(a_txq_credit_hdr_update, (update_only && !hdr_inf_q) |=> (hdr_left <= HDR_HALF))
  `FRP_ASSERT(a_txq_credit_data_update, (update_only && !data_inf_q) |=> (data_left <= DATA_HALF))
  `FRP_ASSERT(a_txq_credit_init_limit,
              (init_valid_i && !clear_i) |=> ((hdr_left <= HDR_HALF) && (data_left <= DATA_HALF)))
  `FRP_ASSERT_KNOWN(a_txq_credit_fc_known, slot_update)

endmodule
