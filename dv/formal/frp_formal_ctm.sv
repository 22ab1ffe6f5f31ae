// =============================================================================
// frp_formal_ctm.sv : containment sequencer harness with a flush model
// =============================================================================

module frp_formal_ctm
  import frp_pkg::*;
#(
    parameter int unsigned COUNT_W    = 3,
    parameter int unsigned SETTLE_CYC = 4,
    parameter int unsigned RESP_MAX   = 6,
    parameter int unsigned STALL_MAX  = 4,
    parameter int unsigned DRAIN_LAT  = 3,
    parameter int unsigned LINK_LAT   = 12,
    parameter int unsigned STALE_CYC  = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            trigger_i,
    input logic                            auto_restart_i,
    input logic                            release_i,
    input logic                            drained_i,
    input logic                            link_idle_i,
    input logic [                     1:0] count_clear_i,
    input logic [$clog2(RESP_MAX + 1)-1:0] owed_i,
    input logic                            beat_ready_i
);

  localparam int unsigned RESP_W = $clog2(RESP_MAX + 1);
  localparam int unsigned BOUND_MAX = RESP_MAX + STALL_MAX + DRAIN_LAT + SETTLE_CYC + LINK_LAT + 2;
  localparam int unsigned TIME_W = $clog2(BOUND_MAX + 1);

  // ===========================================================================
  // Design
  // ===========================================================================

  ctm_t               ctm;
  logic               wait_release;
  logic [COUNT_W-1:0] entered;
  logic [COUNT_W-1:0] retriggered;

  frp_regs_ctm #(
      .COUNT_W   (COUNT_W),
      .SETTLE_CYC(SETTLE_CYC)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .trigger_i     (trigger_i),
      .auto_restart_i(auto_restart_i),
      .release_i     (release_i),
      .drained_i     (drained_i),
      .link_idle_i   (link_idle_i),
      .count_clear_i (count_clear_i),
      .ctm_o         (ctm),
      .wait_o        (wait_release),
      .entered_o     (entered),
      .retriggered_o (retriggered)
  );

  // ===========================================================================
  // Flush model
  // ===========================================================================

  // Responses owed at the trigger leave at one beat per cycle in which the
  // fabric is ready. The counters run in the drain step only.
  logic              in_drain;
  logic              in_release;
  logic              enter;
  logic [RESP_W-1:0] owed_start_q;
  logic [RESP_W-1:0] owed_q;
  logic [TIME_W-1:0] elapsed_q;
  logic [TIME_W-1:0] stalls_q;
  logic [TIME_W-1:0] zero_age_q;
  logic              release_seen_q;
  logic [TIME_W-1:0] bound;
  logic [TIME_W-1:0] flushed_by;
  logic              settled;
  logic              drain_ok;

  assign in_drain   = ctm.active && !wait_release;
  assign in_release = ctm.active && wait_release;
  assign enter      = trigger_i && !ctm.active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_start_q <= '0;
      owed_q       <= '0;
      elapsed_q    <= '0;
      stalls_q     <= '0;
      zero_age_q   <= '0;
    end else if (enter) begin
      owed_start_q <= owed_i;
      owed_q       <= owed_i;
      elapsed_q    <= TIME_W'(1);
      stalls_q     <= '0;
      zero_age_q   <= '0;
    end else if (in_drain) begin
      elapsed_q <= elapsed_q + 1'b1;
      if (owed_q == '0) begin
        zero_age_q <= zero_age_q + 1'b1;
      end else if (beat_ready_i) begin
        owed_q <= owed_q - 1'b1;
      end else begin
        stalls_q <= stalls_q + 1'b1;
      end
    end
  end

  // A release and a trigger in one cycle: the trigger wins
  logic clash;
  logic manual_q;

  assign clash = ctm.active && trigger_i && release_i;

  // Release written since entry and not voided by a clash, and whether a
  // clash has left only a later release to end this containment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_seen_q <= 1'b0;
      manual_q       <= 1'b0;
    end else if (!ctm.active) begin
      release_seen_q <= 1'b0;
      manual_q       <= 1'b0;
    end else if (clash) begin
      release_seen_q <= 1'b0;
      manual_q       <= 1'b1;
    end else if (release_i) begin
      release_seen_q <= 1'b1;
    end
  end

  // Cycles from the trigger to the last cycle of the drain step. The last
  // response leaves at owed + stalls, drained follows within DRAIN_LAT, and
  // the check waits SETTLE_CYC cycles after entry.
  assign flushed_by = TIME_W'(owed_start_q) + stalls_q + TIME_W'(DRAIN_LAT) + TIME_W'(1);
  always_comb begin
    bound = TIME_W'(SETTLE_CYC + 1);
    if (flushed_by > bound) begin
      bound = flushed_by;
    end
    if (TIME_W'(LINK_LAT) > bound) begin
      bound = TIME_W'(LINK_LAT);
    end
  end

  assign settled  = (elapsed_q >= TIME_W'(SETTLE_CYC + 1));
  assign drain_ok = (owed_q == '0) && drained_i && link_idle_i;

  // ===========================================================================
  // Reference counters
  // ===========================================================================

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic               active_q;
  logic               drain_q;
  logic               release_state_q;
  logic               clash_q;
  logic               leave_ok_q;
  logic               restart_ok_q;
  logic               release_ok_q;
  logic [COUNT_W-1:0] entered_q;
  logic [COUNT_W-1:0] retriggered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      drain_q         <= 1'b0;
      release_state_q <= 1'b0;
      clash_q         <= 1'b0;
      leave_ok_q      <= 1'b0;
      restart_ok_q    <= 1'b0;
      release_ok_q    <= 1'b0;
      entered_q       <= '0;
      retriggered_q   <= '0;
    end else begin
      active_q        <= ctm.active;
      drain_q         <= in_drain;
      release_state_q <= in_release;
      clash_q         <= clash;
      leave_ok_q      <= settled && drain_ok;
      restart_ok_q    <= !clash && ((auto_restart_i && !manual_q) || release_i || release_seen_q);
      release_ok_q    <= !clash && (release_i || release_seen_q) && drained_i && link_idle_i;
      if (count_clear_i[0]) begin
        entered_q <= '0;
      end else if (enter) begin
        entered_q <= (entered_q == COUNT_MAX) ? entered_q : entered_q + 1'b1;
      end
      if (count_clear_i[1]) begin
        retriggered_q <= '0;
      end else if (trigger_i && !enter) begin
        retriggered_q <= (retriggered_q == COUNT_MAX) ? retriggered_q : retriggered_q + 1'b1;
      end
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
    assume (owed_i <= RESP_W'(RESP_MAX));
    if (in_drain && (owed_q != '0) && !beat_ready_i) begin
      assume (stalls_q < TIME_W'(STALL_MAX));
    end
    if (in_drain && (elapsed_q > TIME_W'(STALE_CYC)) && (owed_q != '0)) begin
      assume (!drained_i);
    end
    if (in_drain && (owed_q == '0) && (zero_age_q >= TIME_W'(DRAIN_LAT))) begin
      assume (drained_i);
    end
    if (in_drain && (elapsed_q >= TIME_W'(LINK_LAT))) begin
      assume (link_idle_i);
    end
  end

  // Proved
  always_comb begin
    if (rst_ni && !init_q) begin
      p_enter : assert (active_q || !ctm.active || in_drain);
      p_flush_bound : assert (!in_drain || (elapsed_q <= bound));
      p_drain_ends : assert (!drain_q || (in_drain == !leave_ok_q));
      p_restart : assert (!drain_q || in_drain || (ctm.active == !restart_ok_q));
      p_release_ends : assert (!release_state_q || (ctm.active == !release_ok_q));
      p_clear : assert (ctm.clear == (active_q && !ctm.active));
      p_entered : assert (entered == entered_q);
      p_retriggered : assert (retriggered == retriggered_q);
      p_trigger_wins : assert (!clash_q || ctm.active);
    end
  end

  // Lemmas that tie the harness time to the settle counter
  always_comb begin
    if (rst_ni && !init_q) begin
      l_settle :
      assert (!in_drain || (32'(u_dut.settle_q) ==
          ((elapsed_q > TIME_W'(SETTLE_CYC)) ? SETTLE_CYC : 32'(elapsed_q) - 1)));
      l_release : assert (!ctm.active || (u_dut.release_q == release_seen_q));
      l_manual : assert (!ctm.active || (u_dut.manual_q == manual_q));
      l_elapsed : assert (!in_drain || (elapsed_q >= TIME_W'(1)));
      l_time :
      assert (!in_drain || (owed_q == '0) || ((zero_age_q == '0)
          && (32'(elapsed_q) == 32'(owed_start_q - owed_q) + 32'(stalls_q) + 1)));
      l_zero :
      assert (!in_drain || (owed_q != '0)
          || (32'(elapsed_q) == 32'(owed_start_q) + 32'(stalls_q) + 32'(zero_age_q) + 1));
      l_owed : assert (owed_q <= owed_start_q);
      l_stalls : assert (stalls_q <= TIME_W'(STALL_MAX));
    end
  end

`else

  // Environment, checked on the stimulus
  m_owed_max :
  assume property (@(posedge clk_i) disable iff (!rst_ni) owed_i <= RESP_W'(RESP_MAX));
  m_stall_max :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (in_drain && (owed_q != '0) && !beat_ready_i) |-> (stalls_q < TIME_W'(STALL_MAX)));
  m_owed_not_drained :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (in_drain && (elapsed_q > TIME_W'(STALE_CYC)) && (owed_q != '0)) |-> !drained_i);
  m_drained_within :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (in_drain && (owed_q == '0) && (zero_age_q >= TIME_W'(DRAIN_LAT))) |-> drained_i);
  m_link_within :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (in_drain && (elapsed_q >= TIME_W'(LINK_LAT))) |-> link_idle_i);

  // Same properties as the proof
  p_enter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ctm.active && trigger_i) |=> in_drain);
  p_flush_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_drain |-> (elapsed_q <= bound));
  p_drain_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_drain |=> (in_drain == !leave_ok_q));
  p_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_drain && settled && drain_ok) |=> (ctm.active == !restart_ok_q));
  p_release_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_release |=> (ctm.active == !release_ok_q));
  p_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctm.clear == (active_q && !ctm.active));
  p_entered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entered == entered_q);
  p_retriggered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retriggered == retriggered_q);

  // Lemmas of the proof
  l_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_drain || (32'(u_dut.settle_q)
          == ((elapsed_q > TIME_W'(SETTLE_CYC)) ? SETTLE_CYC : 32'(elapsed_q) - 1)));
  l_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ctm.active || (u_dut.release_q == release_seen_q));
  l_manual :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ctm.active || (u_dut.manual_q == manual_q));
  l_elapsed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_drain || (elapsed_q >= TIME_W'(1)));
  l_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_drain || (owed_q == '0) || ((zero_age_q == '0)
          && (32'(elapsed_q) == 32'(owed_start_q - owed_q) + 32'(stalls_q) + 1)));
  l_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_drain || (owed_q != '0)
          || (32'(elapsed_q) == 32'(owed_start_q) + 32'(stalls_q) + 32'(zero_age_q) + 1));
  l_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= owed_start_q);
  l_stalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalls_q <= TIME_W'(STALL_MAX));

  p_trigger_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clash |=> ctm.active);

`endif

endmodule
