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
  localparam int unsigned TREE_W = 2 ** $clog2(FC_DATA_W);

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

  // The new limit a is at or ahead of the old limit b, that is (a - b) mod
  // 2^N is below 2^(N-1). The sign bit of the difference is formed from a
  // tree of bit compares rather than a subtract, because synthesis maps a
  // subtract to a ripple of full adders and the UpdateFC ports arrive late.
  function automatic logic not_behind(input logic [FC_DATA_W-1:0] a, input logic [FC_DATA_W-1:0] b,
                                      input int unsigned width);
    logic [TREE_W-1:0] less;
    logic [TREE_W-1:0] same;
    less = '0;
    same = '1;
    for (int i = 0; i < width - 1; i++) begin
      less[i] = !a[i] && b[i];
      same[i] = (a[i] == b[i]);
    end
    for (int span = 1; span < TREE_W; span *= 2) begin
      for (int i = 0; i < TREE_W; i += 2 * span) begin
        less[i] = less[i+span] || (same[i+span] && less[i]);
        same[i] = same[i+span] && same[i];
      end
    end
    return (a[width-1] ^ b[width-1]) == less[0];
  endfunction

  logic [ FC_HDR_W-1:0] hdr_after;
  logic [FC_DATA_W-1:0] data_after;
  logic [ FC_HDR_W-1:0] hdr_room;
  logic [FC_DATA_W-1:0] data_room;
  logic                 hdr_ok;
  logic                 data_ok;
  logic [    SLOTS-1:0] slot_fits;

  // A TLP fits while (limit - (consumed + needed)) mod 2^N is at most 2^(N-1).
  // The limit less the consumed count is kept in a register of its own, so
  // the gate takes one subtract from flops ahead of the grant.
  assign hdr_after  = hdr_used_q + FC_HDR_W'(1);
  assign data_after = data_used_q + FC_DATA_W'(need_data_i);
  assign hdr_room   = hdr_avail_q - FC_HDR_W'(1);
  assign data_room  = data_avail_q - FC_DATA_W'(need_data_i);
  assign hdr_ok     = hdr_inf_q || (hdr_room <= HDR_HALF);
  assign data_ok    = data_inf_q || (need_data_i == '0) || (data_room <= DATA_HALF);

  // In the cycle of an UpdateFC a TLP that fits under the old limit is
  // granted when no UpdateFC of the type lowers the limit, and it is charged
  // against the new one. A passing UpdateFC that does not lower the limit
  // leaves at least the old credits available, and a failing one is dropped.
  // Only the slot's type and kind are used, which keeps DL_Up and the checks
  // off the grant, so a lower value holds the gate even when it fails them.
  assign ok_o       = loaded_q && hdr_ok && data_ok && (&slot_fits);
  assign blocked_o  = loaded_q && !ok_o;

  // ===========================================================================
  // UpdateFC
  // ===========================================================================

  logic       [SLOTS-1:0] slot_seen;
  logic       [SLOTS-1:0] slot_update;
  logic       [SLOTS-1:0] slot_good;
  logic       [SLOTS-1:0] slot_pick;
  logic       [SLOTS-1:0] update_bad;
  logic                   update_good;
  fc_credit_t [SLOTS-1:0] slot_avail;
  fc_credit_t [SLOTS-1:0] slot_rest;
  fc_credit_t             update_value;
  fc_credit_t             update_avail;
  fc_credit_t             update_rest;

  // The credits an UpdateFC would leave available may not exceed half the
  // counter range, and an infinite field must stay zero. A bad UpdateFC is
  // dropped whole. The compare is against the consumed count, not the old
  // limit, so a series of small steps cannot build up an over-advertisement,
  // and a passing UpdateFC never sets the limit below the consumed count.
  // Each UpdateFC of a beat is checked alone and the last good one is kept.
  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      logic hdr_bad;
      logic data_bad;

      // Offer before and after the TLP at the head
      slot_avail[e].hdr  = rx_fc_i[e].hdr - hdr_used_q;
      slot_avail[e].data = rx_fc_i[e].data - data_used_q;
      slot_rest[e].hdr   = rx_fc_i[e].hdr - hdr_after;
      slot_rest[e].data  = rx_fc_i[e].data - data_after;

      slot_seen[e] = rx_fc_i[e].valid && (rx_fc_i[e].fc_type == 2'(FC_TYPE))
                  && (rx_fc_i[e].kind == FC_KIND_UPDATE);
      slot_fits[e] = !slot_seen[e] || ((hdr_inf_q || not_behind(FC_DATA_W'(rx_fc_i[e].hdr),
                                                                FC_DATA_W'(hdr_limit_q), FC_HDR_W))
                                    && (data_inf_q || (need_data_i == '0)
                                        || not_behind(rx_fc_i[e].data, data_limit_q, FC_DATA_W)));

      // Check
      slot_update[e] = slot_seen[e] && loaded_q && dl_up_i && !init_valid_i;
      hdr_bad = hdr_inf_q ? (rx_fc_i[e].hdr != '0) : (slot_avail[e].hdr > HDR_HALF);
      data_bad = data_inf_q ? (rx_fc_i[e].data != '0) : (slot_avail[e].data > DATA_HALF);
      update_bad[e] = slot_update[e] && (hdr_bad || data_bad);
      slot_good[e] = slot_update[e] && !update_bad[e];
    end
  end

  // Last good UpdateFC. The values are chosen by AND and OR rather than a
  // multiplexer, which keeps synthesis from sharing one subtract behind the
  // choice and the grant.
  always_comb begin
    update_value = '0;
    update_avail = '0;
    update_rest  = '0;
    for (int e = 0; e < SLOTS; e++) begin
      fc_credit_t mask;
      slot_pick[e] = slot_good[e];
      for (int later = e + 1; later < SLOTS; later++) begin
        slot_pick[e] = slot_pick[e] && !slot_good[later];
      end
      mask         = {$bits(fc_credit_t){slot_pick[e]}};
      update_value = update_value | (fc_credit_t'({rx_fc_i[e].hdr, rx_fc_i[e].data}) & mask);
      update_avail = update_avail | (slot_avail[e] & mask);
      update_rest  = update_rest | (slot_rest[e] & mask);
    end
  end

  assign update_good = |slot_good;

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

      // A grant beside an UpdateFC is charged against the new limit
      if (update_good && !hdr_inf_q) begin
        hdr_avail_q <= consume_i ? update_rest.hdr : update_avail.hdr;
      end else if (consume_i) begin
        hdr_avail_q <= hdr_room;
      end
      if (update_good && !data_inf_q) begin
        data_avail_q <= consume_i ? update_rest.data : update_avail.data;
      end else if (consume_i) begin
        data_avail_q <= data_room;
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
