// =============================================================================
// frp_ob_tracker_wr_req.sv : AXI write decode, split and issue
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_wr_req
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input frp_cfg_t              cfg_i,
    input logic                  clear_i,
    input logic                  contain_i,
    input logic                  dl_up_i,
    input logic     [TICK_W-1:0] tick_i,

    // AXI write address and data
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    // tags
    input  logic                   tag_avail_i,
    input  logic   [TAG_IDX_W-1:0] tag_index_i,
    input  logic   [          1:0] tag_gen_i,
    output logic                   tag_req_o,
    input  logic                   tag_grant_i,
    output alloc_t                 alloc_info_o,

    // posted and non-posted requests
    output logic          p_valid_o,
    input  logic          p_ready_i,
    output tx_req_t       p_o,
    output logic          pd_valid_o,
    input  logic          pd_ready_i,
    output payload_beat_t pd_o,
    output logic          np_valid_o,
    input  logic          np_ready_i,
    output tx_req_t       np_o,

    // B side lists
    output logic       wdone_valid_o,
    input  logic       wdone_ready_i,
    output wr_burst_t  wdone_o,
    output logic       entry_valid_o,
    input  logic       entry_ready_i,
    output entry_ref_t entry_o,

    output logic idle_o
);

  // ===========================================================================
  // AW register and decode
  // ===========================================================================

  // Classified burst, queued between the decode and the current burst
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [2:0]            size;
    logic [TICK_W-1:0]     tick;
    logic                  link;
    axi_resp_e             imm_resp;
    win_e                  win;
  } wr_cmd_t;

  logic                            nx_valid_q;
  logic    [         AXI_ID_W-1:0] nx_id_q;
  logic    [       AXI_ADDR_W-1:0] nx_addr_q;
  logic    [           SPAN_W-1:0] nx_low_q;
  logic    [AXI_ADDR_W-SPAN_W-1:0] nx_high_q;
  logic                            nx_end_ok_q;
  logic    [             SPAN_W:0] nx_low_next;
  logic    [       AXI_ADDR_W-1:0] nx_end;
  logic    [                  2:0] nx_size_q;
  logic                            nx_incr_q;
  logic    [           TICK_W-1:0] nx_tick_q;
  logic                            aw_take;
  logic                            cmd_push;
  logic                            cmd_room;
  logic                            cmd_valid;
  wr_cmd_t                         cmd_in;
  wr_cmd_t                         cmd;
  logic                            promote;
  logic                            burst_end;

  assign nx_low_next = frp_ob_burst_low(s_axi_awaddr[SPAN_W-1:0], s_axi_awlen, s_axi_awsize);

  // Ready waits for the cycle after reset releases, so that no address is
  // taken while the register behind it is still held in reset.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // The decode register refills in the cycle its burst moves to the queue.
  // Ready is built from registers only, so it does not wait on the beat
  // search of the current burst.
  assign cmd_push      = nx_valid_q && nx_end_ok_q && cmd_room;
  assign s_axi_awready = live_q && (!nx_valid_q || cmd_push);
  assign aw_take       = s_axi_awvalid && s_axi_awready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nx_valid_q <= 1'b0;
    end else if (clear_i) begin
      nx_valid_q <= 1'b0;
    end else if (aw_take) begin
      nx_valid_q <= 1'b1;
    end else if (cmd_push) begin
      nx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      nx_id_q   <= s_axi_awid;
      nx_addr_q <= s_axi_awaddr;
      nx_low_q  <= nx_low_next[SPAN_W-1:0];
      nx_size_q <= s_axi_awsize;
      nx_incr_q <= (s_axi_awburst == AXI_INCR);
      nx_tick_q <= tick_i;
    end
  end

  // Last byte of the burst. Only its low bits are summed from the AXI
  // inputs. A carry out of them means the burst crosses a 64 KiB boundary,
  // which AXI does not allow, and the decode then waits one cycle while the
  // upper bits are stepped from registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nx_end_ok_q <= 1'b1;
    end else if (clear_i) begin
      nx_end_ok_q <= 1'b1;
    end else if (aw_take) begin
      nx_end_ok_q <= !nx_low_next[SPAN_W];
    end else begin
      nx_end_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      nx_high_q <= s_axi_awaddr[AXI_ADDR_W-1:SPAN_W];
    end else if (!nx_end_ok_q) begin
      nx_high_q <= nx_high_q + 1'b1;
    end
  end

  assign nx_end = {nx_high_q, nx_low_q};

  windows_t  windows;
  win_e      win;
  logic      link_ok;
  axi_resp_e imm_resp;

  assign windows.mem_base = cfg_i.mem_base;
  assign windows.mem_limit = cfg_i.mem_limit;
  assign windows.io_base = cfg_i.io_base;
  assign windows.io_limit = cfg_i.io_limit;
  assign windows.ecam_base = cfg_i.ecam_base;
  assign windows.ecam_end = cfg_i.ecam_base + {{(AXI_ADDR_W - 28) {1'b0}}, cfg_i.ecam_buses, 20'h0};
  assign win = frp_ob_window(windows, nx_addr_q);
  assign link_ok = dl_up_i && !contain_i && nx_incr_q && (win != WIN_NONE) && (win == frp_ob_window(
      windows, nx_end
  ));
  assign imm_resp = (!dl_up_i || contain_i || !nx_incr_q) ? AXI_SLVERR : AXI_DECERR;

  // Burst queue
  assign cmd_in.id = nx_id_q;
  assign cmd_in.addr = nx_addr_q;
  assign cmd_in.size = nx_size_q;
  assign cmd_in.tick = nx_tick_q;
  assign cmd_in.link = link_ok;
  assign cmd_in.imm_resp = imm_resp;
  assign cmd_in.win = win;

  logic [1:0] cmd_count_unused;

  frp_fifo #(
      .WIDTH($bits(wr_cmd_t)),
      .DEPTH(2)
  ) u_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (nx_valid_q && nx_end_ok_q),
      .in_ready_o (cmd_room),
      .in_data_i  (cmd_in),
      .out_valid_o(cmd_valid),
      .out_ready_i(promote),
      .out_data_o (cmd),
      .count_o    (cmd_count_unused)
  );

  // ===========================================================================
  // Current burst
  // ===========================================================================

  logic                     aw_valid_q;
  logic      [AXI_ID_W-1:0] aw_id_q;
  logic      [         2:0] aw_size_q;
  logic      [  TICK_W-1:0] aw_tick_q;
  logic                     link_q;
  axi_resp_e                imm_resp_q;
  win_e                     win_q;

  // A queued burst moves up when the current one ends, or at once
  assign promote = cmd_valid && (!aw_valid_q || burst_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      link_q     <= 1'b0;
      imm_resp_q <= AXI_OKAY;
      win_q      <= WIN_NONE;
    end else if (clear_i) begin
      aw_valid_q <= 1'b0;
      link_q     <= 1'b0;
      imm_resp_q <= AXI_OKAY;
      win_q      <= WIN_NONE;
    end else if (promote) begin
      aw_valid_q <= 1'b1;
      link_q     <= cmd.link;
      imm_resp_q <= cmd.imm_resp;
      win_q      <= cmd.win;
    end else if (burst_end) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (promote) begin
      aw_id_q   <= cmd.id;
      aw_size_q <= cmd.size;
      aw_tick_q <= cmd.tick;
    end
  end

  // ===========================================================================
  // W register
  // ===========================================================================

  logic                  w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic                  w_last_q;
  logic                  beat_end;
  logic [AXI_ADDR_W-1:0] beat_addr_q;

  assign s_axi_wready = aw_valid_q && (!w_valid_q || beat_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (clear_i) begin
      w_valid_q <= 1'b0;
    end else if (s_axi_wvalid && s_axi_wready) begin
      w_valid_q <= 1'b1;
    end else if (beat_end) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axi_wvalid && s_axi_wready) begin
      w_data_q <= s_axi_wdata;
      w_strb_q <= s_axi_wstrb;
      w_last_q <= s_axi_wlast;
    end
  end

  // ===========================================================================
  // Beat window and DW classes
  // ===========================================================================

  logic [AXI_ADDR_W-1:0] size_mask;
  logic [    LANE_W-1:0] lo;
  logic [    LANE_W-1:0] hi;
  logic [  BEAT_DWS-1:0] nz;
  logic [  BEAT_DWS-1:0] full;
  logic [  BEAT_DWS-1:0] upper_ok;
  logic [  BEAT_DWS-1:0] lower_ok;
  logic [      LANE_W:0] pos_q;
  logic                  narrow;
  logic                  mps_after_hi;

  assign size_mask = (AXI_ADDR_W'(1) << aw_size_q) - 1'b1;
  assign narrow = (aw_size_q < 3'd2);
  assign lo = beat_addr_q[LINE_W-1:2];
  // Last DW of the beat window, the address with its size mask set. For
  // beats narrower than a DW this is the DW of the address itself.
  assign hi = LANE_W'((beat_addr_q[LINE_W-1:0] | size_mask[LINE_W-1:0]) >> 2);
  // A 512-byte boundary follows the window only at the end of a line
  assign mps_after_hi = (hi == LANE_W'(BEAT_DWS - 1)) && (beat_addr_q[8:7] == 2'b11);

  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      nz[dw]   = (w_strb_q[dw*4+:4] != 4'h0) && (dw >= 32'(lo)) && (dw <= 32'(hi))
              && (dw >= 32'(pos_q));
      full[dw] = (w_strb_q[dw*4+:4] == 4'hF);
      // Enables that may open or close a TLP of more than one DW
      upper_ok[dw] = w_strb_q[dw*4+:4] inside {4'hF, 4'hE, 4'hC, 4'h8};
      lower_ok[dw] = w_strb_q[dw*4+:4] inside {4'hF, 4'h7, 4'h3, 4'h1};
    end
  end

  // ===========================================================================
  // Segment search
  // ===========================================================================

  logic                open_q;
  logic [  LANE_W-1:0] seg_start;
  logic                seg_found;
  logic [BEAT_DWS-1:0] stop;
  logic [  LANE_W-1:0] seg_stop;
  logic                np_mode;
  logic                close;
  logic                zero_close;

  assign np_mode = (win_q != WIN_MEM);

  // First enabled DW at or after the position
  always_comb begin
    seg_found = 1'b0;
    seg_start = '0;
    for (int dw = BEAT_DWS - 1; dw >= 0; dw--) begin
      if (nz[dw]) begin
        seg_found = 1'b1;
        seg_start = LANE_W'(dw);
      end
    end
    if (open_q) begin
      seg_found = nz[lo] && lower_ok[lo];
      seg_start = lo;
    end
  end

  // A TLP stops after a DW at the window end, before an empty DW or one
  // that cannot be its last, after a partial DW that is not its first, and
  // after a first DW whose enables do not reach its top byte
  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      stop[dw] = (dw >= 32'(hi)) || np_mode || narrow
              || ((dw < BEAT_DWS - 1) && (!nz[(dw+1)%BEAT_DWS] || !lower_ok[(dw+1)%BEAT_DWS]))
              || (!full[dw] && ((dw != 32'(seg_start)) || open_q))
              || ((dw == 32'(seg_start)) && !open_q && !upper_ok[dw]);
    end
    seg_stop = hi;
    for (int dw = BEAT_DWS - 1; dw >= 0; dw--) begin
      if (stop[dw] && (dw >= 32'(seg_start))) begin
        seg_stop = LANE_W'(dw);
      end
    end
  end

  // The TLP stays open across the beat only if it runs to a full last DW
  // of a window that another beat continues
  assign close      = !((seg_stop == hi) && full[seg_stop] && !w_last_q && !mps_after_hi
                        && !np_mode && !narrow);
  assign zero_close = open_q && !(nz[lo] && lower_ok[lo]);

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic [     LANE_W:0] seg_count;
  logic                 hdr_ready;
  logic                 seg_ready;
  logic                 np_ready;
  logic                 go_p;
  logic                 go_np;
  logic                 go_zero;
  logic                 go_skip;
  logic                 beat_done_p;
  logic [  DWCNT_W-1:0] tlp_dw_q;
  logic [          3:0] tlp_first_be_q;
  logic [         11:0] tlp_addr_q;
  logic [  DWCNT_W-1:0] tlp_dw;
  logic [          3:0] tlp_first_be;
  logic [          3:0] tlp_last_be;
  logic [         11:0] tlp_addr;
  logic [         31:0] seg_addr;
  logic                 pend_valid_q;
  logic [TAG_IDX_W-1:0] pend_index_q;
  logic [ POSTED_W-1:0] posted_q;
  logic                 wdone_push;
  logic                 active;

  // The last beat waits for room for its burst record and last entry
  assign active = aw_valid_q && w_valid_q && (!w_last_q || (wdone_ready_i && entry_ready_i));
  assign seg_count = (LANE_W + 1)'(seg_stop) - (LANE_W + 1)'(seg_start) + 1'b1;
  assign seg_addr = {beat_addr_q[31:LINE_W], seg_start, 2'b00};

  // Posted memory write pieces
  assign go_zero = active && link_q && !contain_i && !np_mode && zero_close && hdr_ready && seg_ready;
  assign go_p    = active && link_q && !contain_i && !np_mode && !zero_close && seg_found && hdr_ready
                && seg_ready;
  // Non-posted DW writes, one per enabled DW
  assign tag_req_o = active && link_q && !contain_i && np_mode && seg_found && np_ready && tag_avail_i
                  && (entry_ready_i || !pend_valid_q);
  assign go_np = tag_req_o && tag_grant_i;
  // Beats of error bursts and beats with nothing left
  assign go_skip = active && (!link_q || contain_i || (!seg_found && !zero_close));

  assign beat_done_p = go_p && ((seg_stop == hi) || !(|(nz & ~((BEAT_DWS'(2) << seg_stop) - 1'b1))));
  assign beat_end = go_skip || beat_done_p;
  assign burst_end = beat_end && w_last_q;
  assign wdone_push = burst_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q        <= '0;
      open_q       <= 1'b0;
      beat_addr_q  <= '0;
      pend_valid_q <= 1'b0;
      posted_q     <= '0;
    end else if (clear_i) begin
      pos_q        <= '0;
      open_q       <= 1'b0;
      beat_addr_q  <= '0;
      pend_valid_q <= 1'b0;
      posted_q     <= '0;
    end else begin
      if (promote) begin
        beat_addr_q <= cmd.addr;
        pos_q       <= '0;
      end else if (beat_end) begin
        beat_addr_q <= frp_ob_increment(beat_addr_q | size_mask);
        pos_q       <= '0;
      end else if (go_p) begin
        pos_q <= (LANE_W + 1)'(seg_stop) + 1'b1;
      end else if (go_np) begin
        pos_q <= (LANE_W + 1)'(seg_start) + 1'b1;
      end

      // A promoted burst starts with no open TLP and no posted count, even
      // when the burst before it closes its last TLP in the same cycle.
      if (promote) begin
        open_q <= 1'b0;
      end else if (go_p) begin
        open_q <= !close;
      end else if (go_zero) begin
        open_q <= 1'b0;
      end

      if (promote) begin
        posted_q <= '0;
      end else if ((go_p && close) || go_zero) begin
        posted_q <= posted_q + 1'b1;
      end

      if (go_np) begin
        pend_valid_q <= 1'b1;
      end else if (burst_end) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  // Open TLP
  assign tlp_addr     = open_q ? tlp_addr_q : seg_addr[11:0];
  assign tlp_first_be = open_q ? tlp_first_be_q : w_strb_q[seg_start*4+:4];
  assign tlp_dw       = (open_q ? tlp_dw_q : '0) + (zero_close ? '0 : DWCNT_W'(seg_count));
  assign tlp_last_be  = zero_close ? 4'hF : w_strb_q[seg_stop*4+:4];

  // PCIe page of the segment. A beat never crosses a 4 KiB page, so the
  // offset add starts from the beat address and is kept for an open TLP
  // rather than redone behind the open select.
  logic [AXI_ADDR_W-13:0] seg_page;
  logic [AXI_ADDR_W-13:0] tlp_page_q;
  logic [AXI_ADDR_W-13:0] tlp_page;

  assign seg_page = frp_ob_page_add(
      beat_addr_q[AXI_ADDR_W-1:12], cfg_i.mem_offset[AXI_ADDR_W-1:12]
  );
  assign tlp_page = open_q ? tlp_page_q : seg_page;

  always_ff @(posedge clk_i) begin
    if (go_p && !open_q) begin
      tlp_addr_q     <= seg_addr[11:0];
      tlp_page_q     <= seg_page;
      tlp_first_be_q <= w_strb_q[seg_start*4+:4];
    end
    if (go_p) begin
      tlp_dw_q <= tlp_dw;
    end
    if (go_np) begin
      pend_index_q <= tag_index_i;
    end
  end

  // ===========================================================================
  // Headers
  // ===========================================================================

  logic         [AXI_ADDR_W-1:0] pcie_addr;
  logic                          addr64;
  tlp_hdr_t                      p_hdr;
  tlp_hdr_t                      np_hdr;
  logic         [          31:0] io_addr;
  logic         [          27:0] ecam_off;
  hdr_cfg_dw2_t                  cfg_dw2;
  logic         [           1:0] gen;

  assign pcie_addr = {tlp_page, tlp_addr};
  assign addr64 = (pcie_addr[AXI_ADDR_W-1:32] != '0);

  always_comb begin
    p_hdr = '0;
    p_hdr[0] = frp_ob_dw0(addr64 ? FMT_4DW_DATA : FMT_3DW_DATA, TYPE_MEM, 2'b00, tlp_dw[LEN_W-1:0]);
    p_hdr[1] = frp_ob_dw1(cfg_i.root_id, 8'h00, (tlp_dw == DWCNT_W'(1)) ? 4'h0 : tlp_last_be,
                          tlp_first_be);
    if (addr64) begin
      p_hdr[2] = frp_bswap(pcie_addr[63:32]);
      p_hdr[3] = frp_bswap({pcie_addr[31:2], 2'b00});
    end else begin
      p_hdr[2] = frp_bswap({pcie_addr[31:2], 2'b00});
    end
  end

  assign io_addr  = seg_addr - cfg_i.io_base[31:0];
  assign ecam_off = seg_addr[27:0] - cfg_i.ecam_base[27:0];
  assign gen      = cfg_i.tag10_en ? tag_gen_i : 2'b00;

  always_comb begin
    cfg_dw2         = '0;
    cfg_dw2.bus     = ecam_off[27:20];
    cfg_dw2.dev     = ecam_off[19:15];
    cfg_dw2.func    = ecam_off[14:12];
    cfg_dw2.ext_reg = ecam_off[11:8];
    cfg_dw2.reg_num = ecam_off[7:2];
  end

  always_comb begin
    np_hdr    = '0;
    np_hdr[1] = frp_ob_dw1(cfg_i.root_id, tag_index_i, 4'h0, w_strb_q[seg_start*4+:4]);
    if (win_q == WIN_IO) begin
      np_hdr[0] = frp_ob_dw0(FMT_3DW_DATA, TYPE_IO, gen, LEN_W'(1));
      np_hdr[2] = frp_bswap({io_addr[31:2], 2'b00});
    end else begin
      np_hdr[0] = frp_ob_dw0(
        FMT_3DW_DATA,
        (ecam_off[27:20] == cfg_i.secondary_bus) ? TYPE_CFG0 : TYPE_CFG1,
        gen,
        LEN_W'(1)
      );
      np_hdr[2] = frp_bswap(cfg_dw2);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic     [2:0] p_count_unused;
  logic     [1:0] np_count_unused;
  logic           addr_unused;
  tx_req_t        p_in;
  tx_req_t        np_in;
  segment_t       seg;

  assign p_in.hdr      = p_hdr;
  assign p_in.np_data  = '0;
  assign p_in.index    = '0;
  assign np_in.hdr     = np_hdr;
  assign np_in.np_data = w_data_q[seg_start*DW_W+:DW_W];
  assign np_in.index   = tag_index_i;

  frp_fifo #(
      .WIDTH($bits(tx_req_t)),
      .DEPTH(4)
  ) u_p_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i ((go_p && close) || go_zero),
      .in_ready_o (hdr_ready),
      .in_data_i  (p_in),
      .out_valid_o(p_valid_o),
      .out_ready_i(p_ready_i),
      .out_data_o (p_o),
      .count_o    (p_count_unused)
  );

  assign seg.data  = w_data_q;
  assign seg.lane  = seg_start;
  assign seg.count = zero_close ? '0 : seg_count;
  assign seg.last  = zero_close || close;

  frp_ob_tracker_realign u_realign (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .seg_valid_i(go_p || go_zero),
      .seg_ready_o(seg_ready),
      .seg_i      (seg),
      .pd_valid_o (pd_valid_o),
      .pd_ready_i (pd_ready_i),
      .pd_o       (pd_o)
  );

  frp_fifo #(
      .WIDTH($bits(tx_req_t)),
      .DEPTH(2)
  ) u_np_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (go_np),
      .in_ready_o (np_ready),
      .in_data_i  (np_in),
      .out_valid_o(np_valid_o),
      .out_ready_i(np_ready_i),
      .out_data_o (np_o),
      .count_o    (np_count_unused)
  );

  // Entry list: each entry is pushed when the next one is issued, so the
  // last one of the burst can be marked
  assign entry_valid_o           = pend_valid_q && (go_np || burst_end);
  assign entry_o.index           = pend_index_q;
  assign entry_o.last            = !go_np;
  assign entry_o.cut             = 1'b0;

  // Entry fields
  assign alloc_info_o.kind       = KIND_DW_WR;
  assign alloc_info_o.is_cfg     = (win_q == WIN_CFG);
  assign alloc_info_o.bytes      = BYTES_W'(4);
  assign alloc_info_o.lower_addr = '0;
  assign alloc_info_o.resv       = '0;
  assign alloc_info_o.tick       = aw_tick_q;
  assign alloc_info_o.dw_count   = DWCNT_W'(1);

  // Burst record for B
  logic [POSTED_W-1:0] posted_total;

  assign posted_total = posted_q + POSTED_W'((go_p && close) || go_zero);
  assign wdone_valid_o = wdone_push;
  assign wdone_o.id = aw_id_q;
  assign wdone_o.resp = contain_i ? AXI_SLVERR : (link_q ? AXI_OKAY : imm_resp_q);
  assign wdone_o.posted = posted_total;
  assign wdone_o.kind   = (!link_q || contain_i) ? WDONE_IMM :
                          (np_mode && (pend_valid_q || go_np)) ? WDONE_NP :
                          (!np_mode && (posted_total != '0)) ? WDONE_POSTED : WDONE_IMM;

  assign addr_unused = ^{pcie_addr[1:0], io_addr[1:0], ecam_off[1:0], cfg_i};

  assign idle_o = !nx_valid_q && !cmd_valid && !aw_valid_q && !w_valid_q && !p_valid_o && !pd_valid_o && !np_valid_o;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_aw_hs, s_axi_awvalid, s_axi_awready, {
                        s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst})
  `FRP_ASSERT_HANDSHAKE(a_w_hs, s_axi_wvalid, s_axi_wready, {s_axi_wdata, s_axi_wstrb, s_axi_wlast})
  `FRP_ASSERT_HANDSHAKE(a_p_hs, p_valid_o, p_ready_i, p_o)
  `FRP_ASSERT_HANDSHAKE(a_np_hs, np_valid_o, np_ready_i, np_o)
  `FRP_ASSERT(a_entry_fits, entry_valid_o |-> entry_ready_i)
  `FRP_ASSERT(a_nx_no_overwrite, aw_take |-> (!nx_valid_q || cmd_push))
  `FRP_ASSERT(a_promote_valid, promote |-> cmd_valid)
  `FRP_ASSERT(a_seg_order, (go_p || go_np) |-> ((LANE_W + 1)'(seg_start) >= pos_q))
  `FRP_ASSERT(a_tlp_mps, ((go_p && close) || go_zero) |-> (tlp_dw <= DWCNT_W'(MPS_DWS)))

endmodule
