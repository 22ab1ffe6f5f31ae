// =============================================================================
// frp_ib_bridge_descq.sv : RAM-backed descriptor FIFO with prefetch
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge_descq #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,
    output logic [CNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned SKID = 2;
  localparam int unsigned SKID_W = $clog2(SKID + 1);

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // Entries live in the RAM until they are read into a two-entry output
  // buffer. A read takes one cycle, so reads are issued only while the
  // buffer has room for every read in flight.
  logic [ CNT_W-1:0] count_q;
  logic [ CNT_W-1:0] ram_count_q;
  logic [ PTR_W-1:0] wr_ptr_q;
  logic [ PTR_W-1:0] rd_ptr_q;
  logic              push;
  logic              pop;
  logic              ram_read;
  logic              read_pending_q;
  logic [SKID_W-1:0] skid_count_q;
  logic              bypass;

  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign out_valid_o = (skid_count_q != '0);
  assign count_o = count_q;

  // A push goes straight to the output buffer when nothing is queued ahead
  // of it, because the RAM cannot return a word in the cycle it is written.
  assign bypass   = push && (ram_count_q == '0) && !read_pending_q
                 && ((32'(skid_count_q) - 32'(pop)) < SKID);
  assign ram_read = (ram_count_q != '0)
                 && ((32'(skid_count_q) + 32'(read_pending_q) - 32'(pop)) < SKID);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      ram_count_q    <= '0;
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      read_pending_q <= 1'b0;
    end else if (clear_i) begin
      count_q        <= '0;
      ram_count_q    <= '0;
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      read_pending_q <= 1'b0;
    end else begin
      count_q        <= count_q + CNT_W'(push) - CNT_W'(pop);
      ram_count_q    <= ram_count_q + CNT_W'(push && !bypass) - CNT_W'(ram_read);
      read_pending_q <= ram_read;
      if (push && !bypass) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [WIDTH-1:0] ram_rdata;

  frp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push && !bypass),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  logic [ SKID-1:0][WIDTH-1:0] skid_q;
  logic                        fill;
  logic [WIDTH-1:0]            fill_data;
  logic                        fill_slot;

  assign fill      = bypass || read_pending_q;
  assign fill_data = read_pending_q ? ram_rdata : in_data_i;
  assign fill_slot = skid_count_q[0] ^ pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
    end else if (clear_i) begin
      skid_count_q <= '0;
    end else begin
      skid_count_q <= skid_count_q + SKID_W'(fill) - SKID_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      skid_q[0] <= skid_q[1];
    end
    if (fill) begin
      skid_q[fill_slot] <= fill_data;
    end
  end

  assign out_data_o = skid_q[0];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_descq_no_double_fill, !(bypass && read_pending_q))
  `FRP_ASSERT(a_descq_skid_range, 32'(skid_count_q) <= SKID)
  `FRP_ASSERT(a_descq_count_sum,
              count_q == CNT_W'(ram_count_q + CNT_W'(skid_count_q) + CNT_W'(read_pending_q)))
  `FRP_ASSERT(a_descq_out_known, out_valid_o |-> !$isunknown(out_data_o))

endmodule
