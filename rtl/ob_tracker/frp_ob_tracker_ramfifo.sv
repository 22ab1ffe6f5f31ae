// =============================================================================
// frp_ob_tracker_ramfifo.sv : FIFO on a one-read one-write RAM
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_ramfifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned OUT_DEPTH = 2,
    parameter int unsigned PTR_W = $clog2(DEPTH)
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
    output logic             empty_o
);


  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W:0] stored_q;
  logic             pending_q;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [PTR_W+1:0] total;
  logic             push;
  logic             fetch;
  logic [WIDTH-1:0] ram_rdata;
  logic             out_ready;

  assign total      = (PTR_W + 2)'(stored_q) + (PTR_W + 2)'(pending_q) + (PTR_W + 2)'(out_count);
  assign in_ready_o = (total < (PTR_W + 2)'(DEPTH));
  assign push       = in_valid_i && in_ready_o;
  assign fetch      = (stored_q != '0) && ((32'(pending_q) + 32'(out_count)) < OUT_DEPTH);

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      stored_q  <= '0;
      pending_q <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      stored_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      stored_q  <= stored_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(fetch);
      pending_q <= fetch;
    end
  end

  frp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (fetch),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Output stage
  frp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (pending_q),
      .in_ready_o (out_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (out_count)
  );

  // An entry is in the RAM for two cycles before it shows at the output
  assign empty_o = (total == '0);

  `FRP_ASSERT(a_ramfifo_no_overflow, in_valid_i |-> in_ready_o)
  `FRP_ASSERT(a_ramfifo_out_room, pending_q |-> out_ready)

endmodule
