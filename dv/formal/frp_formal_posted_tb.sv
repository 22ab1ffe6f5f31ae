// =============================================================================
// frp_formal_posted_tb.sv : random stimulus for the posted order harness
// =============================================================================

`timescale 1ns / 1ps

module frp_formal_posted_tb;

  import frp_pkg::*;
  import frp_ib_bridge_pkg::*;

  localparam int unsigned CYCLES = 300000;
  localparam logic [AXI_ADDR_W-1:0] MSI_BASE = 64'h0000_0000_0000_f000;

  logic           clk;
  logic           rst_n;
  logic           flush;
  logic           block;
  logic           dl_up;
  frp_cfg_t       cfg;
  logic           pq_valid;
  rx_req_t        pq;
  logic           wdesc_ready;
  logic           awready;
  logic           bvalid;
  logic     [1:0] bresp;
  logic           npq_valid;
  rx_req_t        npq;
  logic           desc_ready;
  logic           arready;
  mps_e           mps;
  logic           watch;

  frp_formal_posted u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .block_i      (block),
      .dl_up_i      (dl_up),
      .cfg_i        (cfg),
      .pq_valid_i   (pq_valid),
      .pq_i         (pq),
      .wdesc_ready_i(wdesc_ready),
      .awready_i    (awready),
      .bvalid_i     (bvalid),
      .bresp_i      (bresp),
      .npq_valid_i  (npq_valid),
      .npq_i        (npq),
      .desc_ready_i (desc_ready),
      .arready_i    (arready),
      .mps_i        (mps),
      .watch_i      (watch)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic int unsigned pick(input int unsigned limit);
    return (limit == 0) ? 0 : $urandom_range(limit - 1);
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  // Addresses fall in the firewall window (pages 0 to 15), in the MSI window
  // (page 15) or outside both
  function automatic tlp_hdr_t make_hdr(input logic posted);
    hdr_dw0_t                      dw0;
    hdr_req_dw1_t                  dw1;
    logic         [AXI_ADDR_W-1:0] addr;
    tlp_hdr_t                      hdr;

    dw0  = '0;
    dw1  = '0;
    addr = {52'(pick(16)), 12'(4 * pick(64))};
    if (pick(8) == 0) begin
      addr = MSI_BASE + 64'(4 * pick(4));
    end else if (pick(12) == 0) begin
      addr = 64'h0001_0000 + 64'(4 * pick(1024));
    end
    dw0.fmt  = posted ? FMT_3DW_DATA : FMT_3DW;
    dw0.kind = TYPE_MEM;
    if (posted && (pick(8) == 0)) begin
      dw0.kind = {TYPE_MSG_PREFIX, 3'b100};
      dw0.fmt  = FMT_4DW;
    end
    dw0.ep = posted && (pick(20) == 0);
    dw0.length = 10'(1 + pick(16));
    dw1.first_be = 4'hf;
    dw1.last_be = (dw0.length == 10'd1) ? 4'h0 : 4'hf;
    hdr = '0;
    hdr[0] = frp_bswap(dw0);
    hdr[1] = frp_bswap(dw1);
    hdr[2] = frp_bswap(addr[31:0]);
    return hdr;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  int unsigned watched;
  int unsigned writes_done;
  int unsigned msis;
  int unsigned messages;
  int unsigned reads;
  int unsigned reads_held;
  int unsigned flushes;
  int unsigned owed_b;
  int unsigned b_wait;
  int unsigned ar_wait;
  int unsigned passed;
  int unsigned reads_wrapped;

  initial begin
    watched            = 0;
    writes_done        = 0;
    msis               = 0;
    messages           = 0;
    reads              = 0;
    reads_held         = 0;
    flushes            = 0;
    owed_b             = 0;
    b_wait             = 0;
    ar_wait            = 0;
    passed             = 0;
    reads_wrapped      = 0;

    cfg                = '0;
    cfg.msi_base       = MSI_BASE;
    cfg.msi_limit      = MSI_BASE + 64'hf;
    cfg.fw[0].enable   = 1'b1;
    cfg.fw[0].read_en  = 1'b1;
    cfg.fw[0].write_en = 1'b1;
    cfg.fw[0].base     = '0;
    cfg.fw[0].limit    = 52'd15;

    rst_n              = 1'b0;
    flush              = 1'b0;
    block              = 1'b0;
    dl_up              = 1'b1;
    pq_valid           = 1'b0;
    pq                 = '0;
    wdesc_ready        = 1'b1;
    awready            = 1'b1;
    bvalid             = 1'b0;
    bresp              = 2'b00;
    npq_valid          = 1'b0;
    npq                = '0;
    desc_ready         = 1'b1;
    arready            = 1'b1;
    mps                = MPS_512;
    watch              = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Containment: block for a while, then flush with block low once the
      // issued read address is taken, as the drain does
      flush = 1'b0;
      if (block && !u_harness.arvalid && (pick(40) == 0)) begin
        block = 1'b0;
        flush = 1'b1;
        flushes++;
      end else if (!block && (ar_wait == 0) && (pick(20000) == 0)) begin
        block = 1'b1;
      end

      // Posted and non-posted queues, held until taken
      if (!pq_valid || u_harness.pq_ready) begin
        pq_valid = (pick(3) != 0);
        pq.hdr = make_hdr(1'b1);
        pq.ur = (pick(30) == 0);
        pq.stamp = '0;
      end
      if (!npq_valid || u_harness.npq_ready) begin
        npq_valid = (pick(4) == 0);
        npq.hdr = make_hdr(1'b0);
        npq.ur = (pick(30) == 0);
      end
      // A stamp counts the posted TLPs ahead of the request, including those
      // still queued. A request that waited in the receive buffers arrives
      // with a stamp behind the TLPs taken.
      npq.stamp = u_harness.taken_q + STAMP_W'(pq_valid) + STAMP_W'(pick(2));
      if (pick(4) == 0) begin
        npq.stamp = u_harness.taken_q - STAMP_W'(pick(2 ** (STAMP_W - 1) - 2));
      end
      watch = (pick(6) == 0);
      if (pick(5000) == 0) begin
        mps = mps_e'(pick(3));
      end

      // Fabric: B responses late and in bursts, stalls on every channel
      if (pick(500) == 0) begin
        b_wait = 50 + pick(300);
      end
      if (b_wait != 0) begin
        b_wait--;
      end
      owed_b = int'(u_harness.aw_owed_q);
      bvalid = (owed_b != 0) && (b_wait == 0) && (pick(3) == 0);
      bresp = (pick(20) == 0) ? 2'b10 : 2'b00;
      // The fabric sometimes holds arready low while more than a stamp range
      // of posted TLPs pass the held read
      if ((cycle == CYCLES / 3) || ((ar_wait == 0) && (pick(60000) == 0))) begin
        ar_wait = 30000 + pick(10000);
      end
      if (ar_wait != 0) begin
        ar_wait--;
      end
      awready = (pick(4) != 0);
      arready = (ar_wait == 0) && (pick(4) != 0);
      wdesc_ready = (pick(8) != 0);
      desc_ready = (pick(8) != 0);

      #1;
      if (u_harness.w_issue) begin
        watched++;
      end
      if (u_harness.w_write_q && !u_harness.w_done_q && u_harness.b_pop && (u_harness.w_ahead_q == 0)) begin
        writes_done++;
      end
      if (u_harness.msi_issue && u_harness.w_earlier) begin
        msis++;
      end
      if (u_harness.msg_issue && u_harness.w_earlier) begin
        messages++;
      end
      if (u_harness.u_rd.ar_push) begin
        reads++;
        if (passed >= 2 ** STAMP_W) begin
          reads_wrapped++;
        end
      end
      if (!u_harness.u_rd.b_valid_q || u_harness.u_rd.b_issue || flush || block) begin
        passed = 0;
      end else if (u_harness.pq_take) begin
        passed++;
      end
      if (u_harness.u_rd.b_valid_q && u_harness.u_rd.b_desc_q.read && !u_harness.u_rd.ordered) begin
        reads_held++;
      end
    end

    $display(
        "posted harness: %0d cycles, %0d watched TLPs issued, %0d watched writes answered, %0d MSIs and %0d messages behind one, %0d reads, %0d cycles of reads held, %0d reads passed by a stamp range, %0d flushes",
        CYCLES, watched, writes_done, msis, messages, reads, reads_held, reads_wrapped, flushes);
    if ((watched == 0) || (writes_done == 0) || (msis == 0) || (messages == 0) || (reads == 0)
        || (reads_held == 0) || (reads_wrapped == 0) || (flushes == 0)) begin
      $fatal(1, "posted harness: stimulus missed a case");
    end
    $finish;
  end

endmodule
