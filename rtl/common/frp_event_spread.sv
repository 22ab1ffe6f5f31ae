// =============================================================================
// frp_event_spread.sv : one error event a cycle from several
// =============================================================================

`include "frp_assert.svh"

module frp_event_spread #(
    parameter int unsigned EVENTS = 3,
    parameter int unsigned OWED_W = 3
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [EVENTS-1:0] events_i,
    output logic              event_o
);

  // Events of one cycle beyond the first are owed and passed on one a cycle.
  // The owed count saturates, so a burst past it loses the excess.
  localparam int unsigned TOTAL_W = OWED_W + 1;

  logic [ OWED_W-1:0] owed_q;
  logic [TOTAL_W-1:0] total;

  always_comb begin
    total = TOTAL_W'(owed_q);
    for (int unsigned k = 0; k < EVENTS; k++) begin
      total = total + TOTAL_W'(events_i[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (total > TOTAL_W'({OWED_W{1'b1}})) begin
      owed_q <= '1;
    end else if (total != '0) begin
      owed_q <= OWED_W'(total - 1'b1);
    end
  end

  assign event_o = (total != '0);

  `FRP_ASSERT_KNOWN(a_event_known, event_o)

endmodule
