// =============================================================================
// frp_rx_buf_cplq.sv : completion header queue in banked RAM
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_cplq
  import frp_pkg::*;
#(
    parameter int unsigned WIDTH  = $bits(rx_cpl_t),
    parameter int unsigned DEPTH  = CPLQ_HDRS,
    parameter int unsigned CNT_W  = $clog2(DEPTH) + 1,
    parameter int unsigned PUSH_W = $clog2(RX_SLOTS + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic [  PUSH_W-1:0]            push_count_i,
    input  logic [RX_SLOTS-1:0][WIDTH-1:0] push_data_i,
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output logic [   WIDTH-1:0]            out_data_o,
    output logic [   CNT_W-1:0]            count_o
);

  // Five entries can arrive in one beat, so the queue has eight banks of the
  // smallest RAM depth and holds more slots than it ever fills.
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = 128;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned PTR_W = BANK_W + ROW_W;
  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  logic [  PTR_W-1:0]            wr_ptr_q;
  logic [  PTR_W-1:0]            fetch_ptr_q;
  logic [  CNT_W-1:0]            count_q;
  logic [  CNT_W-1:0]            unfetched_q;
  logic                          fetch;
  logic                          fetch_q;
  logic [ BANK_W-1:0]            fetch_bank_q;
  logic                          pop;
  logic                          fifo_ready;
  logic [AHEAD_W-1:0]            fifo_count;

  // ===========================================================================
  // Banked storage
  // ===========================================================================

  logic [  BANKS-1:0]            we;
  logic [  BANKS-1:0][ROW_W-1:0] slot_row;
  logic [  BANKS-1:0][WIDTH-1:0] wdata;
  logic [  BANKS-1:0][WIDTH-1:0] rdata;

  // The data of every place goes to its bank whether it is pushed or not, so
  // the late push count reaches only the write enables.
  always_comb begin
    we       = '0;
    slot_row = '0;
    wdata    = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic [PTR_W-1:0] index;
      index = wr_ptr_q + PTR_W'(slot);
      wdata[index[BANK_W-1:0]] = push_data_i[slot];
      if (PUSH_W'(slot) < push_count_i) begin
        we[index[BANK_W-1:0]]       = 1'b1;
        slot_row[index[BANK_W-1:0]] = index[PTR_W-1:BANK_W];
      end
    end
  end

  // Write row of each bank
  //
  // Each bank keeps the row of its next entry in a register, which drives the
  // write address pins of its register files in place of the pointer adder
  // and the late push count. A beat writes at most one entry in a bank and
  // passes over only the banks it writes, so a row steps on its own bank's
  // write enable.
  logic [BANKS-1:0][ROW_W-1:0] row_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    frp_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we[bank]),
        .waddr_i(row_q[bank]),
        .wdata_i(wdata[bank]),
        .re_i   (fetch && (fetch_ptr_q[BANK_W-1:0] == BANK_W'(bank))),
        .raddr_i(fetch_ptr_q[PTR_W-1:BANK_W]),
        .rdata_o(rdata[bank])
    );
  end

  // ===========================================================================
  // Prefetch into the output FIFO
  // ===========================================================================

  assign fetch = (unfetched_q != '0) && (AHEAD_W'(fifo_count) + AHEAD_W'(fetch_q) < AHEAD_W'(AHEAD));
  assign pop = out_valid_o && out_ready_i;

  frp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(AHEAD)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (fetch_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (rdata[fetch_bank_q]),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      row_q        <= '0;
      fetch_ptr_q  <= '0;
      count_q      <= '0;
      unfetched_q  <= '0;
      fetch_q      <= 1'b0;
      fetch_bank_q <= '0;
    end else if (clear_i) begin
      wr_ptr_q     <= '0;
      row_q        <= '0;
      fetch_ptr_q  <= '0;
      count_q      <= '0;
      unfetched_q  <= '0;
      fetch_q      <= 1'b0;
      fetch_bank_q <= '0;
    end else begin
      wr_ptr_q     <= wr_ptr_q + PTR_W'(push_count_i);
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (we[bank]) begin
          row_q[bank] <= row_q[bank] + 1'b1;
        end
      end
      fetch_ptr_q  <= fetch_ptr_q + PTR_W'(fetch);
      count_q      <= count_q + CNT_W'(push_count_i) - CNT_W'(pop);
      unfetched_q  <= unfetched_q + CNT_W'(push_count_i) - CNT_W'(fetch);
      fetch_q      <= fetch;
      fetch_bank_q <= fetch_ptr_q[BANK_W-1:0];
    end
  end

  assign count_o = count_q;

  `FRP_ASSERT(a_cplq_no_overflow, CNT_W'(push_count_i) <= CNT_W'(DEPTH) - count_q + CNT_W'(pop))
  `FRP_ASSERT(a_cplq_fifo_room, fetch_q |-> fifo_ready)
  `FRP_ASSERT(a_cplq_unfetched_le_count, unfetched_q <= count_q)
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_row_check
    `FRP_ASSERT(a_cplq_row, we[bank] |-> (row_q[bank] == slot_row[bank]))
  end

  // Containment clear empties the queue under a waiting consumer
  `FRP_ASSERT(a_cplq_out_hold,
              (out_valid_o && !out_ready_i && !clear_i) |=> (out_valid_o && $stable(out_data_o)))

endmodule
