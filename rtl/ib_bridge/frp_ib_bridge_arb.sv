// =============================================================================
// frp_ib_bridge_arb.sv : weighted round robin between the two VCs
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge_arb
  import frp_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [VCS-1:0][VC_WEIGHT_W-1:0] weight_i,
    input  logic [VCS-1:0]                  request_i,
    output logic [VCS-1:0]                  grant_o
);

  // ===========================================================================
  // Turn
  // ===========================================================================

  // The VC whose turn it is wins while it requests. A turn ends after
  // weight + 1 grants, or at once when its VC has nothing to issue and the
  // other VC takes the grant, which then counts as the first of its own turn.
  // A round starts with a turn of VC0, or with any grant after a turn of VC1
  // that found VC1 idle, and its weights are sampled then.
  vc_e                             turn_q;
  logic [   VC_WEIGHT_W:0]         used_q;
  logic [VCS-1:0][VC_WEIGHT_W-1:0] weight_q;
  logic [VCS-1:0][VC_WEIGHT_W-1:0] weight;
  vc_e                             pick;
  vc_e                             other;
  logic                            any;
  logic                            round_start;
  logic [   VC_WEIGHT_W:0]         count;
  logic                            turn_ends;

  assign other       = (turn_q == VC0) ? VC1 : VC0;
  assign any         = |request_i;
  assign pick        = request_i[turn_q] ? turn_q : other;
  assign round_start = ((turn_q == VC0) && (used_q == '0)) || ((turn_q == VC1) && !request_i[VC1]);
  assign weight      = round_start ? weight_i : weight_q;

  always_comb begin
    grant_o       = '0;
    grant_o[pick] = any;
  end

  assign count     = (pick == turn_q) ? used_q + 1'b1 : (VC_WEIGHT_W + 1)'(1);
  assign turn_ends = (count > (VC_WEIGHT_W + 1)'(weight[pick]));

  // ===========================================================================
  // State
  // ===========================================================================

  // The turn is kept over cycles with no request, because the shared AW and
  // AR registers leave gaps between grants and a turn restarted in each gap
  // would always favour VC0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q   <= VC0;
      used_q   <= '0;
      weight_q <= '0;
    end else if (any) begin
      turn_q <= turn_ends ? ((pick == VC0) ? VC1 : VC0) : pick;
      used_q <= turn_ends ? '0 : count;
      if (round_start) begin
        weight_q <= weight_i;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_arb_onehot, $onehot0(grant_o))
  `FRP_ASSERT(a_arb_granted, any |-> |(grant_o & request_i))
  `FRP_ASSERT(a_arb_used_range, used_q <= (VC_WEIGHT_W + 1)'(weight_q[turn_q]))
  `FRP_COVER(cov_arb_turn_given, request_i[other] && !request_i[turn_q])
  `FRP_COVER(cov_arb_both, &request_i)

endmodule
