// =============================================================================
// frp_tx_queue_store.sv : payload store with one region per VC
// =============================================================================

`include "frp_assert.svh"

module frp_tx_queue_store
  import frp_pkg::*;
#(
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned DEPTH    = 128,
    parameter int unsigned REGION0  = 64,
    parameter int unsigned PREFETCH = 3,
    parameter int unsigned STAGE    = 3,
    parameter int unsigned LIST_W   = 9,
    parameter int unsigned ADDR_W   = $clog2(DEPTH),
    parameter int unsigned CNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       flush_i,
    // headers with data in stream order
    input  logic                       hdr_push_i,
    input  vc_e                        hdr_vc_i,
    input  logic                       guess_vc0_i,
    // payload rows
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  logic [   WIDTH-1:0]        push_data_i,
    input  logic                       push_last_i,
    output vc_e                        store_vc_o,
    output logic                       store_last_o,
    output logic [     VCS-1:0]        pop_valid_o,
    input  logic [     VCS-1:0]        pop_ready_i,
    output logic [     VCS-1:0][WIDTH-1:0] pop_data_o,
    output logic [     VCS-1:0]        empty_o,
    output logic                       blocked_o
);

  localparam int unsigned BUF_PTR_W = $clog2(PREFETCH);
  localparam int unsigned BUF_CNT_W = $clog2(PREFETCH + 1);
  localparam int unsigned LIST_DEPTH = 1 << LIST_W;
  localparam int unsigned AHEAD_W = $clog2(DEPTH + VCS * PREFETCH + 2);
  localparam int unsigned STAGE_PTR_W = $clog2(STAGE);
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE + 1);

  localparam logic [VCS-1:0][ADDR_W-1:0] BASE = {ADDR_W'(REGION0), ADDR_W'(0)};
  localparam logic [VCS-1:0][CNT_W-1:0] SIZE = {CNT_W'(DEPTH - REGION0), CNT_W'(REGION0)};

  // ===========================================================================
  // VC of each row
  // ===========================================================================

  // A payload may reach the store before its header, because the tracker
  // pushes a header once the TLP's last segment is taken. While VC1 is off
  // every payload is VC0, so a row with no header yet goes to the VC0 region
  // and is counted ahead. Otherwise the row waits in the stage until its
  // header names the VC. The stage holds more rows than the tracker can send
  // ahead of a header, so the header is always pushed.
  logic                  cur_valid_q;
  vc_e                   cur_vc_q;
  logic [LIST_DEPTH-1:0] list_q;
  logic [    LIST_W-1:0] list_wr_q;
  logic [    LIST_W-1:0] list_rd_q;
  logic [      LIST_W:0] list_count_q;
  logic [   AHEAD_W-1:0] ahead_q;

  logic [     STAGE-1:0][WIDTH-1:0] stage_q;
  logic [     STAGE-1:0]            stage_last_q;
  logic [STAGE_PTR_W-1:0]           stage_wr_q;
  logic [STAGE_PTR_W-1:0]           stage_rd_q;
  logic [STAGE_CNT_W-1:0]           stage_count_q;

  logic                  list_any;
  vc_e                   list_head;
  logic                  stage_any;
  logic [   WIDTH-1:0]   row_data;
  logic                  row_last;
  logic                  row_known;
  vc_e                   row_vc;
  logic                  push;
  logic                  direct;
  logic                  stage_in;
  logic                  stage_out;
  logic                  store;
  logic                  start;
  logic                  guessed;
  logic                  matched;
  logic                  list_push;
  logic                  list_pop;
  logic [     VCS-1:0]   region_room;

  assign list_any     = (list_count_q != '0);
  assign list_head    = vc_e'(list_q[list_rd_q]);
  assign stage_any    = (stage_count_q != '0);

  // Stage head select over the STAGE entries only, because the read pointer
  // has a spare code
  logic [WIDTH-1:0] stage_head;
  logic             stage_head_last;

  always_comb begin
    stage_head      = stage_q[0];
    stage_head_last = stage_last_q[0];
    for (int n = 1; n < STAGE; n++) begin
      if (stage_rd_q == STAGE_PTR_W'(n)) begin
        stage_head      = stage_q[n];
        stage_head_last = stage_last_q[n];
      end
    end
  end

  // The row offered to the regions is the stage head, else the input
  assign row_data     = stage_any ? stage_head : push_data_i;
  assign row_last     = stage_any ? stage_head_last : push_last_i;
  assign row_known    = cur_valid_q || list_any || guess_vc0_i;
  assign row_vc       = cur_valid_q ? cur_vc_q : (list_any ? list_head : VC0);
  assign store_vc_o   = row_vc;

  assign push_ready_o = stage_any ? (stage_count_q != STAGE_CNT_W'(STAGE))
                                  : (!row_known || region_room[row_vc]);
  assign push         = push_valid_i && push_ready_o;
  assign direct       = push && !stage_any && row_known;
  assign stage_in     = push && !direct;
  assign stage_out    = stage_any && row_known && region_room[row_vc] && !flush_i;
  assign store        = direct || stage_out;
  assign store_last_o = store && row_last;

  assign start        = store && !cur_valid_q;
  assign list_pop     = start && list_any;
  assign guessed      = start && !list_any;
  assign matched      = hdr_push_i && ((ahead_q != '0) || guessed);
  assign list_push    = hdr_push_i && !matched;

  // A flush drops every header and every partial payload, so the pairing of
  // rows with headers starts again behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_vc_q      <= VC0;
      list_wr_q     <= '0;
      list_rd_q     <= '0;
      list_count_q  <= '0;
      ahead_q       <= '0;
      stage_wr_q    <= '0;
      stage_rd_q    <= '0;
      stage_count_q <= '0;
    end else if (clear_i || flush_i) begin
      cur_valid_q   <= 1'b0;
      cur_vc_q      <= VC0;
      list_wr_q     <= '0;
      list_rd_q     <= '0;
      list_count_q  <= '0;
      ahead_q       <= '0;
      stage_wr_q    <= '0;
      stage_rd_q    <= '0;
      stage_count_q <= '0;
    end else begin
      if (store) begin
        cur_valid_q <= !row_last;
      end
      if (start) begin
        cur_vc_q <= row_vc;
      end
      list_wr_q     <= list_wr_q + LIST_W'(list_push);
      list_rd_q     <= list_rd_q + LIST_W'(list_pop);
      list_count_q  <= list_count_q + (LIST_W + 1)'(list_push) - (LIST_W + 1)'(list_pop);
      ahead_q       <= ahead_q + AHEAD_W'(guessed) - AHEAD_W'(matched);
      if (stage_in) begin
        stage_wr_q <= (stage_wr_q == STAGE_PTR_W'(STAGE - 1)) ? '0 : stage_wr_q + 1'b1;
      end
      if (stage_out) begin
        stage_rd_q <= (stage_rd_q == STAGE_PTR_W'(STAGE - 1)) ? '0 : stage_rd_q + 1'b1;
      end
      stage_count_q <= stage_count_q + STAGE_CNT_W'(stage_in) - STAGE_CNT_W'(stage_out);
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_push) begin
      list_q[list_wr_q] <= hdr_vc_i;
    end
    if (stage_in) begin
      stage_q[stage_wr_q]      <= push_data_i;
      stage_last_q[stage_wr_q] <= push_last_i;
    end
  end

  // ===========================================================================
  // Regions
  // ===========================================================================

  logic [VCS-1:0][   ADDR_W-1:0]            wr_ptr_q;
  logic [VCS-1:0][   ADDR_W-1:0]            rd_ptr_q;
  logic [VCS-1:0][    CNT_W-1:0]            ram_count_q;
  logic [VCS-1:0]                           inflight_q;
  logic [VCS-1:0][ PREFETCH-1:0][WIDTH-1:0] buf_q;
  logic [VCS-1:0][BUF_PTR_W-1:0]            buf_wr_q;
  logic [VCS-1:0][BUF_PTR_W-1:0]            buf_rd_q;
  logic [VCS-1:0][BUF_CNT_W-1:0]            buf_count_q;
  vc_e                                      read_last_q;

  logic [VCS-1:0]                           bypass;
  logic [VCS-1:0]                           want;
  logic [VCS-1:0]                           ram_read;
  logic [VCS-1:0]                           buf_write;
  logic [VCS-1:0]                           region_push;
  logic [VCS-1:0]                           pop;
  logic                                     ram_write;
  vc_e                                      read_vc;
  logic [   ADDR_W-1:0]                     waddr;
  logic [   ADDR_W-1:0]                     raddr;
  logic [    WIDTH-1:0]                     ram_rdata;

  for (genvar v = 0; v < VCS; v++) begin : g_region
    assign region_room[v] = (ram_count_q[v] != SIZE[v]);
    assign region_push[v] = store && (row_vc == vc_e'(v));
    assign pop_valid_o[v] = (buf_count_q[v] != '0);
    assign pop[v]         = pop_valid_o[v] && pop_ready_i[v];

    // Staged rows may be of either VC
    assign empty_o[v]     = (ram_count_q[v] == '0) && !inflight_q[v] && (buf_count_q[v] == '0)
                          && !stage_any;

    // A row skips the RAM while nothing older of its VC is stored or read
    assign bypass[v] = (ram_count_q[v] == '0) && !inflight_q[v]
                     && (buf_count_q[v] != BUF_CNT_W'(PREFETCH));

    // The prefetch test leaves out this cycle's pop, as in the header queues
    assign want[v] = (ram_count_q[v] != '0)
                   && ((BUF_CNT_W'(inflight_q[v]) + buf_count_q[v]) < BUF_CNT_W'(PREFETCH));
    assign ram_read[v] = want[v] && (read_vc == vc_e'(v));

    assign buf_write[v] = inflight_q[v] || (region_push[v] && bypass[v]);

    always_comb begin
      pop_data_o[v] = buf_q[v][0];
      for (int n = 1; n < PREFETCH; n++) begin
        if (buf_rd_q[v] == BUF_PTR_W'(n)) begin
          pop_data_o[v] = buf_q[v][n];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (buf_write[v]) begin
        buf_q[v][buf_wr_q[v]] <= inflight_q[v] ? ram_rdata : row_data;
      end
    end
  end

  // One read a cycle. When both VCs want a row they take turns, because each
  // stops asking once its prefetch is full.
  always_comb begin
    read_vc = VC0;
    if (want[VC0] && want[VC1]) begin
      read_vc = (read_last_q == VC0) ? VC1 : VC0;
    end else if (want[VC1]) begin
      read_vc = VC1;
    end
  end

  assign ram_write = store && !bypass[row_vc];
  assign waddr     = BASE[row_vc] + wr_ptr_q[row_vc];
  assign raddr     = BASE[read_vc] + rd_ptr_q[read_vc];

  frp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(waddr),
      .wdata_i(row_data),
      .re_i   (ram_read != '0),
      .raddr_i(raddr),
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
      inflight_q  <= '0;
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
      read_last_q <= VC0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      inflight_q  <= '0;
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
      read_last_q <= VC0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (ram_write && (row_vc == vc_e'(v))) begin
          wr_ptr_q[v] <= (wr_ptr_q[v] == ADDR_W'(SIZE[v] - 1)) ? '0 : wr_ptr_q[v] + 1'b1;
        end
        if (ram_read[v]) begin
          rd_ptr_q[v] <= (rd_ptr_q[v] == ADDR_W'(SIZE[v] - 1)) ? '0 : rd_ptr_q[v] + 1'b1;
        end
        ram_count_q[v] <= ram_count_q[v] + CNT_W'(ram_write && (row_vc == vc_e'(v)))
                        - CNT_W'(ram_read[v]);
        if (buf_write[v]) begin
          buf_wr_q[v] <= (buf_wr_q[v] == BUF_PTR_W'(PREFETCH - 1)) ? '0 : buf_wr_q[v] + 1'b1;
        end
        if (pop[v]) begin
          buf_rd_q[v] <= (buf_rd_q[v] == BUF_PTR_W'(PREFETCH - 1)) ? '0 : buf_rd_q[v] + 1'b1;
        end
        buf_count_q[v] <= buf_count_q[v] + BUF_CNT_W'(buf_write[v]) - BUF_CNT_W'(pop[v]);
      end
      inflight_q <= ram_read;
      if (ram_read != '0) begin
        read_last_q <= read_vc;
      end
    end
  end

  // ===========================================================================
  // Blocked rows
  // ===========================================================================

  // Rows are stored in stream order, so a row bound for a full region holds
  // back the rows of both VCs behind it. The flag is a cycle late, which
  // only delays the arbiter's reaction to it by a cycle.
  logic blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= 1'b0;
    end else if (clear_i || flush_i) begin
      blocked_q <= 1'b0;
    end else begin
      blocked_q <= row_known && !region_room[row_vc];
    end
  end

  assign blocked_o = blocked_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Regions never overlap: every access stays inside its own VC's rows
  `FRP_ASSERT(a_txq_store_region_split, (REGION0 > 0) && (REGION0 < DEPTH))
  `FRP_ASSERT(a_txq_store_write_region,
              ram_write |-> (waddr >= BASE[row_vc]) && (32'(waddr) < 32'(BASE[row_vc]) + 32'(SIZE[row_vc])))
  `FRP_ASSERT(a_txq_store_read_region,
              (ram_read != '0) |-> (raddr >= BASE[read_vc])
              && (32'(raddr) < 32'(BASE[read_vc]) + 32'(SIZE[read_vc])))
  `FRP_ASSERT(a_txq_store_one_read, $onehot0(ram_read))

  // A payload taken ahead of its header is VC0, and the list and the ahead
  // count are never both in use
  `FRP_ASSERT(a_txq_store_ahead_vc0, matched |-> (hdr_vc_i == VC0))
  `FRP_ASSERT(a_txq_store_list_or_ahead, !(list_any && (ahead_q != '0)))
  `FRP_ASSERT(a_txq_store_list_room, list_push |-> (list_count_q < (LIST_W + 1)'(LIST_DEPTH)) || list_pop)
  `FRP_ASSERT(a_txq_store_ahead_room, guessed |-> (ahead_q != '1))

  for (genvar v = 0; v < VCS; v++) begin : g_check
    `FRP_ASSERT(a_txq_store_ram_range, ram_count_q[v] <= SIZE[v])
    `FRP_ASSERT(a_txq_store_buf_room,
                buf_write[v] |-> (buf_count_q[v] < BUF_CNT_W'(PREFETCH)) || pop[v])
    `FRP_ASSERT(a_txq_store_pop_known, pop_valid_o[v] |-> !$isunknown(pop_data_o[v]))
  end

  `FRP_ASSERT_KNOWN(a_txq_store_push_known, push_valid_i)

endmodule
