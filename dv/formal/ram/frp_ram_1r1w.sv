// =============================================================================
// frp_ram_1r1w.sv : free-output one-read one-write RAM for proofs
// =============================================================================

// Read data is a fresh free value every cycle, so a proof that uses this
// model holds whatever the array contains.
module frp_ram_1r1w #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH),
    /* verilator lint_off UNUSEDPARAM */  // read data is free with or without it
    parameter bit          WRITE_STAGE = 1'b0
    /* verilator lint_on UNUSEDPARAM */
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

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
