// =============================================================================
// frp_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef FRP_ASSERT_SVH
`define FRP_ASSERT_SVH

// Assertions are off in synthesis and wherever FRP_NO_ASSERT is defined.
`ifndef SYNTHESIS
`ifndef FRP_NO_ASSERT
`define FRP_ASSERT_ON
`endif
`endif

`ifdef FRP_ASSERT_ON

// Checks are off at time 0 as well as in reset. A simulator that starts from
// random values can see a clock edge at time 0, before any reset was applied.
`define FRP_ASSERT_OFF(rst_n) (!(rst_n) || ($time == 0))

// property holds on every clock out of reset
`define FRP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (`FRP_ASSERT_OFF(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// valid stays up with stable payload until ready
`define FRP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (`FRP_ASSERT_OFF(rst_n)) \
      ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

// signal is never unknown out of reset
`define FRP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (`FRP_ASSERT_OFF(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define FRP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (`FRP_ASSERT_OFF(rst_n)) (prop));

`else

`define FRP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define FRP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define FRP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define FRP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
