// =============================================================================
// frp_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

`include "frp_assert.svh"

// Read data one cycle after the read. A read of the address written in the
// same cycle returns the old data. With FRP_ASAP7_MACROS defined the array
// maps to fakeregfile_64x64 tiles, so DEPTH must be a multiple of 64.
//
// With WRITE_STAGE set the array is written a cycle after the write port,
// from registers of each row of tiles, so that no logic of the user drives the
// write pins of many tiles. A read of the address held in the stage takes the
// held data instead, and the ports behave as without the stage.
module frp_ram_1r1w #(
    parameter int unsigned WIDTH       = 64,
    parameter int unsigned DEPTH       = 128,
    parameter int unsigned ADDR_W      = $clog2(DEPTH),
    parameter bit          WRITE_STAGE = 1'b0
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

  logic [WIDTH-1:0] array_rdata;

  // ===========================================================================
  // Write stage
  // ===========================================================================

  logic              array_we;
  logic [ADDR_W-1:0] array_waddr;
  logic [ WIDTH-1:0] array_wdata;

  if (WRITE_STAGE) begin : g_stage
    logic              stage_we_q;
    logic [ADDR_W-1:0] stage_waddr_q;
    logic [ WIDTH-1:0] stage_wdata_q;
    logic              bypass_q;
    logic [ WIDTH-1:0] bypass_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_we_q <= 1'b0;
        bypass_q   <= 1'b0;
      end else begin
        stage_we_q <= we_i;
        if (re_i) begin
          bypass_q <= stage_we_q && (stage_waddr_q == raddr_i);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        stage_waddr_q <= waddr_i;
        stage_wdata_q <= wdata_i;
      end
      if (re_i) begin
        bypass_data_q <= stage_wdata_q;
      end
    end

    assign array_we    = stage_we_q;
    assign array_waddr = stage_waddr_q;
    assign array_wdata = stage_wdata_q;
    assign rdata_o     = bypass_q ? bypass_data_q : array_rdata;
  end else begin : g_no_stage
    assign array_we    = we_i;
    assign array_waddr = waddr_i;
    assign array_wdata = wdata_i;
    assign rdata_o     = array_rdata;
  end

  // ===========================================================================
  // Array
  // ===========================================================================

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

  logic [ROWS-1:0][COLS*TILE_W-1:0] rdata_rows;
  logic [ROW_W-1:0]                 rrow_q;

  if (DEPTH % TILE_D != 0) begin : g_bad_shape
    $error("frp_ram_1r1w: depth %0d is not a multiple of %0d", DEPTH, TILE_D);
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic                   row_we;
    logic [     TILE_A-1:0] row_waddr;
    logic [COLS*TILE_W-1:0] row_wdata;
    logic                   row_hit;

    assign row_hit = (ROWS == 1) || ((32'(waddr_i) >> TILE_A) == row);

    // Each row loads only on writes to its own tiles, so the copies differ
    // and synthesis keeps them apart
    if (WRITE_STAGE) begin : g_row_stage
      logic                   row_we_q;
      logic [     TILE_A-1:0] row_waddr_q;
      logic [COLS*TILE_W-1:0] row_wdata_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_we_q <= 1'b0;
        end else begin
          row_we_q <= we_i && row_hit;
        end
      end

      always_ff @(posedge clk_i) begin
        if (we_i && row_hit) begin
          row_waddr_q <= waddr_i[TILE_A-1:0];
          row_wdata_q <= (COLS * TILE_W)'(wdata_i);
        end
      end

      assign row_we    = row_we_q;
      assign row_waddr = row_waddr_q;
      assign row_wdata = row_wdata_q;

      `FRP_ASSERT(a_row_stage_we, row_we_q == (array_we && ((ROWS == 1) ||
                                  ((32'(array_waddr) >> TILE_A) == row))))
      `FRP_ASSERT(a_row_stage_data, row_we_q |-> (row_waddr_q == array_waddr[TILE_A-1:0]) &&
                                    (row_wdata_q == (COLS * TILE_W)'(array_wdata)))
    end else begin : g_row_direct
      assign row_we    = we_i && row_hit;
      assign row_waddr = waddr_i[TILE_A-1:0];
      assign row_wdata = (COLS * TILE_W)'(wdata_i);
    end

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (row_we),
          .waddr_in (row_waddr),
          .wdata_in (row_wdata[col*TILE_W+:TILE_W]),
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
    assign array_rdata = rdata_rows[0][WIDTH-1:0];
  end else begin : g_rows
    assign array_rdata = rdata_rows[rrow_q][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];

  // Behavioural array
  always_ff @(posedge clk_i) begin
    if (array_we) begin
      mem_q[array_waddr] <= array_wdata;
    end
    if (re_i) begin
      array_rdata <= mem_q[raddr_i];
    end
  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_ram_1r1w_waddr_range, we_i |-> (32'(waddr_i) < DEPTH))
  `FRP_ASSERT(a_ram_1r1w_raddr_range, re_i |-> (32'(raddr_i) < DEPTH))

`ifdef FRP_ASSERT_ON
  // Port model for the write stage: an array written at the port, read the
  // same way, whose read data must match
  if (WRITE_STAGE) begin : g_stage_check
    logic [WIDTH-1:0] model_q      [DEPTH];
    logic [DEPTH-1:0] model_known_q;
    logic [WIDTH-1:0] model_rdata_q;
    logic             model_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        model_known_q <= '0;
        model_valid_q <= 1'b0;
      end else begin
        if (we_i) begin
          model_known_q[waddr_i] <= 1'b1;
        end
        if (re_i) begin
          model_valid_q <= model_known_q[raddr_i];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        model_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        model_rdata_q <= model_q[raddr_i];
      end
    end

    `FRP_ASSERT(a_ram_1r1w_stage_rdata, model_valid_q |-> (rdata_o == model_rdata_q))
    `FRP_ASSERT(a_ram_1r1w_stage_hold, g_stage.stage_we_q |->
                                       (g_stage.stage_waddr_q == $past(waddr_i)) &&
                                       (g_stage.stage_wdata_q == $past(wdata_i)))
  end
`endif

endmodule
