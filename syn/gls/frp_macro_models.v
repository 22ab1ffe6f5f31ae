// =============================================================================
// frp_macro_models.v : simulation models of the ASAP7 RAM macros
// =============================================================================

// Contents start unknown, as in the macros. Both models take the read on the
// clock edge, so a read of the word written at the same edge returns the old
// data, as the RAM wrappers expect.

module fakeregfile_64x64 (
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] memory[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule

module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] memory[0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
