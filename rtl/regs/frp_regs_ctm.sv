// =============================================================================
// frp_regs_ctm.sv : containment sequencer
// =============================================================================

`include "frp_assert.svh"

module frp_regs_ctm
  import frp_pkg::*;
#(
    parameter int unsigned COUNT_W    = 16,
    parameter int unsigned SETTLE_CYC = 4
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               trigger_i,
    input  logic               auto_restart_i,
    input  logic               release_i,
    input  logic               drained_i,
    input  logic               link_idle_i,
    input  logic [        1:0] count_clear_i,
    output ctm_t               ctm_o,
    output logic               wait_o,
    output logic [COUNT_W-1:0] entered_o,
    output logic [COUNT_W-1:0] retriggered_o
);

  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYC + 1);

  typedef enum logic [1:0] {
    CTM_IDLE    = 2'd0,
    CTM_DRAIN   = 2'd1,
    CTM_RELEASE = 2'd2
  } ctm_state_e;

  ctm_state_e                state_d;
  ctm_state_e                state_q;
  logic                      clear_d;
  logic                      clear_q;
  logic       [SETTLE_W-1:0] settle_d;
  logic       [SETTLE_W-1:0] settle_q;
  logic       [ COUNT_W-1:0] entered_d;
  logic       [ COUNT_W-1:0] entered_q;
  logic       [ COUNT_W-1:0] retriggered_d;
  logic       [ COUNT_W-1:0] retriggered_q;
  logic                      release_d;
  logic                      release_q;
  logic                      manual_d;
  logic                      manual_q;
  logic                      settled;
  logic                      done;
  logic                      clash;

  assign settled = (settle_q == SETTLE_W'(SETTLE_CYC));
  assign done    = settled && drained_i && link_idle_i;
  assign clash   = trigger_i && release_i;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // The drain check waits SETTLE_CYC cycles after entry, because a unit may
  // still report drained in the cycle that it takes its last TLP, before it
  // has seen active.
  //
  // A trigger in the cycle of a release wins. The release and any earlier one
  // are dropped, and manual_q keeps this containment until a later release
  // whatever auto_restart_i says.
  always_comb begin
    state_d   = state_q;
    clear_d   = 1'b0;
    settle_d  = settle_q;
    release_d = release_q;
    manual_d  = manual_q;

    unique case (state_q)
      CTM_IDLE: begin
        settle_d  = '0;
        release_d = 1'b0;
        manual_d  = 1'b0;
        if (trigger_i) begin
          state_d = CTM_DRAIN;
        end
      end

      CTM_DRAIN: begin
        if (!settled) begin
          settle_d = settle_q + 1'b1;
        end
        if (clash) begin
          release_d = 1'b0;
          manual_d  = 1'b1;
        end else if (release_i) begin
          release_d = 1'b1;
        end
        if (done && !clash && ((auto_restart_i && !manual_q) || release_i || release_q)) begin
          state_d   = CTM_IDLE;
          clear_d   = 1'b1;
          release_d = 1'b0;
        end else if (done) begin
          state_d = CTM_RELEASE;
        end
      end

      CTM_RELEASE: begin
        if (clash) begin
          release_d = 1'b0;
          manual_d  = 1'b1;
        end else if (release_i) begin
          release_d = 1'b1;
        end
        if (!clash && (release_i || release_q) && drained_i && link_idle_i) begin
          state_d   = CTM_IDLE;
          clear_d   = 1'b1;
          release_d = 1'b0;
        end
      end

      default: begin
        state_d = CTM_IDLE;
      end
    endcase
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_comb begin
    entered_d     = entered_q;
    retriggered_d = retriggered_q;

    if (trigger_i && (state_q == CTM_IDLE)) begin
      if (entered_q != '1) begin
        entered_d = entered_q + 1'b1;
      end
    end else if (trigger_i) begin
      if (retriggered_q != '1) begin
        retriggered_d = retriggered_q + 1'b1;
      end
    end

    // A clear wins over an event in the same cycle
    if (count_clear_i[0]) begin
      entered_d = '0;
    end
    if (count_clear_i[1]) begin
      retriggered_d = '0;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CTM_IDLE;
      clear_q       <= 1'b0;
      settle_q      <= '0;
      release_q     <= 1'b0;
      manual_q      <= 1'b0;
      entered_q     <= '0;
      retriggered_q <= '0;
    end else begin
      state_q       <= state_d;
      clear_q       <= clear_d;
      settle_q      <= settle_d;
      release_q     <= release_d;
      manual_q      <= manual_d;
      entered_q     <= entered_d;
      retriggered_q <= retriggered_d;
    end
  end

  assign ctm_o.active  = (state_q != CTM_IDLE);
  assign ctm_o.clear   = clear_q;
  assign wait_o        = (state_q == CTM_RELEASE);
  assign entered_o     = entered_q;
  assign retriggered_o = retriggered_q;

  // ===========================================================================
  // Checks
  // ===========================================================================


  `FRP_ASSERT(a_ctm_clear_pulse, clear_q |=> !clear_q)
  `FRP_ASSERT(a_ctm_clear_ends_active, clear_q |-> !ctm_o.active)
  `FRP_ASSERT(a_ctm_trigger_enters, (trigger_i && (state_q == CTM_IDLE)) |=> ctm_o.active)
  `FRP_ASSERT(a_ctm_clear_after_drain, clear_d |-> (drained_i && link_idle_i))
  `FRP_ASSERT(a_ctm_trigger_wins, (ctm_o.active && clash) |=> ctm_o.active)
  `FRP_ASSERT_KNOWN(a_ctm_known, {ctm_o, wait_o})

  // Cover points
  `FRP_COVER(cov_ctm_enter_drain, (state_d == CTM_DRAIN) && (state_q != CTM_DRAIN))
  `FRP_COVER(cov_ctm_enter_release, (state_d == CTM_RELEASE) && (state_q != CTM_RELEASE))
  `FRP_COVER(cov_ctm_enter_idle, (state_d == CTM_IDLE) && (state_q != CTM_IDLE))
  `FRP_COVER(cov_ctm_clash, ctm_o.active && clash)

endmodule
