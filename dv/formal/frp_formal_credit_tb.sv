// =============================================================================
// frp_formal_credit_tb.sv : random stimulus for the credit gate harness
// =============================================================================

`timescale 1ns / 1ps

module frp_formal_credit_tb;

  import frp_pkg::*;
  import frp_tx_queue_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned HDR_HALF = 1 << (FC_HDR_W - 1);
  localparam int unsigned DATA_HALF = 1 << (FC_DATA_W - 1);
  // The partner keeps at most half the counter range outstanding, as the
  // specification requires. The design's own credit assertions rely on it.
  localparam int unsigned HDR_GAP_MAX = HDR_HALF;
  localparam int unsigned DATA_GAP_MAX = DATA_HALF;

  logic                     clk;
  logic                     rst_n;
  logic                     clear;
  logic                     dl_up;
  logic                     init_valid;
  fc_credit_t               init;
  dl_fc_t                   rx_fc;
  logic       [DCRED_W-1:0] need_data;
  logic                     consume;

  frp_formal_credit u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .dl_up_i     (dl_up),
      .init_valid_i(init_valid),
      .init_i      (init),
      .rx_fc_i     (rx_fc),
      .need_data_i (need_data),
      .consume_i   (consume)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic int unsigned pick(input int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1);
  endfunction

  // Small values most of the time, so the gate closes often
  function automatic int unsigned small_or_any(input int unsigned low, input int unsigned high);
    return (pick(4) != 0) ? pick(low + 1) : pick(high);
  endfunction

  // Advance that stays legal and keeps the partner within the harness bound
  function automatic int unsigned legal_step(input int signed gap, input int unsigned half,
                                             input int unsigned gap_max);
    int unsigned space;
    space = (gap_max > gap) ? gap_max - gap : 0;
    if (space > half - 1) begin
      space = half - 1;
    end
    return small_or_any(8, space + 1) % (space + 1);
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  int unsigned consumed;
  int unsigned blocked_cycles;
  int unsigned fcpe_count;
  int unsigned inf_loads;
  int unsigned updates;
  int unsigned beside_update;
  int unsigned beside_lower;

  initial begin
    int signed   hdr_gap;
    int signed   data_gap;
    int unsigned hdr_step;
    int unsigned data_step;

    consumed       = 0;
    blocked_cycles = 0;
    fcpe_count     = 0;
    inf_loads      = 0;
    updates        = 0;
    beside_update  = 0;
    beside_lower   = 0;

    rst_n          = 1'b0;
    clear          = 1'b0;
    dl_up          = 1'b0;
    init_valid     = 1'b0;
    init           = '0;
    rx_fc          = '0;
    need_data      = '0;
    consume        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      hdr_gap = int'(u_harness.hdr_gap);
      data_gap = int'(u_harness.data_gap);

      // Link and containment
      clear = (pick(400) == 0);
      if (pick(500) == 0) begin
        dl_up = !dl_up;
      end else if (!dl_up && (pick(20) == 0)) begin
        dl_up = 1'b1;
      end

      // Initial credits, zero for infinite now and then
      init_valid = u_harness.loaded_q ? (pick(2000) == 0) : (pick(8) == 0);
      init.hdr   = (pick(5) == 0) ? '0 : FC_HDR_W'(1 + small_or_any(6, HDR_HALF));
      init.data  = (pick(5) == 0) ? '0 : FC_DATA_W'(1 + small_or_any(40, DATA_HALF));
      if (init_valid && ((init.hdr == '0) || (init.data == '0))) begin
        inf_loads++;
      end

      // UpdateFC, legal most of the time
      rx_fc.valid = (pick(6) == 0);
      rx_fc.kind  = (pick(10) == 0) ? FC_KIND_INIT2 : FC_KIND_UPDATE;
      hdr_step    = legal_step(hdr_gap, HDR_HALF, HDR_GAP_MAX);
      data_step   = legal_step(data_gap, DATA_HALF, DATA_GAP_MAX);
      if (pick(25) == 0) begin
        hdr_step = HDR_HALF + ((pick(3) == 0) ? 0 : pick(HDR_HALF));
      end
      if (pick(25) == 0) begin
        data_step = DATA_HALF + ((pick(3) == 0) ? 0 : pick(DATA_HALF));
      end
      rx_fc.hdr = u_harness.hdr_inf_q ? ((pick(20) == 0) ? FC_HDR_W'(1 + pick(9)) : '0) :
          FC_HDR_W'(u_harness.hdr_adv_q) + FC_HDR_W'(hdr_step);
      rx_fc.data = u_harness.data_inf_q ? ((pick(20) == 0) ? FC_DATA_W'(1 + pick(9)) : '0) :
          FC_DATA_W'(u_harness.data_adv_q) + FC_DATA_W'(data_step);

      // Now and then a lower limit, down to the credits consumed
      if (!u_harness.hdr_inf_q && (hdr_gap > 0) && (pick(8) == 0)) begin
        hdr_step  = 0;
        rx_fc.hdr = FC_HDR_W'(u_harness.hdr_adv_q) - FC_HDR_W'(pick(hdr_gap + 1));
      end
      if (!u_harness.data_inf_q && (data_gap > 0) && (pick(8) == 0)) begin
        data_step  = 0;
        rx_fc.data = FC_DATA_W'(u_harness.data_adv_q) - FC_DATA_W'(pick(data_gap + 1));
      end

      // An UpdateFC that would pass the bound is held back
      if (!u_harness.hdr_inf_q && (hdr_gap + int'(hdr_step) > int'(HDR_GAP_MAX))) begin
        rx_fc.valid = 1'b0;
      end
      if (!u_harness.data_inf_q && (data_gap + int'(data_step) > int'(DATA_GAP_MAX))) begin
        rx_fc.valid = 1'b0;
      end

      need_data = DCRED_W'(small_or_any(16, MAX_DWS / 4 + 1));

      // Consume only what the gate allows
      #1;
      consume = u_harness.ok && (pick(3) != 0);
      if (consume) begin
        consumed++;
      end
      if (consume && u_harness.update_good) begin
        beside_update++;
        if ((!u_harness.hdr_inf_q && (int'(u_harness.hdr_offer) < hdr_gap))
            || (!u_harness.data_inf_q && (int'(u_harness.data_offer) < data_gap))) begin
          beside_lower++;
        end
      end
      if (u_harness.blocked) begin
        blocked_cycles++;
      end
      if (u_harness.fcpe) begin
        fcpe_count++;
      end
      if (u_harness.update_good) begin
        updates++;
      end
    end

    $write("credit harness: %0d cycles, %0d consumed, %0d beside a good UpdateFC, ", CYCLES,
           consumed, beside_update);
    $display("%0d of them lowering, %0d blocked, %0d good UpdateFC, %0d FCPE, %0d infinite loads",
             beside_lower, blocked_cycles, updates, fcpe_count, inf_loads);
    if ((consumed == 0) || (beside_update == 0) || (beside_lower == 0) || (blocked_cycles == 0)
        || (updates == 0) || (fcpe_count == 0) || (inf_loads == 0)) begin
      $fatal(1, "credit harness: stimulus missed a case");
    end
    $finish;
  end

endmodule
