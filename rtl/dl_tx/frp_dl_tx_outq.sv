// =============================================================================
// frp_dl_tx_outq.sv : packed-beat queue and LPHY output register
// =============================================================================

`include "frp_assert.svh"

module frp_dl_tx_outq
  import frp_pkg::*;
  import frp_dl_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    output logic       beat_idle_o,
    input  lphy_beat_t beat_i,

    output logic       lphy_tx_valid_o,
    input  logic       lphy_tx_ready_i,
    output lphy_beat_t lphy_beat_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned ADDR_W = $clog2(OUTQ_RAM_DEPTH);
  localparam int unsigned COUNT_W = $clog2(OUTQ_BEATS + 1);
  localparam int unsigned HEAD_W = 2;

  // ===========================================================================
  // State
  // ===========================================================================

  logic        [ ADDR_W-1:0] wr_ptr_q;
  logic        [ ADDR_W-1:0] rd_ptr_q;
  logic        [COUNT_W-1:0] ram_count_q;
  logic                      read_wait_q;
  logic                      out_valid_q;
  logic                      skid_valid_q;
  logic        [ BEAT_W-1:0] out_data_q;
  lphy_marks_t               out_marks_q;
  lphy_beat_t                skid_q;

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic                      ram_empty;
  logic                      bypass_ok;
  logic                      push;
  logic                      bypass;
  logic                      ram_we;

  // A beat skips the RAM only when nothing is queued ahead of it beyond the
  // output register, which keeps the empty-queue latency at one cycle.
  assign ram_empty    = (ram_count_q == '0);
  assign bypass_ok    = ram_empty && !read_wait_q && !skid_valid_q;
  assign beat_idle_o  = bypass_ok;
  assign beat_ready_o = bypass_ok || (ram_count_q != COUNT_W'(OUTQ_BEATS));
  assign push         = beat_valid_i && beat_ready_o;
  assign bypass       = push && bypass_ok;
  assign ram_we       = push && !bypass_ok;

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic                    pop;
  logic       [HEAD_W-1:0] head_after;
  logic                    ram_re;
  lphy_beat_t              ram_rdata;
  logic                    arrive;
  lphy_beat_t              arrive_beat;

  // A read is issued only if the output and skid registers can take its data
  // in the next cycle whatever the LPHY does then.
  assign pop = out_valid_q && lphy_tx_ready_i;
  assign head_after  = HEAD_W'(out_valid_q) + HEAD_W'(skid_valid_q) + HEAD_W'(read_wait_q)
                     - HEAD_W'(pop);
  assign ram_re = !ram_empty && (head_after <= HEAD_W'(1));
  assign arrive = read_wait_q || bypass;
  assign arrive_beat = read_wait_q ? ram_rdata : beat_i;

  frp_ram_1r1w #(
      .WIDTH($bits(lphy_beat_t)),
      .DEPTH(OUTQ_RAM_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(beat_i),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Pointers
  // ===========================================================================

  // The late write enable only selects between precomputed values
  logic [ ADDR_W-1:0] wr_ptr_next;
  logic [ ADDR_W-1:0] rd_ptr_next;
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;

  assign wr_ptr_next = wr_ptr_q + 1'b1;
  assign rd_ptr_next = rd_ptr_q + 1'b1;
  assign count_up    = ram_count_q + 1'b1;
  assign count_down  = ram_count_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      read_wait_q <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      read_wait_q <= 1'b0;
    end else begin
      if (ram_we) begin
        wr_ptr_q <= wr_ptr_next;
      end
      if (ram_re) begin
        rd_ptr_q <= rd_ptr_next;
      end
      if (ram_we && !ram_re) begin
        ram_count_q <= count_up;
      end else if (!ram_we && ram_re) begin
        ram_count_q <= count_down;
      end
      read_wait_q <= ram_re;
    end
  end

  // ===========================================================================
  // Output and skid registers
  // ===========================================================================

  logic out_load;
  logic out_from_skid;
  logic skid_load;

  assign out_load      = !out_valid_q || lphy_tx_ready_i;
  assign out_from_skid = out_load && skid_valid_q;
  assign skid_load     = arrive && (skid_valid_q ? out_load : !out_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      out_marks_q  <= '0;
    end else if (clear_i) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      out_marks_q  <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || arrive;
        if (out_from_skid) begin
          out_marks_q <= skid_q.marks;
        end else if (arrive) begin
          out_marks_q <= arrive_beat.marks;
        end else begin
          out_marks_q <= '0;
        end
      end
      if (skid_load) begin
        skid_valid_q <= 1'b1;
      end else if (out_from_skid) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  // Data and the skid register hold no control state
  always_ff @(posedge clk_i) begin
    if (out_load && (skid_valid_q || arrive)) begin
      out_data_q <= out_from_skid ? skid_q.data : arrive_beat.data;
    end
    if (skid_load) begin
      skid_q <= arrive_beat;
    end
  end

  assign lphy_beat_o.data  = out_data_q;
  assign lphy_beat_o.marks = out_marks_q;
  assign lphy_tx_valid_o   = out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_outq_count_range, ram_count_q <= COUNT_W'(OUTQ_BEATS))
  `FRP_ASSERT(a_outq_no_overflow, beat_valid_i |-> beat_ready_o)
  `FRP_ASSERT(a_outq_head_room, !(arrive && skid_valid_q && !out_load))
  `FRP_ASSERT(a_outq_skid_behind_out, skid_valid_q |-> out_valid_q)
  `FRP_ASSERT(a_outq_bypass_exclusive, !(bypass && read_wait_q))
  `FRP_ASSERT(a_outq_idle_is_empty, beat_idle_o |-> (ram_empty && !skid_valid_q))
  `FRP_ASSERT(a_outq_read_known, read_wait_q |-> !$isunknown(ram_rdata.marks))
  `FRP_ASSERT_KNOWN(a_outq_valid_known, {lphy_tx_valid_o, beat_ready_o, beat_idle_o})

endmodule
