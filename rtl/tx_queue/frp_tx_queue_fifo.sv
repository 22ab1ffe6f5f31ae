// =============================================================================
// frp_tx_queue_fifo.sv : RAM FIFO with bypass and head prefetch
// =============================================================================

`include "frp_assert.svh"

module frp_tx_queue_fifo #(
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned DEPTH    = 128,
    parameter int unsigned PREFETCH = 3,
    parameter bit          HEAD_REG = 1'b0,
    parameter int unsigned ADDR_W   = $clog2(DEPTH),
    parameter int unsigned CNT_W    = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o,
    output logic             empty_o
);

  localparam int unsigned BUF_PTR_W = $clog2(PREFETCH);
  localparam int unsigned BUF_CNT_W = $clog2(PREFETCH + 1);

  // ===========================================================================
  // State
  // ===========================================================================

  logic [   ADDR_W-1:0]            wr_ptr_q;
  logic [   ADDR_W-1:0]            rd_ptr_q;
  logic [    CNT_W-1:0]            ram_count_q;
  logic                            inflight_q;
  logic [ PREFETCH-1:0][WIDTH-1:0] buf_q;
  logic [BUF_PTR_W-1:0]            buf_wr_q;
  logic [BUF_PTR_W-1:0]            buf_rd_q;
  logic [BUF_CNT_W-1:0]            buf_count_q;

  logic                            push;
  logic                            pop;
  logic                            bypass;
  logic                            ram_write;
  logic                            ram_read;
  logic                            buf_write;
  logic [    WIDTH-1:0]            buf_wdata;
  logic [    WIDTH-1:0]            ram_rdata;

  // ===========================================================================
  // Push and pop
  // ===========================================================================

  assign push_ready_o = (ram_count_q != CNT_W'(DEPTH));
  assign push = push_valid_i && push_ready_o;
  assign pop_valid_o = (buf_count_q != '0);
  assign pop = pop_valid_o && pop_ready_i;
  assign empty_o = (ram_count_q == '0) && !inflight_q && (buf_count_q == '0);

  // Head select over the PREFETCH entries only, because the read pointer has
  // spare codes when PREFETCH is not a power of two
  logic [WIDTH-1:0] head;

  always_comb begin
    head = buf_q[0];
    for (int n = 1; n < PREFETCH; n++) begin
      if (buf_rd_q == BUF_PTR_W'(n)) begin
        head = buf_q[n];
      end
    end
  end

  // An entry skips the RAM while nothing older is stored or being read, so
  // an idle queue adds one cycle only.
  assign bypass = (ram_count_q == '0) && !inflight_q && (buf_count_q != BUF_CNT_W'(PREFETCH));
  assign ram_write = push && !bypass;

  // The prefetch test leaves out this cycle's pop to keep the consumer off the
  // RAM read enable; three buffer entries still give one entry per cycle.
  assign ram_read  = (ram_count_q != '0)
                   && ((BUF_CNT_W'(inflight_q) + buf_count_q) < BUF_CNT_W'(PREFETCH));

  assign buf_write = inflight_q || (push && bypass);
  assign buf_wdata = inflight_q ? ram_rdata : push_data_i;

  // ===========================================================================
  // Storage
  // ===========================================================================

  frp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      inflight_q  <= 1'b0;
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      inflight_q  <= 1'b0;
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + CNT_W'(ram_write) - CNT_W'(ram_read);
      inflight_q  <= ram_read;
      if (buf_write) begin
        buf_wr_q <= (buf_wr_q == BUF_PTR_W'(PREFETCH - 1)) ? '0 : buf_wr_q + 1'b1;
      end
      if (pop) begin
        buf_rd_q <= (buf_rd_q == BUF_PTR_W'(PREFETCH - 1)) ? '0 : buf_rd_q + 1'b1;
      end
      buf_count_q <= buf_count_q + BUF_CNT_W'(buf_write) - BUF_CNT_W'(pop);
    end
  end

  // Prefetch buffer holds data only
  always_ff @(posedge clk_i) begin
    if (buf_write) begin
      buf_q[buf_wr_q] <= buf_wdata;
    end
  end

  // ===========================================================================
  // Head
  // ===========================================================================

  // With HEAD_REG the head is a register of its own, loaded with the entry
  // that will be at the read pointer in the next cycle. The consumer's
  // decision then starts at a flop, not behind the read pointer's fan-out
  // into every bit of the select. The pop only picks between two values.
  if (HEAD_REG) begin : g_head_reg
    logic [ PREFETCH-1:0][WIDTH-1:0] buf_next;
    logic [BUF_PTR_W-1:0]            rd_step;
    logic [    WIDTH-1:0]            head_stay;
    logic [    WIDTH-1:0]            head_step;
    logic [    WIDTH-1:0]            head_q;

    assign rd_step = (buf_rd_q == BUF_PTR_W'(PREFETCH - 1)) ? '0 : buf_rd_q + 1'b1;

    always_comb begin
      buf_next = buf_q;
      if (buf_write) begin
        buf_next[buf_wr_q] = buf_wdata;
      end
      head_stay = buf_next[0];
      head_step = buf_next[0];
      for (int n = 1; n < PREFETCH; n++) begin
        if (buf_rd_q == BUF_PTR_W'(n)) begin
          head_stay = buf_next[n];
        end
        if (rd_step == BUF_PTR_W'(n)) begin
          head_step = buf_next[n];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      head_q <= pop ? head_step : head_stay;
    end

    assign pop_data_o = head_q;

    `FRP_ASSERT(a_txq_fifo_head_reg, pop_valid_o |-> (head_q == head))
  end else begin : g_head_mux
    assign pop_data_o = head;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_txq_fifo_ram_range, ram_count_q <= CNT_W'(DEPTH))
  `FRP_ASSERT(a_txq_fifo_buf_ptr_range, (32'(buf_rd_q) < PREFETCH) && (32'(buf_wr_q) < PREFETCH))
  `FRP_ASSERT(a_txq_fifo_buf_room, buf_write |-> (buf_count_q < BUF_CNT_W'(PREFETCH)) || pop)
  `FRP_ASSERT(a_txq_fifo_read_stored, ram_read |-> (ram_count_q != '0))
  `FRP_ASSERT(a_txq_fifo_order, (push && bypass) |-> !inflight_q && (ram_count_q == '0))
  `FRP_ASSERT_KNOWN(a_txq_fifo_push_known, push_valid_i)
  `FRP_ASSERT_KNOWN(a_txq_fifo_pop_known, pop_valid_o)
  `FRP_ASSERT(a_txq_fifo_pop_data_known, pop_valid_o |-> !$isunknown(pop_data_o))

endmodule
