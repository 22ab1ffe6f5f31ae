// =============================================================================
// frp_ram_sp.sv : free-output single-port RAM for proofs
// =============================================================================

// Read data is a fresh free value every cycle, so a proof that uses this
// model holds whatever the array contains.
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

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
