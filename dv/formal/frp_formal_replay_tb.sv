// =============================================================================
// frp_formal_replay_tb.sv : random stimulus for the replay harness
// =============================================================================

`timescale 1ns / 1ps

module frp_formal_replay_tb;

  import frp_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned INDEX_W = $clog2(REPLAY_TLPS);
  localparam int unsigned TLP_MAX_DWS = 1 + HDR_DWS + MPS_BYTES / 16 + 1;
  localparam int unsigned TLP_MIN_DWS = 1 + 3 + 1;

  logic                       clk;
  logic                       rst_n;
  logic         [       15:0] replay_timeout;
  ctm_t                       ctm;
  dl_state_e                  dl_state;
  logic                       lphy_recovery;
  dl_acknak_t                 acknak;
  logic                       store_valid;
  tx_tlp_beat_t               store_beat;
  logic                       replay_ready;
  logic         [INDEX_W-1:0] watch_addr;

  frp_formal_replay u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .replay_timeout_i(replay_timeout),
      .ctm_i           (ctm),
      .dl_state_i      (dl_state),
      .lphy_recovery_i (lphy_recovery),
      .rx_acknak_i     (acknak),
      .store_valid_i   (store_valid),
      .store_beat_i    (store_beat),
      .replay_ready_i  (replay_ready),
      .watch_addr_i    (watch_addr)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic int unsigned pick(input int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1);
  endfunction

  // ===========================================================================
  // Store stream
  // ===========================================================================

  // Each TLP goes in as whole beats with its sequence DW first, and valid
  // holds with the same beat until it is taken.
  int unsigned left_q;
  logic        taken_q;
  logic        tiny_q;

  task automatic next_beat();
    int unsigned dws;
    if (!store_valid || taken_q) begin
      if (u_harness.store_mid_q) begin
        store_valid = 1'b1;
      end else begin
        store_valid = (pick(3) != 0);
        if (store_valid) begin
          left_q = tiny_q ? TLP_MIN_DWS : (pick(4) == 0) ?
              TLP_MIN_DWS + pick(TLP_MAX_DWS - TLP_MIN_DWS + 1) : TLP_MIN_DWS + pick(12);
        end
      end
      if (store_valid) begin
        dws                = (left_q > BEAT_DWS) ? BEAT_DWS : left_q;
        store_beat.sop     = !u_harness.store_mid_q;
        store_beat.eop     = (left_q <= BEAT_DWS);
        store_beat.eop_pos = POS_W'(dws - 1);
        store_beat.data    = {BEAT_DWS{$urandom}};
        if (store_beat.sop) begin
          store_beat.data[DW_W-1:0] = frp_seq_dw(u_harness.next_q);
        end
        left_q = left_q - dws;
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  int unsigned stored;
  int unsigned acks_good;
  int unsigned acks_bad;
  int unsigned replays;
  int unsigned passes;
  int unsigned watch_hits;
  int unsigned held;
  int unsigned most_outstanding;
  logic        active_prev;

  initial begin
    logic        [SEQ_W-1:0] ackd;
    logic        [SEQ_W-1:0] newest;
    int unsigned             ctm_left;
    int unsigned             quiet_left;

    stored           = 0;
    acks_good        = 0;
    acks_bad         = 0;
    replays          = 0;
    passes           = 0;
    watch_hits       = 0;
    ctm_left         = 0;
    quiet_left       = 0;
    held             = 0;
    most_outstanding = 0;

    rst_n            = 1'b0;
    replay_timeout   = 16'd60;
    ctm              = '0;
    dl_state         = DL_INACTIVE;
    lphy_recovery    = 1'b0;
    acknak           = '0;
    store_valid      = 1'b0;
    store_beat       = '0;
    replay_ready     = 1'b0;
    watch_addr       = INDEX_W'(pick(24));
    left_q           = 0;
    taken_q          = 1'b0;
    tiny_q           = 1'b0;
    active_prev      = 1'b0;
    repeat (4) @(negedge clk);
    rst_n    = 1'b1;
    dl_state = DL_ACTIVE;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Containment now and then, ending in a clear pulse
      ctm.clear = 1'b0;
      if (ctm_left > 1) begin
        ctm_left--;
      end else if (ctm_left == 1) begin
        ctm_left   = 0;
        ctm.active = 1'b0;
        ctm.clear  = 1'b1;
      end else if (pick(20000) == 0) begin
        ctm_left   = 4 + pick(20);
        ctm.active = 1'b1;
      end
      if (ctm.clear) begin
        store_valid = 1'b0;
        left_q      = 0;
      end

      dl_state      = (pick(3000) == 0) ? DL_INIT2 : DL_ACTIVE;
      lphy_recovery = (pick(500) == 0);
      replay_ready  = (pick(4) != 0);
      if (pick(5000) == 0) begin
        replay_timeout = (pick(4) == 0) ? 16'd0 : 16'(20 + pick(200));
      end

      // Acks and Naks, mostly naming a stored TLP. Quiet spells fill the
      // buffer and the index.
      if (quiet_left != 0) begin
        quiet_left--;
      end else if (pick(1500) == 0) begin
        quiet_left = 1500 + pick(3000);
        tiny_q     = (pick(3) != 0);
      end
      if (quiet_left == 0) begin
        tiny_q = 1'b0;
      end
      ackd         = u_harness.ackd_q;
      newest       = u_harness.next_q - 1'b1;
      acknak.valid = (quiet_left == 0) && (pick(12) == 0);
      acknak.nak   = (pick(5) == 0);
      if (pick(10) == 0) begin
        acknak.seq = SEQ_W'($urandom);
      end else begin
        acknak.seq = ackd + SEQ_W'(pick(32'(newest - ackd) + 1));
      end

      if (!ctm.clear) begin
        next_beat();
      end
      #1;
      taken_q = store_valid && u_harness.store_ready;
      if (taken_q && store_beat.eop) begin
        stored++;
      end
      if (u_harness.ack_taken) begin
        if (u_harness.ack_bad) begin
          acks_bad++;
        end else begin
          acks_good++;
        end
      end
      if (store_valid && store_beat.sop && !u_harness.store_ready) begin
        held++;
      end
      if (32'(u_harness.outstanding) > most_outstanding) begin
        most_outstanding = 32'(u_harness.outstanding);
      end
      if (u_harness.pass_done) begin
        passes++;
      end
      if (u_harness.reader_read && (u_harness.u_dut.reader_index_addr == watch_addr)) begin
        watch_hits++;
      end
      if (u_harness.replay_active && !active_prev) begin
        replays++;
      end
      active_prev = u_harness.replay_active;
    end

    $display(
        "replay harness: %0d cycles, %0d TLPs stored, %0d good and %0d bad Acks/Naks, %0d replays, %0d whole passes, %0d reads of the watched entry, %0d held cycles, %0d most outstanding",
        CYCLES, stored, acks_good, acks_bad, replays, passes, watch_hits, held, most_outstanding);
    if ((stored == 0) || (acks_good == 0) || (acks_bad == 0) || (replays == 0) || (passes == 0)
        || (watch_hits == 0) || (held == 0) || (most_outstanding < REPLAY_TLPS)) begin
      $fatal(1, "replay harness: stimulus missed a case");
    end
    $finish;
  end

endmodule
