// =============================================================================
// frp_ob_tracker_wr_hdr.sv : write headers and request queues
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_wr_hdr
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input frp_cfg_t             cfg_i,
    input logic                 clear_i,
    input logic                 contain_i,
    input logic                 dl_up_i,
    input logic [TAG_IDX_W-1:0] tag_index_i,
    input logic [          1:0] tag_gen_i,

    // burst and beat
    input win_e              win_i,
    input tc_t               tc_i,
    input vc_e               vc_i,
    input logic              start_i,
    input logic [      31:0] line_start_i,
    input logic              beat_end_i,
    input logic              line_cross_i,
    input logic [AXI_DATA_W-1:0] data_i,

    // posted TLP
    input logic [ PAGE_W-1:0] tlp_page_i,
    input logic [       11:0] tlp_addr_i,
    input logic [DWCNT_W-1:0] tlp_dw_i,
    input logic [        3:0] tlp_first_be_i,
    input logic [        3:0] tlp_last_be_i,

    // non-posted DW
    input logic [  LANE_W-1:0] seg_start_i,
    input logic [BEAT_DWS-1:0] start_oh_i,
    input logic [         3:0] seg_first_be_i,

    // queues
    input  logic          p_push_i,
    output logic          p_room_o,
    output logic          p_valid_o,
    input  logic          p_ready_i,
    output tx_req_t       p_o,
    output logic          p_left_o,
    output logic          p_held_o,
    output logic    [2:0] p_queued_o,
    input  logic          np_push_i,
    output logic          np_room_o,
    output logic          np_valid_o,
    input  logic          np_ready_i,
    output tx_req_t       np_o,
    output logic          np_held_o
);

  // ===========================================================================
  // Posted header
  // ===========================================================================

  logic     [AXI_ADDR_W-1:0] pcie_addr;
  logic                      addr64;
  tlp_hdr_t                  p_hdr;

  assign pcie_addr = {tlp_page_i, tlp_addr_i};
  assign addr64 = (pcie_addr[AXI_ADDR_W-1:32] != '0);

  always_comb begin
    p_hdr = '0;
    p_hdr[0] = frp_ob_dw0(addr64 ? FMT_4DW_DATA : FMT_3DW_DATA, TYPE_MEM, 2'b00,
                          tlp_dw_i[LEN_W-1:0], tc_i);
    p_hdr[1] = frp_ob_dw1(cfg_i.root_id, 8'h00, (tlp_dw_i == DWCNT_W'(1)) ? 4'h0 : tlp_last_be_i,
                          tlp_first_be_i);
    if (addr64) begin
      p_hdr[2] = frp_bswap(pcie_addr[63:32]);
      p_hdr[3] = frp_bswap({pcie_addr[31:2], 2'b00});
    end else begin
      p_hdr[2] = frp_bswap({pcie_addr[31:2], 2'b00});
    end
  end

  // ===========================================================================
  // Non-posted header
  // ===========================================================================

  logic         [          31:0] line_off_q;
  logic         [AXI_ADDR_W-1:0] line_step;
  logic         [      LINE_W:0] low_sum;
  logic         [          31:0] np_off;
  logic                          type0;
  hdr_cfg_dw2_t                  cfg_dw2;
  logic         [           1:0] gen;
  tlp_hdr_t                      np_hdr;

  // Offset of the DW in the I/O or ECAM window. The offset of the beat's
  // line is kept in a register, set when the burst moves up and stepped
  // when a beat crosses a line, so only the DW index is added behind the
  // segment search.
  assign line_step = frp_ob_increment(AXI_ADDR_W'(line_off_q[31:LINE_W]));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      line_off_q <= line_start_i;
    end else if (beat_end_i && line_cross_i) begin
      line_off_q <= {line_step[31-LINE_W:0], line_off_q[LINE_W-1:0]};
    end
  end

  // The carry of the DW index only selects the line offset or its step, and
  // the Type 0 compare is made on both ahead of it
  logic type0_line;
  logic type0_step;

  assign low_sum    = {1'b0, line_off_q[LINE_W-1:0]} + {1'b0, seg_start_i, 2'b00};
  assign np_off     = {
    low_sum[LINE_W] ? line_step[31-LINE_W:0] : line_off_q[31:LINE_W], low_sum[LINE_W-1:0]
  };
  assign gen        = cfg_i.tag10_en ? tag_gen_i : 2'b00;
  assign type0_line = (line_off_q[27:20] == cfg_i.secondary_bus);
  assign type0_step = (line_step[27-LINE_W:20-LINE_W] == cfg_i.secondary_bus);
  assign type0      = low_sum[LINE_W] ? type0_step : type0_line;

  always_comb begin
    cfg_dw2         = '0;
    cfg_dw2.bus     = np_off[27:20];
    cfg_dw2.dev     = np_off[19:15];
    cfg_dw2.func    = np_off[14:12];
    cfg_dw2.ext_reg = np_off[11:8];
    cfg_dw2.reg_num = np_off[7:2];
  end

  always_comb begin
    np_hdr    = '0;
    np_hdr[1] = frp_ob_dw1(cfg_i.root_id, tag_index_i, 4'h0, seg_first_be_i);
    if (win_i == WIN_IO) begin
      np_hdr[0] = frp_ob_dw0(FMT_3DW_DATA, TYPE_IO, gen, LEN_W'(1));
      np_hdr[2] = frp_bswap({np_off[31:2], 2'b00});
    end else begin
      np_hdr[0] = frp_ob_dw0(FMT_3DW_DATA, type0 ? TYPE_CFG0 : TYPE_CFG1, gen, LEN_W'(1));
      np_hdr[2] = frp_bswap(cfg_dw2);
    end
  end

  // ===========================================================================
  // Request queues
  // ===========================================================================

  // Nothing is offered to the transmit queue while DL_Up is low. Posted
  // TLPs still held here are dropped with the link, and non-posted
  // requests are held until containment drops them.
  logic     [     1:0] np_count_unused;
  logic                p_out_valid;
  logic                np_out_valid;
  tx_req_t             p_in;
  tx_req_t             np_in;
  logic     [DW_W-1:0] np_data;

  always_comb begin
    np_data = '0;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      np_data = np_data | (start_oh_i[dw] ? data_i[dw*DW_W+:DW_W] : '0);
    end
  end

  assign p_in.hdr      = p_hdr;
  assign p_in.vc       = vc_i;
  assign p_in.np_data  = '0;
  assign p_in.index    = '0;
  assign np_in.hdr     = np_hdr;
  assign np_in.vc      = vc_i;
  assign np_in.np_data = np_data;
  assign np_in.index   = tag_index_i;

  frp_fifo #(
      .WIDTH($bits(tx_req_t)),
      .DEPTH(4)
  ) u_p_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (p_push_i),
      .in_ready_o (p_room_o),
      .in_data_i  (p_in),
      .out_valid_o(p_out_valid),
      .out_ready_i(p_ready_i || !dl_up_i),
      .out_data_o (p_o),
      .count_o    (p_queued_o)
  );

  assign p_valid_o = p_out_valid && dl_up_i;
  assign p_left_o  = p_out_valid && (p_ready_i || !dl_up_i);
  assign p_held_o  = p_out_valid;

  frp_fifo #(
      .WIDTH($bits(tx_req_t)),
      .DEPTH(2)
  ) u_np_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (np_push_i),
      .in_ready_o (np_room_o),
      .in_data_i  (np_in),
      .out_valid_o(np_out_valid),
      .out_ready_i(np_ready_i && (dl_up_i || contain_i)),
      .out_data_o (np_o),
      .count_o    (np_count_unused)
  );

  assign np_valid_o = np_out_valid && dl_up_i;
  assign np_held_o  = np_out_valid;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic unused;

  assign unused = ^{pcie_addr[1:0], np_off[1:0], cfg_i, line_step[AXI_ADDR_W-1:32-LINE_W]};

  `FRP_ASSERT(a_p_hold, (p_valid_o && !p_ready_i) |=> (!dl_up_i || (p_valid_o && $stable(p_o))))
  `FRP_ASSERT(a_np_hold, (np_valid_o && !np_ready_i) |=> !dl_up_i || (np_valid_o && $stable(np_o)))
  `FRP_ASSERT(a_np_off, np_push_i |-> ((np_off == (line_off_q + 32'({seg_start_i, 2'b00})))
                                    && (type0 == (np_off[27:20] == cfg_i.secondary_bus))))

  `FRP_COVER(cov_write_mem_3dw, p_push_i && !addr64)
  `FRP_COVER(cov_write_mem_4dw, p_push_i && addr64)
  `FRP_COVER(cov_write_io, np_push_i && (win_i == WIN_IO))
  `FRP_COVER(cov_write_cfg0, np_push_i && (win_i == WIN_CFG) && type0)
  `FRP_COVER(cov_write_cfg1, np_push_i && (win_i == WIN_CFG) && !type0)

endmodule
