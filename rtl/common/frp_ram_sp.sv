// =============================================================================
// frp_ram_sp.sv : single-port RAM wrapper
// =============================================================================

`include "frp_assert.svh"

// One access a cycle, read data one cycle after the read. With
// FRP_ASAP7_MACROS defined, a 256-deep array maps to fakeram7_256x256 tiles.
module frp_ram_sp #(
    parameter int unsigned WIDTH  = 1024,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef FRP_ASAP7_MACROS
  localparam int unsigned TILE_W = 256;
  localparam int unsigned TILES = WIDTH / TILE_W;

  if ((DEPTH != 256) || (WIDTH % TILE_W != 0)) begin : g_bad_shape
    $error("frp_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[tile*TILE_W+:TILE_W]),
        .rd_out (rdata_o[tile*TILE_W+:TILE_W])
    );
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];

  // Behavioural array
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end
`endif

  `FRP_ASSERT(a_ram_sp_addr_range, req_i |-> (32'(addr_i) < DEPTH))

endmodule
