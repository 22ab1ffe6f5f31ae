// =============================================================================
// frp_rx_buf_cplq.sv : completion header queue in banked RAM
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_cplq
  import frp_pkg::*;
  import frp_rx_buf_pkg::packed_end;
#(
    parameter int unsigned WIDTH  = $bits(rx_cpl_t),
    parameter int unsigned DEPTH  = CPLQ_HDRS,
    parameter int unsigned CNT_W  = $clog2(DEPTH) + 1,
    parameter int unsigned PUSH_W = $clog2(RX_SLOTS + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic [RX_SLOTS-1:0]            push_valid_i,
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
  logic [ PUSH_W-1:0]            push_count;

  // ===========================================================================
  // Banked storage
  // ===========================================================================

  logic [  BANKS-1:0]            we;
  logic [  BANKS-1:0][ROW_W-1:0] slot_row;
  logic [  BANKS-1:0][WIDTH-1:0] wdata;
  logic [  BANKS-1:0][WIDTH-1:0] rdata;

  // The data of every place goes to its bank whether it is pushed or not, so
  // the late pushes reach only the write enables.
  always_comb begin
    we         = '0;
    slot_row   = '0;
    wdata      = '0;
    push_count = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic [PTR_W-1:0] index;
      index = wr_ptr_q + PTR_W'(slot);
      wdata[index[BANK_W-1:0]]    = push_data_i[slot];
      slot_row[index[BANK_W-1:0]] = index[PTR_W-1:BANK_W];
      we[index[BANK_W-1:0]]       = push_valid_i[slot];
      push_count                  = push_count + PUSH_W'(push_valid_i[slot]);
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

  // ===========================================================================
  // Pointer and count steps
  // ===========================================================================

  // The pushes are the commit decisions of both VCs and come last. The next
  // write pointer and counts are formed for every push count from the
  // registers, and the packed pushes only pick one, so no adder follows them.
  logic [RX_SLOTS:0]            push_end;
  logic [RX_SLOTS:0][PTR_W-1:0] wr_step;
  logic [RX_SLOTS:0][CNT_W-1:0] count_step;
  logic [RX_SLOTS:0][CNT_W-1:0] unfetched_step;
  logic [   PTR_W-1:0]          wr_ptr_d;
  logic [   CNT_W-1:0]          count_d;
  logic [   CNT_W-1:0]          unfetched_d;

  assign push_end = packed_end(push_valid_i);

  always_comb begin
    for (int unsigned step = 0; step <= RX_SLOTS; step++) begin
      wr_step[step]        = wr_ptr_q + PTR_W'(step);
      count_step[step]     = count_q - CNT_W'(pop) + CNT_W'(step);
      unfetched_step[step] = unfetched_q - CNT_W'(fetch) + CNT_W'(step);
    end

    wr_ptr_d    = '0;
    count_d     = '0;
    unfetched_d = '0;
    for (int unsigned step = 0; step <= RX_SLOTS; step++) begin
      wr_ptr_d    = wr_ptr_d | (wr_step[step] & {PTR_W{push_end[step]}});
      count_d     = count_d | (count_step[step] & {CNT_W{push_end[step]}});
      unfetched_d = unfetched_d | (unfetched_step[step] & {CNT_W{push_end[step]}});
    end
  end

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
      wr_ptr_q     <= wr_ptr_d;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (we[bank]) begin
          row_q[bank] <= row_q[bank] + 1'b1;
        end
      end
      fetch_ptr_q  <= fetch_ptr_q + PTR_W'(fetch);
      count_q      <= count_d;
      unfetched_q  <= unfetched_d;
      fetch_q      <= fetch;
      fetch_bank_q <= fetch_ptr_q[BANK_W-1:0];
    end
  end

  assign count_o = count_q;

  `FRP_ASSERT(a_cplq_no_overflow, CNT_W'(push_count) <= CNT_W'(DEPTH) - count_q + CNT_W'(pop))
  `FRP_ASSERT(a_cplq_push_packed, (push_valid_i & (push_valid_i + 1'b1)) == '0)
  `FRP_ASSERT(a_cplq_wr_ptr_step, wr_ptr_d == wr_ptr_q + PTR_W'(push_count))
  `FRP_ASSERT(a_cplq_count_step, count_d == count_q + CNT_W'(push_count) - CNT_W'(pop))
  `FRP_ASSERT(a_cplq_unfetched_step,
              unfetched_d == unfetched_q + CNT_W'(push_count) - CNT_W'(fetch))
  `FRP_ASSERT(a_cplq_fifo_room, fetch_q |-> fifo_ready)
  `FRP_ASSERT(a_cplq_unfetched_le_count, unfetched_q <= count_q)
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_row_check
    `FRP_ASSERT(a_cplq_row, we[bank] |-> (row_q[bank] == slot_row[bank]))
  end

  // Containment clear empties the queue under a waiting consumer
  `FRP_ASSERT(a_cplq_out_hold,
              (out_valid_o && !out_ready_i && !clear_i) |=> (out_valid_o && $stable(out_data_o)))

endmodule
