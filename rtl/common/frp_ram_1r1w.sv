// =============================================================================
// frp_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

`include "frp_assert.svh"

// Read data one cycle after the read. A read of the address written in the
// same cycle returns the old data. With FRP_ASAP7_MACROS defined the array
// maps to fakeregfile_64x64 tiles, so DEPTH must be a multiple of 64.
module frp_ram_1r1w #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef FRP_ASAP7_MACROS
  // The 128-word register file is not used. Its supply rails on the pin
  // layer run to 24 nm behind the pins, and the router leaves spacing faults
  // at its read clock pin.
  localparam int unsigned TILE_W = 64;
  localparam int unsigned TILE_D = 64;
  localparam int unsigned TILE_A = $clog2(TILE_D);
  localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned ROWS = DEPTH / TILE_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COLS*TILE_W-1:0]                  wdata_wide;
  logic [       ROWS-1:0][COLS*TILE_W-1:0] rdata_rows;
  logic [      ROW_W-1:0]                  rrow_q;

  assign wdata_wide = (COLS * TILE_W)'(wdata_i);

  if (DEPTH % TILE_D != 0) begin : g_bad_shape
    $error("frp_ram_1r1w: depth %0d is not a multiple of %0d", DEPTH, TILE_D);
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i && (ROWS == 1 || (32'(waddr_i) >> TILE_A) == row)),
          .waddr_in (waddr_i[TILE_A-1:0]),
          .wdata_in (wdata_wide[col*TILE_W+:TILE_W]),
          .wmask_in ({TILE_W{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i && (ROWS == 1 || (32'(raddr_i) >> TILE_A) == row)),
          .raddr_in (raddr_i[TILE_A-1:0]),
          .rdata_out(rdata_rows[row][col*TILE_W+:TILE_W])
      );
    end
  end

  // Row select for the read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rrow_q <= '0;
    end else if (re_i) begin
      rrow_q <= ROW_W'(32'(raddr_i) >> TILE_A);
    end
  end

  // A single row has no select, so the index never passes the array end
  if (ROWS == 1) begin : g_one_row
    assign rdata_o = rdata_rows[0][WIDTH-1:0];
  end else begin : g_rows
    assign rdata_o = rdata_rows[rrow_q][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];

  // Behavioural array
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end
`endif

  `FRP_ASSERT(a_ram_1r1w_waddr_range, we_i |-> (32'(waddr_i) < DEPTH))
  `FRP_ASSERT(a_ram_1r1w_raddr_range, re_i |-> (32'(raddr_i) < DEPTH))

endmodule
