// =============================================================================
// frp_formal_tracker_tb.sv : random stimulus for the tracker harness
// =============================================================================

`timescale 1ns / 1ps

module frp_formal_tracker_tb;

  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;

  localparam int unsigned CYCLES = 200000;
  // Coarse ticks every 8 cycles, so timeouts and quarantines end often
  localparam int unsigned TICK_CYCLES = 8;

  logic                     clk;
  logic                     rst_n;
  frp_cfg_t                 cfg;
  logic                     clear;
  logic                     contain;
  logic     [   TICK_W-1:0] tick;
  logic                     alloc;
  alloc_t                   alloc_info;
  logic                     np_done_valid;
  logic     [TAG_IDX_W-1:0] np_done_index;
  logic                     cq_valid;
  rx_cpl_t                  cq;
  logic     [  STAMP_W-1:0] p_retired;
  logic                     chunk_full;
  logic     [  CHUNK_W-1:0] chunk_slot;
  logic     [TAG_IDX_W-1:0] rd_index;
  logic                     rd_taken;
  logic     [TAG_IDX_W-1:0] wr_index;
  logic                     wr_taken;
  logic     [TAG_IDX_W-1:0] watch;

  frp_formal_tracker u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .clear_i        (clear),
      .contain_i      (contain),
      .tick_i         (tick),
      .alloc_i        (alloc),
      .alloc_info_i   (alloc_info),
      .np_done_valid_i(np_done_valid),
      .np_done_index_i(np_done_index),
      .cq_valid_i     (cq_valid),
      .cq_i           (cq),
      .p_retired_i    (p_retired),
      .chunk_full_i   (chunk_full),
      .chunk_slot_i   (chunk_slot),
      .rd_index_i     (rd_index),
      .rd_taken_i     (rd_taken),
      .wr_index_i     (wr_index),
      .wr_taken_i     (wr_taken),
      .watch_i        (watch)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic int unsigned pick(input int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1);
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // An index in use, or any index now and then
  function automatic logic [TAG_IDX_W-1:0] busy_index();
    logic [TAG_IDX_W-1:0] index;
    index = TAG_IDX_W'(pick(TAGS));
    for (int tries = 0; tries < 8; tries++) begin
      if (u_harness.u_dut.busy_q[index]) begin
        break;
      end
      index = TAG_IDX_W'(pick(TAGS));
    end
    if (pick(4) == 0) begin
      index = watch;
    end
    return index;
  endfunction

  // Completion for an index, shaped to complete it most of the time. A memory
  // read now and then gets the part up to the next 64-byte boundary only.
  function automatic rx_cpl_t make_cpl(input logic [TAG_IDX_W-1:0] index, input logic stray);
    rx_cpl_t      cpl;
    hdr_dw0_t     dw0;
    hdr_cpl_dw1_t dw1;
    hdr_cpl_dw2_t dw2;
    req_kind_e    kind;
    logic         data;
    int unsigned  first_dw;
    int unsigned  split_dws;

    kind = u_harness.u_dut.kind_q[index];
    dw0  = '0;
    dw1  = '0;
    dw2  = '0;
    unique case (pick(
        8
    ))
      0: dw1.status = CPL_UR;
      1: dw1.status = CPL_CA;
      2: dw1.status = CPL_CRS;
      default: dw1.status = CPL_SC;
    endcase
    data = (kind != KIND_DW_WR);
    if (pick(10) == 0) begin
      data = !data;
    end
    dw0.fmt = data ? FMT_3DW_DATA : FMT_3DW;
    dw0.kind = TYPE_CPL;
    dw0.ep = (pick(12) == 0);
    dw0.length = 10'd1;
    {dw0.tag9, dw0.tag8} = cfg.tag10_en ? u_harness.u_dut.gen_q[index] : 2'b00;
    if (pick(16) == 0) begin
      {dw0.tag9, dw0.tag8} = 2'(pick(4));
    end
    dw1.byte_count = 12'd4;
    if (kind == KIND_MEM_RD) begin
      dw1.byte_count = 12'(u_harness.u_dut.remaining_q[index]);
      dw2.lower_addr = u_harness.u_dut.next_la_q[index];
      dw0.length = 10'((32'(u_harness.u_dut.remaining_q[index]) + 32'(dw2.lower_addr[1:0]) + 3) / 4);
      first_dw = 32'(dw2.lower_addr) / 4;
      split_dws = 16 - (first_dw % 16);
      if ((pick(3) == 0) && (32'(dw0.length) > split_dws)) begin
        dw0.length = 10'(split_dws);
      end
    end
    dw2.requester_id = ((pick(30) == 0) || stray) ? 16'hbeef : cfg.root_id;
    dw2.tag = index;
    cpl = '0;
    cpl.hdr[0] = frp_bswap(dw0);
    cpl.hdr[1] = frp_bswap(dw1);
    cpl.hdr[2] = frp_bswap(dw2);
    cpl.stamp = STAMP_W'(pick(1 << STAMP_W));
    return cpl;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  logic        [TAG_IDX_W-1:0] cq_index;
  int unsigned                 reuses;
  int unsigned                 cpl_outcomes;
  int unsigned                 scan_outcomes;
  int unsigned                 quarantines;
  int unsigned                 clears;
  int unsigned                 tick_count;
  int unsigned                 meets;
  int unsigned                 meet_timeouts;
  int unsigned                 stream_timeouts;
  logic                        stream;

  initial begin
    reuses          = 0;
    cpl_outcomes    = 0;
    scan_outcomes   = 0;
    quarantines     = 0;
    clears          = 0;
    tick_count      = 0;
    meets           = 0;
    meet_timeouts   = 0;
    stream_timeouts = 0;

    cfg             = '0;
    cfg.root_id     = 16'h0100;
    cfg.tag10_en    = 1'($urandom_range(1));
    cfg.cfg_ur_ones = 1'($urandom_range(1));
    cfg.ro_en       = 1'($urandom_range(1));
    cfg.cpl_timeout = 16'(2 + $urandom_range(3));
    cfg.quarantine  = 16'(1 + $urandom_range(2));
    watch           = TAG_IDX_W'($urandom_range(15));

    rst_n           = 1'b0;
    clear           = 1'b0;
    contain         = 1'b0;
    tick            = '0;
    alloc           = 1'b0;
    alloc_info      = '0;
    np_done_valid   = 1'b0;
    np_done_index   = '0;
    cq_valid        = 1'b0;
    cq              = '0;
    p_retired       = '0;
    chunk_full      = 1'b0;
    chunk_slot      = '0;
    rd_index        = '0;
    rd_taken        = 1'b0;
    wr_index        = '0;
    wr_taken        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Coarse timer
      tick_count++;
      if (tick_count == TICK_CYCLES) begin
        tick_count = 0;
        tick = tick + 1'b1;
      end

      // Containment now and then, cleared with containment low
      clear = 1'b0;
      if (contain && (pick(300) == 0)) begin
        contain = 1'b0;
        clear   = 1'b1;
        clears++;
      end else if (!contain && (pick(20000) == 0)) begin
        contain = 1'b1;
      end

      // Allocation
      alloc = u_harness.tag_avail && !contain && (pick(3) == 0);
      alloc_info.kind = req_kind_e'(pick(3));
      alloc_info.is_cfg = (alloc_info.kind != KIND_MEM_RD) && (pick(2) == 0);
      alloc_info.bytes = (alloc_info.kind == KIND_MEM_RD) ? BYTES_W'(4 * (1 + pick(32))) :
          BYTES_W'(4);
      alloc_info.lower_addr = 7'(4 * pick(32));
      alloc_info.resv = RESV_W'(pick(8));
      alloc_info.tick = tick;
      alloc_info.dw_count = '0;

      // Requests leave the transmit queues
      np_done_index = busy_index();
      np_done_valid = u_harness.u_dut.busy_q[np_done_index] && !u_harness.u_dut.left_q[np_done_index]
          && (pick(3) == 0);

      // R and B sides take results
      rd_index = busy_index();
      rd_taken = u_harness.u_dut.busy_q[rd_index] && (u_harness.rd_done || (pick(8) == 0)) &&
          (pick(3) == 0);
      wr_index = busy_index();
      wr_taken = u_harness.u_dut.busy_q[wr_index] && u_harness.wr_done && (pick(3) == 0);

      // Completions, held until taken. The watched index gets none in every
      // other stretch of 4,096 cycles, so that it also times out. In every
      // fourth stretch it gets one every cycle with a wrong Requester ID,
      // except that one that matches is timed to meet the scan when due.
      stream = (cycle[13:12] == 2'b10);
      if (!cq_valid || u_harness.cq_ready) begin
        cq_valid = stream || (pick(3) == 0);
        cq_index = stream ? watch : busy_index();
        if ((cq_index == watch) && cycle[12]) begin
          cq_index = cq_index + 1'b1;
        end
        cq = make_cpl(cq_index,
                      stream && !(u_harness.expired && (u_harness.u_dut.scan_q == watch - 1'b1)));
      end
      chunk_full = (pick(10) == 0);
      chunk_slot = CHUNK_W'(pick(1 << CHUNK_W));
      // The retired count only rises, by at most one a cycle, as the
      // bridge's issue count bounds it
      p_retired  = p_retired + STAMP_W'(pick(2));

      #1;
      if (u_harness.alloc_watch && u_harness.used_q) begin
        reuses++;
      end
      if (u_harness.cpl_outcome) begin
        cpl_outcomes++;
      end
      if (u_harness.scan_outcome) begin
        scan_outcomes++;
      end
      if (u_harness.u_dut.s_enter_quar) begin
        quarantines++;
      end
      if (u_harness.meet) begin
        meets++;
        if (!u_harness.u_dut.c_outcome) begin
          meet_timeouts++;
        end
      end
      if (stream && u_harness.scan_outcome && !contain) begin
        stream_timeouts++;
      end
    end

    $display(
        "tracker harness: %0d cycles, index %0d reused %0d times, %0d completion outcomes, %0d scan outcomes, %0d quarantines, %0d clears, %0d completions met the due scan (%0d then timed out), %0d timeouts under a completion stream",
        CYCLES, watch, reuses, cpl_outcomes, scan_outcomes, quarantines, clears, meets,
        meet_timeouts, stream_timeouts);
    if ((reuses == 0) || (cpl_outcomes == 0) || (scan_outcomes == 0) || (quarantines == 0)
        || (clears == 0) || (meets == 0) || (meet_timeouts == 0) || (stream_timeouts == 0)) begin
      $fatal(1, "tracker harness: stimulus missed a case");
    end
    $finish;
  end

endmodule
