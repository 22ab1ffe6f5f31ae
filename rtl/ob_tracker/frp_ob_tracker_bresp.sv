// =============================================================================
// frp_ob_tracker_bresp.sv : write responses in request order
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_bresp
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // burst records and entries from the write issue
    input  logic       wdone_valid_i,
    output logic       wdone_ready_o,
    input  wr_burst_t  wdone_i,
    input  logic       entry_valid_i,
    output logic       entry_ready_o,
    input  entry_ref_t entry_i,
    input  logic       posted_accept_i,

    // tracker lookup
    output logic      [TAG_IDX_W-1:0] wr_index_o,
    input  logic                      wr_done_i,
    input  axi_resp_e                 wr_resp_i,
    output logic                      wr_taken_o,

    // AXI write response
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output vc_e                 b_vc_o,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    output logic idle_o
);

  // ===========================================================================
  // Lists
  // ===========================================================================

  // Records and entries are registered on the way in, so that the list
  // counts do not wait on the segment search of the write issue. Ready
  // keeps room for the record in that register.
  logic                               wdone_valid_q;
  wr_burst_t                          wdone_q;
  logic                               entry_valid_q;
  entry_ref_t                         entry_q;
  logic       [$clog2(WBURSTS+1)-1:0] burst_count;
  logic       [   $clog2(TAGS+1)-1:0] entry_count;
  logic                               burst_in_ready;
  logic                               entry_in_ready;
  logic                               cut_unused;
  logic                               wl_valid;
  logic                               wl_pop;
  wr_burst_t                          wl_head;
  logic                               el_valid;
  logic                               el_pop;
  entry_ref_t                         el_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdone_valid_q <= 1'b0;
      entry_valid_q <= 1'b0;
    end else if (clear_i) begin
      wdone_valid_q <= 1'b0;
      entry_valid_q <= 1'b0;
    end else begin
      wdone_valid_q <= wdone_valid_i;
      entry_valid_q <= entry_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wdone_valid_i) begin
      wdone_q <= wdone_i;
    end
    if (entry_valid_i) begin
      entry_q <= entry_i;
    end
  end

  // The head of each list is kept in a register of its own in front of its
  // FIFO, so the response checks and the tracker lookup start from flops and
  // a pop only selects between the FIFO head and the input.
  logic                               burst_store_push;
  logic                               burst_store_valid;
  logic                               burst_store_pop;
  wr_burst_t                          burst_store_head;
  logic       [$clog2(WBURSTS+1)-1:0] burst_store_count;
  logic                               burst_head_load;
  logic                               entry_store_push;
  logic                               entry_store_valid;
  logic                               entry_store_pop;
  entry_ref_t                         entry_store_head;
  logic       [   $clog2(TAGS+1)-1:0] entry_store_count;
  logic                               entry_head_load;

  assign wdone_ready_o = (32'(burst_count) + 32'(wdone_valid_q)) < WBURSTS;
  assign entry_ready_o = (32'(entry_count) + 32'(entry_valid_q)) < TAGS;
  assign burst_count   = burst_store_count + ($clog2(WBURSTS + 1))'(wl_valid);
  assign entry_count   = entry_store_count + ($clog2(TAGS + 1))'(el_valid);

  // Burst records
  assign burst_head_load  = !burst_store_valid && (!wl_valid || wl_pop);
  assign burst_store_push = wdone_valid_q && !burst_head_load;
  assign burst_store_pop  = wl_pop && burst_store_valid;

  frp_fifo #(
      .WIDTH($bits(wr_burst_t)),
      .DEPTH(WBURSTS)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (burst_store_push),
      .in_ready_o (burst_in_ready),
      .in_data_i  (wdone_q),
      .out_valid_o(burst_store_valid),
      .out_ready_i(burst_store_pop),
      .out_data_o (burst_store_head),
      .count_o    (burst_store_count)
  );

  // Entries
  assign entry_head_load  = !entry_store_valid && (!el_valid || el_pop);
  assign entry_store_push = entry_valid_q && !entry_head_load;
  assign entry_store_pop  = el_pop && entry_store_valid;

  frp_fifo #(
      .WIDTH($bits(entry_ref_t)),
      .DEPTH(TAGS)
  ) u_entries (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (entry_store_push),
      .in_ready_o (entry_in_ready),
      .in_data_i  (entry_q),
      .out_valid_o(entry_store_valid),
      .out_ready_i(entry_store_pop),
      .out_data_o (entry_store_head),
      .count_o    (entry_store_count)
  );

  // Head registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wl_valid <= 1'b0;
      el_valid <= 1'b0;
    end else if (clear_i) begin
      wl_valid <= 1'b0;
      el_valid <= 1'b0;
    end else begin
      if (burst_store_valid) begin
        wl_valid <= 1'b1;
      end else if (burst_head_load) begin
        wl_valid <= wdone_valid_q;
      end
      if (entry_store_valid) begin
        el_valid <= 1'b1;
      end else if (entry_head_load) begin
        el_valid <= entry_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_store_pop) begin
      wl_head <= burst_store_head;
    end else if (burst_head_load && wdone_valid_q) begin
      wl_head <= wdone_q;
    end
    if (entry_store_pop) begin
      el_head <= entry_store_head;
    end else if (entry_head_load && entry_valid_q) begin
      el_head <= entry_q;
    end
  end

  // ===========================================================================
  // Posted acceptance
  // ===========================================================================

  // Headers accepted and not yet used for a B, kept as one count so the
  // response check compares flops. Both next counts are formed ahead and
  // the response only selects one.
  logic [POSTED_W-1:0] posted_ready_q;
  logic [POSTED_W-1:0] posted_keep;
  logic [POSTED_W-1:0] posted_use;
  logic                posted_take;

  assign posted_keep = posted_ready_q + POSTED_W'(posted_accept_i);
  assign posted_use  = posted_keep - wl_head.posted;

  // ===========================================================================
  // Response selection
  // ===========================================================================

  logic      b_free;
  logic      b_go;
  axi_resp_e worst_q;
  axi_resp_e worst;
  logic      entry_go;

  assign b_free     = !s_axi_bvalid || s_axi_bready;
  assign wr_index_o = el_head.index;

  // DECERR ranks above SLVERR, which ranks above OKAY
  assign worst      = (wr_resp_i > worst_q) ? wr_resp_i : worst_q;

  // Written apart from b_go, so the count does not follow the tracker lookup
  // of the non-posted case
  assign posted_take = wl_valid && b_free && (wl_head.kind == WDONE_POSTED)
                    && (posted_ready_q >= wl_head.posted);

  always_comb begin
    b_go       = 1'b0;
    entry_go   = 1'b0;
    wl_pop     = 1'b0;
    el_pop     = 1'b0;
    wr_taken_o = 1'b0;
    if (wl_valid && b_free) begin
      unique case (wl_head.kind)
        WDONE_POSTED: b_go = (posted_ready_q >= wl_head.posted);
        WDONE_NP: begin
          entry_go = el_valid && wr_done_i;
          b_go     = entry_go && el_head.last;
        end
        default:      b_go = 1'b1;
      endcase
    end
    wl_pop     = b_go;
    el_pop     = entry_go;
    wr_taken_o = entry_go;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_ready_q <= '0;
      worst_q        <= AXI_OKAY;
      s_axi_bvalid   <= 1'b0;
      s_axi_bid      <= '0;
      b_vc_o         <= VC0;
      s_axi_bresp    <= AXI_OKAY;
    end else if (clear_i) begin
      posted_ready_q <= '0;
      worst_q        <= AXI_OKAY;
      s_axi_bvalid   <= 1'b0;
      s_axi_bid      <= '0;
      b_vc_o         <= VC0;
      s_axi_bresp    <= AXI_OKAY;
    end else begin
      posted_ready_q <= posted_take ? posted_use : posted_keep;

      if (entry_go) begin
        worst_q <= el_head.last ? AXI_OKAY : worst;
      end

      if (b_go) begin
        s_axi_bvalid <= 1'b1;
        s_axi_bid <= wl_head.id;
        b_vc_o <= wl_head.vc;
        // A non-posted write whose last beat came after DL_Up fell keeps
        // SLVERR whatever its completions say
        s_axi_bresp <= ((wl_head.kind == WDONE_NP) && (wl_head.resp == AXI_OKAY)) ? worst :
            wl_head.resp;
      end else if (s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
      end
    end
  end

  assign cut_unused = el_head.cut;
  assign idle_o     = !wdone_valid_q && !entry_valid_q && !wl_valid && !el_valid && !s_axi_bvalid;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_b_hs, s_axi_bvalid, s_axi_bready, {s_axi_bid, s_axi_bresp})
  `FRP_ASSERT(a_wdone_fits, wdone_valid_i |-> wdone_ready_o)
  `FRP_ASSERT(a_entry_fits, entry_valid_i |-> entry_ready_o)
  `FRP_ASSERT(a_burst_room, burst_store_push |-> burst_in_ready)
  `FRP_ASSERT(a_entry_room, entry_store_push |-> entry_in_ready)
  `FRP_ASSERT(a_head_first, (!burst_store_valid || wl_valid) && (!entry_store_valid || el_valid))
  `FRP_ASSERT(a_posted_order, posted_ready_q <= POSTED_W'(1 << (POSTED_W - 1)))

`ifdef FRP_ASSERT_ON
  // Accepted and used counts beside the posted count
  logic [POSTED_W-1:0] check_accepted_q;
  logic [POSTED_W-1:0] check_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_accepted_q <= '0;
      check_used_q     <= '0;
    end else if (clear_i) begin
      check_accepted_q <= '0;
      check_used_q     <= '0;
    end else begin
      check_accepted_q <= check_accepted_q + POSTED_W'(posted_accept_i);
      if (b_go && (wl_head.kind == WDONE_POSTED)) begin
        check_used_q <= check_used_q + wl_head.posted;
      end
    end
  end

  `FRP_ASSERT(a_posted_ready_reg, (posted_ready_q == (check_accepted_q - check_used_q))
              && (posted_take == (b_go && (wl_head.kind == WDONE_POSTED))))

  // Plain lists beside the head registers
  logic                               check_burst_valid;
  wr_burst_t                          check_burst_head;
  logic       [$clog2(WBURSTS+1)-1:0] check_burst_count;
  logic                               check_burst_ready_unused;
  logic                               check_entry_valid;
  entry_ref_t                         check_entry_head;
  logic       [   $clog2(TAGS+1)-1:0] check_entry_count;
  logic                               check_entry_ready_unused;

  frp_fifo #(
      .WIDTH($bits(wr_burst_t)),
      .DEPTH(WBURSTS)
  ) u_bursts_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (wdone_valid_q),
      .in_ready_o (check_burst_ready_unused),
      .in_data_i  (wdone_q),
      .out_valid_o(check_burst_valid),
      .out_ready_i(wl_pop),
      .out_data_o (check_burst_head),
      .count_o    (check_burst_count)
  );

  frp_fifo #(
      .WIDTH($bits(entry_ref_t)),
      .DEPTH(TAGS)
  ) u_entries_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (entry_valid_q),
      .in_ready_o (check_entry_ready_unused),
      .in_data_i  (entry_q),
      .out_valid_o(check_entry_valid),
      .out_ready_i(el_pop),
      .out_data_o (check_entry_head),
      .count_o    (check_entry_count)
  );

  `FRP_ASSERT(a_burst_head_reg, (wl_valid == check_burst_valid)
              && (burst_count == check_burst_count)
              && (!wl_valid || (wl_head == check_burst_head)))
  `FRP_ASSERT(a_entry_head_reg, (el_valid == check_entry_valid)
              && (entry_count == check_entry_count)
              && (!el_valid || (el_head == check_entry_head)))
`endif

endmodule
