// =============================================================================
// frp_ob_tracker_wr_cmd.sv : write burst queue and window sums
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_wr_cmd
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input frp_cfg_t cfg_i,
    input logic     clear_i,
    input logic     dl_up_i,

    // decoded bursts
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  wr_cmd_t in_i,
    input  logic    in_alive_i,

    // head entry
    output logic                 valid_o,
    input  logic                 pop_i,
    output wr_cmd_t              head_o,
    output logic                 head_alive_o,
    output logic    [      31:0] head_line_o,
    output logic    [PAGE_W-1:0] head_page_o,
    output logic                 alive_ahead_o
);

  // ===========================================================================
  // Burst queue
  // ===========================================================================

  // Decoded bursts wait here for the current burst to end. Each entry keeps
  // an alive bit that clears in any cycle DL_Up is low, so a burst decoded
  // ahead of a DL_Up fall is not sent after it.
  localparam int unsigned CMDS = 2;

  wr_cmd_t [CMDS-1:0] cmd_q;
  logic    [CMDS-1:0] cmd_valid_q;
  logic    [CMDS-1:0] cmd_valid_d;
  logic    [CMDS-1:0] cmd_alive_q;
  logic    [CMDS-1:0] cmd_alive_d;
  logic               cmd_head_q;
  logic               cmd_tail_q;
  logic               cmd_push;

  // The entries stay in their slots and head and tail pointers step past
  // them. A shift register would put the burst end, which comes at the end
  // of the segment search, on the load enable of every entry bit.
  assign in_ready_o    = !(&cmd_valid_q);
  assign cmd_push      = in_valid_i && in_ready_o;
  assign valid_o       = |cmd_valid_q;
  assign head_o        = cmd_q[cmd_head_q];
  assign head_alive_o  = cmd_alive_q[cmd_head_q];
  assign alive_ahead_o = |(cmd_valid_q & cmd_alive_q);

  always_comb begin
    cmd_valid_d = cmd_valid_q;
    cmd_alive_d = cmd_alive_q & {CMDS{dl_up_i}};
    if (pop_i) begin
      cmd_valid_d[cmd_head_q] = 1'b0;
    end
    if (cmd_push) begin
      cmd_valid_d[cmd_tail_q] = 1'b1;
      cmd_alive_d[cmd_tail_q] = in_alive_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= '0;
      cmd_alive_q <= '0;
      cmd_head_q  <= 1'b0;
      cmd_tail_q  <= 1'b0;
    end else if (clear_i) begin
      cmd_valid_q <= '0;
      cmd_alive_q <= '0;
      cmd_head_q  <= 1'b0;
      cmd_tail_q  <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_valid_d;
      cmd_alive_q <= cmd_alive_d;
      if (pop_i) begin
        cmd_head_q <= !cmd_head_q;
      end
      if (cmd_push) begin
        cmd_tail_q <= !cmd_tail_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_push) begin
      cmd_q[cmd_tail_q] <= in_i;
    end
  end

  // ===========================================================================
  // Window sums per entry
  // ===========================================================================

  // The line offset in the I/O or ECAM window and the PCIe page are summed
  // for both entries from their registers, and the head pointer only
  // selects a sum. Behind the head select the adders made the longest
  // paths of the block. The prefix stages are kept as nets because
  // synthesis otherwise ripples the carries.
  localparam int unsigned LINE_SUM_W = 33;
  localparam int unsigned LINE_SCAN  = $clog2(LINE_SUM_W);
  localparam int unsigned PAGE_SCAN  = $clog2(PAGE_W);

  logic [CMDS-1:0][      31:0] entry_line;
  logic [CMDS-1:0][PAGE_W-1:0] entry_page;
  logic [CMDS-1:0]             entry_sum_unused;

  for (genvar entry = 0; entry < CMDS; entry++) begin : g_entry_sum
    logic      [      31:0]                     base;
    logic      [LINE_SUM_W-1:0]                 line_a;
    logic      [LINE_SUM_W-1:0]                 line_b;
    (* keep *) logic [LINE_SCAN:0][LINE_SUM_W-1:0] line_gen;
    (* keep *) logic [LINE_SCAN:0][LINE_SUM_W-1:0] line_prop;
    (* keep *) logic [PAGE_SCAN:0][PAGE_W-1:0]     page_gen;
    (* keep *) logic [PAGE_SCAN:0][PAGE_W-1:0]     page_prop;

    // Offset as line address plus the inverted base plus one
    assign base = (cmd_q[entry].win == WIN_IO) ? cfg_i.io_base[31:0]
                                                : {4'h0, cfg_i.ecam_base[27:0]};
    assign line_a = {cmd_q[entry].addr[31:LINE_W], LINE_W'(0), 1'b1};
    assign line_b = {~base, 1'b1};

    assign line_gen[0]  = line_a & line_b;
    assign line_prop[0] = line_a ^ line_b;
    assign page_gen[0]  = cmd_q[entry].addr[AXI_ADDR_W-1:12] & cfg_i.mem_offset[AXI_ADDR_W-1:12];
    assign page_prop[0] = cmd_q[entry].addr[AXI_ADDR_W-1:12] ^ cfg_i.mem_offset[AXI_ADDR_W-1:12];

    for (genvar level = 0; level < LINE_SCAN; level++) begin : g_line_scan
      assign line_gen[level+1] = line_gen[level]
          | (line_prop[level] & (line_gen[level] << (1 << level)));
      assign line_prop[level+1] = line_prop[level]
          & {line_prop[level][LINE_SUM_W-1-(1<<level):0], {(1 << level){1'b1}}};
    end

    for (genvar level = 0; level < PAGE_SCAN; level++) begin : g_page_scan
      assign page_gen[level+1] = page_gen[level]
          | (page_prop[level] & (page_gen[level] << (1 << level)));
      assign page_prop[level+1] = page_prop[level]
          & {page_prop[level][PAGE_W-1-(1<<level):0], {(1 << level){1'b1}}};
    end

    assign entry_line[entry] = line_prop[0][LINE_SUM_W-1:1] ^ line_gen[LINE_SCAN][LINE_SUM_W-2:0];
    assign entry_page[entry] = page_prop[0] ^ {page_gen[PAGE_SCAN][PAGE_W-2:0], 1'b0};

    assign entry_sum_unused[entry] = ^{line_prop[0][0], line_gen[LINE_SCAN][LINE_SUM_W-1],
                                       line_prop[LINE_SCAN], page_gen[PAGE_SCAN][PAGE_W-1],
                                       page_prop[PAGE_SCAN]};
  end

  assign head_line_o = entry_line[cmd_head_q];
  assign head_page_o = entry_page[cmd_head_q];

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic unused;

  assign unused = ^{cfg_i, entry_sum_unused};

  `FRP_ASSERT(a_cmd_order, valid_o |-> cmd_valid_q[cmd_head_q])
  `FRP_ASSERT(a_cmd_tail, cmd_tail_q == (cmd_head_q ^ (cmd_valid_q != '0 && cmd_valid_q != '1)))
  `FRP_ASSERT(a_head_sums, pop_i |-> ((head_line_o == frp_ob_offset({head_o.addr[31:LINE_W],
      LINE_W'(0)}, (head_o.win == WIN_IO) ? cfg_i.io_base[31:0] : {4'h0, cfg_i.ecam_base[27:0]}))
      && (head_page_o == frp_ob_page_add(head_o.addr[AXI_ADDR_W-1:12],
      cfg_i.mem_offset[AXI_ADDR_W-1:12]))))
  `FRP_ASSERT(a_mps_known, pop_i |-> (head_o.mps inside {MPS_128, MPS_256, MPS_512}))

endmodule
