// =============================================================================
// frp_formal_ctm_tb.sv : random stimulus for the containment harness
// =============================================================================

`timescale 1ns / 1ps

module frp_formal_ctm_tb;

  import frp_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned RESP_MAX = 6;
  localparam int unsigned STALL_MAX = 4;
  localparam int unsigned DRAIN_LAT = 3;
  localparam int unsigned LINK_LAT = 12;
  localparam int unsigned STALE_CYC = 2;
  localparam int unsigned RESP_W = $clog2(RESP_MAX + 1);

  logic              clk;
  logic              rst_n;
  logic              trigger;
  logic              auto_restart;
  logic              release_write;
  logic              drained;
  logic              link_idle;
  logic [       1:0] count_clear;
  logic [RESP_W-1:0] owed;
  logic              beat_ready;

  frp_formal_ctm #(
      .RESP_MAX (RESP_MAX),
      .STALL_MAX(STALL_MAX),
      .DRAIN_LAT(DRAIN_LAT),
      .LINK_LAT (LINK_LAT),
      .STALE_CYC(STALE_CYC)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .trigger_i     (trigger),
      .auto_restart_i(auto_restart),
      .release_i     (release_write),
      .drained_i     (drained),
      .link_idle_i   (link_idle),
      .count_clear_i (count_clear),
      .owed_i        (owed),
      .beat_ready_i  (beat_ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic int unsigned pick(input int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1);
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  int unsigned entries;
  int unsigned auto_exits;
  int unsigned release_exits;
  int unsigned release_waits;
  int unsigned at_bound;
  int unsigned retriggers;
  int unsigned clashes;
  int unsigned late_clashes;

  initial begin
    entries       = 0;
    auto_exits    = 0;
    release_exits = 0;
    release_waits = 0;
    at_bound      = 0;
    retriggers    = 0;
    clashes       = 0;
    late_clashes  = 0;

    rst_n         = 1'b0;
    trigger       = 1'b0;
    auto_restart  = 1'b0;
    release_write = 1'b0;
    drained       = 1'b1;
    link_idle     = 1'b0;
    count_clear   = '0;
    owed          = '0;
    beat_ready    = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Trigger, release and counters
      trigger       = u_harness.ctm.active ? (pick(40) == 0) : (pick(30) == 0);
      release_write = (pick(u_harness.in_release ? 6 : 25) == 0);
      count_clear   = {(pick(3000) == 0), (pick(3000) == 0)};
      if (pick(200) == 0) begin
        auto_restart = !auto_restart;
      end
      owed = RESP_W'(pick(RESP_MAX + 1));

      // Fabric ready, with at most STALL_MAX stalls in one drain
      beat_ready = (pick(3) != 0) || (u_harness.stalls_q >= STALL_MAX - 1);

      // Drained and link idle within their rules, otherwise random
      drained = (pick(2) == 0);
      link_idle = (pick(3) == 0);
      if (u_harness.in_drain) begin
        if ((u_harness.elapsed_q > STALE_CYC) && (u_harness.owed_q != 0)) begin
          drained = 1'b0;
        end
        if ((u_harness.owed_q == 0) && (u_harness.zero_age_q >= DRAIN_LAT)) begin
          drained = 1'b1;
        end
        if (u_harness.elapsed_q >= LINK_LAT) begin
          link_idle = 1'b1;
        end
      end

      #1;
      if (!u_harness.ctm.active && trigger) begin
        entries++;
      end
      if (u_harness.ctm.active && trigger) begin
        retriggers++;
      end
      if (u_harness.clash) begin
        clashes++;
        if (drained && link_idle && (u_harness.in_release || u_harness.settled)) begin
          late_clashes++;
        end
      end
      if (u_harness.in_drain && (u_harness.elapsed_q == u_harness.bound)) begin
        at_bound++;
      end
      if (u_harness.in_release && !release_write && !u_harness.release_seen_q) begin
        release_waits++;
      end
      if (u_harness.ctm.clear && u_harness.drain_q) begin
        auto_exits++;
      end
      if (u_harness.ctm.clear && u_harness.release_state_q) begin
        release_exits++;
      end
    end

    $display(
        "ctm harness: %0d cycles, %0d containments, %0d ended from drain, %0d from release, %0d at the bound, %0d retriggers, %0d release waits, %0d clashes, %0d with the drain complete",
        CYCLES, entries, auto_exits, release_exits, at_bound, retriggers, release_waits, clashes,
        late_clashes);
    if ((entries == 0) || (auto_exits == 0) || (release_exits == 0) || (at_bound == 0)
        || (retriggers == 0) || (release_waits == 0) || (clashes == 0) || (late_clashes == 0)) begin
      $fatal(1, "ctm harness: stimulus missed a case");
    end
    $finish;
  end

endmodule
