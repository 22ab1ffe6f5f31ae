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
    input logic                  hold_i,
    input mps_e     [   VCS-1:0] mps_i,
    input logic     [TICK_W-1:0] tick_i,
    input vc_state_e             vc1_state_i,

    // AXI write address and data
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  tc_t                   s_axi_awuser,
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
    output logic          p_left_o,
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

    output discard_t discard_o,
    output logic     vc_err_o,
    output logic     vc1_take_o,
    output logic     vc1_held_o,
    output logic     idle_o
);

  // ===========================================================================
  // AW register and decode
  // ===========================================================================

  logic                       dec_valid;
  logic                       dec_busy;
  logic                       dec_vc1;
  logic      [  AXI_ID_W-1:0] dec_id;
  logic      [AXI_ADDR_W-1:0] dec_addr;
  logic      [AXI_ADDR_W-1:0] dec_end_unused;
  logic      [           7:0] dec_len_unused;
  logic      [           2:0] dec_size;
  logic      [    TICK_W-1:0] dec_tick;
  win_e                       dec_win;
  tc_t                        dec_tc;
  vc_e                        dec_vc;
  logic                       dec_vc_err;
  logic                       dec_link;
  axi_resp_e                  dec_resp;
  logic                       dec_alive;
  logic                       cmd_push;

  frp_ob_tracker_decode u_decode (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_i    (cfg_i),
      .clear_i  (clear_i),
      .contain_i(contain_i),
      .dl_up_i  (dl_up_i),
      .hold_i   (hold_i),
      .tick_i     (tick_i),
      .vc1_state_i(vc1_state_i),
      .a_id_i     (s_axi_awid),
      .a_addr_i (s_axi_awaddr),
      .a_user_i (s_axi_awuser),
      .a_len_i  (s_axi_awlen),
      .a_size_i (s_axi_awsize),
      .a_burst_i(s_axi_awburst),
      .a_valid_i(s_axi_awvalid),
      .a_ready_o(s_axi_awready),
      .a_admit_i(1'b1),
      .a_win_o  (),
      .valid_o  (dec_valid),
      .done_i   (cmd_push),
      .id_o     (dec_id),
      .addr_o   (dec_addr),
      .end_o    (dec_end_unused),
      .len_o    (dec_len_unused),
      .size_o   (dec_size),
      .tick_o   (dec_tick),
      .win_o    (dec_win),
      .tc_o     (dec_tc),
      .vc_o     (dec_vc),
      .vc_err_o (dec_vc_err),
      .link_o   (dec_link),
      .resp_o   (dec_resp),
      .alive_o  (dec_alive),
      .busy_o   (dec_busy),
      .vc1_o    (dec_vc1)
  );

  // ===========================================================================
  // Burst queue
  // ===========================================================================

  wr_cmd_t              cmd_in;
  wr_cmd_t              cmd;
  logic                 cmd_in_ready;
  logic                 cmd_ready;
  logic                 cmd_alive;
  logic                 cmd_alive_ahead;
  logic    [      31:0] line_start;
  logic    [PAGE_W-1:0] page_start;
  logic                 promote;
  logic                 aw_valid_q;
  logic                 burst_end;

  assign cmd_in.id       = dec_id;
  assign cmd_in.addr     = dec_addr;
  assign cmd_in.size     = dec_size;
  assign cmd_in.tick     = dec_tick;
  assign cmd_in.link     = dec_link;
  assign cmd_in.imm_resp = dec_resp;
  assign cmd_in.win      = dec_win;
  assign cmd_in.tc       = dec_tc;
  assign cmd_in.vc       = dec_vc;
  assign cmd_in.mps      = mps_i[dec_vc];

  assign cmd_push        = dec_valid && cmd_in_ready;

  // A queued burst moves up when the current one ends, or at once
  assign promote         = cmd_ready && (!aw_valid_q || burst_end);

  frp_ob_tracker_wr_cmd u_cmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .clear_i      (clear_i),
      .dl_up_i      (dl_up_i),
      .in_valid_i   (dec_valid),
      .in_ready_o   (cmd_in_ready),
      .in_i         (cmd_in),
      .in_alive_i   (dec_alive),
      .valid_o      (cmd_ready),
      .pop_i        (promote),
      .head_o       (cmd),
      .head_alive_o (cmd_alive),
      .head_line_o  (line_start),
      .head_page_o  (page_start),
      .alive_ahead_o(cmd_alive_ahead)
  );

  // ===========================================================================
  // Current burst
  // ===========================================================================

  logic                     alive_q;
  logic                     link_q;
  logic                     np_mode_q;
  logic                     narrow_q;
  logic      [AXI_ID_W-1:0] aw_id_q;
  logic      [         2:0] aw_size_q;
  logic      [  TICK_W-1:0] aw_tick_q;
  axi_resp_e                imm_resp_q;
  win_e                     win_q;
  tc_t                      tc_q;
  vc_e                      vc_q;
  mps_e                     mps_q;
  logic                     live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      alive_q    <= 1'b0;
      link_q     <= 1'b0;
      imm_resp_q <= AXI_OKAY;
      win_q      <= WIN_NONE;
      np_mode_q  <= 1'b0;
      narrow_q   <= 1'b0;
    end else if (clear_i) begin
      aw_valid_q <= 1'b0;
      alive_q    <= 1'b0;
      link_q     <= 1'b0;
      imm_resp_q <= AXI_OKAY;
      win_q      <= WIN_NONE;
      np_mode_q  <= 1'b0;
      narrow_q   <= 1'b0;
    end else if (promote) begin
      aw_valid_q <= 1'b1;
      alive_q    <= cmd_alive && dl_up_i;
      link_q     <= cmd.link;
      imm_resp_q <= cmd.imm_resp;
      win_q      <= cmd.win;
      np_mode_q  <= (cmd.win != WIN_MEM);
      narrow_q   <= (cmd.size < 3'd2);
    end else begin
      if (burst_end) begin
        aw_valid_q <= 1'b0;
      end
      alive_q <= alive_q && dl_up_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (promote) begin
      aw_id_q   <= cmd.id;
      aw_size_q <= cmd.size;
      aw_tick_q <= cmd.tick;
      tc_q      <= cmd.tc;
      vc_q      <= cmd.vc;
      mps_q     <= cmd.mps;
    end
  end

  // TLPs are cut only while the burst and the link are alive
  assign live = link_q && alive_q && dl_up_i && !contain_i;

  // ===========================================================================
  // W register
  // ===========================================================================

  logic                  w_valid_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic [  BEAT_DWS-1:0] w_any_q;
  logic [  BEAT_DWS-1:0] w_full_q;
  logic [  BEAT_DWS-1:0] w_upper_q;
  logic [  BEAT_DWS-1:0] w_lower_q;
  logic                  w_last_q;
  logic                  w_ok_q;
  logic                  w_take;
  logic                  beat_end;

  // A beat is taken only for the current burst or for the one that moves up
  // in the same cycle, so its outcome is known when it is taken
  assign s_axi_wready = aw_valid_q && (!w_valid_q || (beat_end && (!w_last_q || cmd_ready)));
  assign w_take = s_axi_wvalid && s_axi_wready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (clear_i) begin
      w_valid_q <= 1'b0;
    end else if (w_take) begin
      w_valid_q <= 1'b1;
    end else if (beat_end) begin
      w_valid_q <= 1'b0;
    end
  end

  // Strobe classes per DW, and whether the burst was alive with DL_Up high
  // when the beat was taken. The last beat's flag gives the B response.
  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_data_q <= s_axi_wdata;
      w_strb_q <= s_axi_wstrb;
      w_last_q <= s_axi_wlast;
      w_ok_q   <= (burst_end ? cmd_alive : alive_q) && dl_up_i;
      for (int dw = 0; dw < BEAT_DWS; dw++) begin
        w_any_q[dw]   <= (s_axi_wstrb[dw*4+:4] != 4'h0);
        w_full_q[dw]  <= (s_axi_wstrb[dw*4+:4] == 4'hF);
        // Enables that may open or close a TLP of more than one DW
        w_upper_q[dw] <= s_axi_wstrb[dw*4+:4] inside {4'hF, 4'hE, 4'hC, 4'h8};
        w_lower_q[dw] <= s_axi_wstrb[dw*4+:4] inside {4'hF, 4'h7, 4'h3, 4'h1};
      end
    end
  end

  // ===========================================================================
  // Beat window
  // ===========================================================================

  // DWs of the beat window, the DWs at or after its last DW and its first
  // DW, kept in registers for the beat the current burst is at. They are
  // formed for the promoted burst and for the next beat ahead of the
  // selects, so the segment search starts from flops.
  function automatic beat_win_t beat_window(input logic [8:0] addr, input logic [2:0] size,
                                            input mps_e mps);
    logic      [LANE_W-1:0] lo;
    logic      [LANE_W-1:0] hi;
    beat_win_t              win;
    // For beats narrower than a DW the last DW is the DW of the address
    lo = addr[LINE_W-1:2];
    hi = LANE_W'((addr[LINE_W-1:0] | LINE_W'((8'd1 << size) - 8'd1)) >> 2);
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      win.lanes[dw] = (dw >= 32'(lo)) && (dw <= 32'(hi));
      win.at_hi[dw] = (dw >= 32'(hi));
      win.lo[dw]    = (dw == 32'(lo));
    end
    win.lo_index = lo;
    // A payload limit boundary follows the window only at the end of a line
    unique case (mps)
      MPS_128: win.mps_after = (hi == LANE_W'(BEAT_DWS - 1));
      MPS_256: win.mps_after = (hi == LANE_W'(BEAT_DWS - 1)) && addr[7];
      default: win.mps_after = (hi == LANE_W'(BEAT_DWS - 1)) && (addr[8:7] == 2'b11);
    endcase
    return win;
  endfunction

  logic      [AXI_ADDR_W-1:0] beat_addr_q;
  logic      [AXI_ADDR_W-1:0] beat_next;
  logic      [AXI_ADDR_W-1:0] size_mask;
  beat_win_t                  bw_q;
  beat_win_t                  bw_promote;
  beat_win_t                  bw_next;

  assign size_mask  = (AXI_ADDR_W'(1) << aw_size_q) - 1'b1;
  assign beat_next  = frp_ob_increment(beat_addr_q | size_mask);
  assign bw_promote = beat_window(cmd.addr[8:0], cmd.size, cmd.mps);
  assign bw_next    = beat_window(beat_next[8:0], aw_size_q, mps_q);

  // ===========================================================================
  // Segment search
  // ===========================================================================

  // The open flag is kept in four equal registers, for the control terms,
  // for the segment start vectors, for the segment stop terms and for the
  // header selects, because one flop driving all of them puts a wide fan-out
  // tree at the head of the segment search.
  logic                open_q;
  (* keep *) logic     open_seg_q;
  (* keep *) logic     open_from_q;
  (* keep *) logic     open_stop_q;
  (* keep *) logic     open_hdr_q;
  logic [BEAT_DWS-1:0] nz;
  logic [BEAT_DWS-1:0] start_oh;
  logic [BEAT_DWS-1:0] stop_oh;
  logic [BEAT_DWS-1:0] after_stop;
  logic                last_seg;
  logic                seg_found;
  logic                open_found;
  logic [  LANE_W-1:0] seg_start;
  logic [  LANE_W-1:0] seg_stop;
  logic                close;
  logic                zero_close;
  logic [    LANE_W:0] seg_count;
  logic [ DWCNT_W-1:0] joined;
  logic [    LANE_W:0] realign_fill;
  logic                seg_over;
  logic                go_p;
  logic                go_np;
  logic [ DWCNT_W-1:0] tlp_dw_q;

  frp_ob_tracker_wr_seg u_seg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (promote),
      .beat_end_i  (beat_end),
      .take_i      (go_p || go_np),
      .open_i      (open_q),
      .open_seg_i  (open_seg_q),
      .open_from_i (open_from_q),
      .open_stop_i (open_stop_q),
      .bw_i        (bw_q),
      .w_any_i     (w_any_q),
      .w_full_i    (w_full_q),
      .w_upper_i   (w_upper_q),
      .w_lower_i   (w_lower_q),
      .w_last_i    (w_last_q),
      .np_mode_i   (np_mode_q),
      .narrow_i    (narrow_q),
      .open_dw_i   (tlp_dw_q),
      .fill_i      (realign_fill),
      .nz_o        (nz),
      .start_oh_o  (start_oh),
      .stop_oh_o   (stop_oh),
      .after_stop_o(after_stop),
      .start_o     (seg_start),
      .stop_o      (seg_stop),
      .found_o     (seg_found),
      .open_found_o(open_found),
      .last_o      (last_seg),
      .close_o     (close),
      .zero_close_o(zero_close),
      .count_o     (seg_count),
      .joined_o    (joined),
      .over_o      (seg_over)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                 hdr_ready;
  logic                 seg_ready;
  logic                 np_ready;
  logic                 go_zero;
  logic                 go_skip;
  logic                 hdr_push;
  logic [          3:0] tlp_first_be_q;
  logic [         11:0] tlp_addr_q;
  logic [  DWCNT_W-1:0] tlp_dw;
  logic [          3:0] tlp_first_be;
  logic [          3:0] tlp_last_be;
  logic [          3:0] seg_first_be;
  logic [          3:0] seg_last_be;
  logic [         11:0] tlp_addr;
  logic [         11:0] seg_addr;
  logic                 pend_valid_q;
  logic [TAG_IDX_W-1:0] pend_index_q;
  logic [ POSTED_W-1:0] posted_q;
  logic [ POSTED_W-1:0] posted_next;
  logic                 active;

  // The last beat waits for room for its burst record and last entry
  assign active = aw_valid_q && w_valid_q && (!w_last_q || (wdone_ready_i && entry_ready_i));

  assign seg_addr = {beat_addr_q[11:LINE_W], seg_start, 2'b00};

  // Posted memory write pieces
  assign go_zero = active && live && !np_mode_q && zero_close && hdr_ready && seg_ready;
  assign go_p = active && live && !np_mode_q && !zero_close && seg_found && hdr_ready && seg_ready;
  assign hdr_push = (go_p && close) || go_zero;
  assign posted_next = posted_q + 1'b1;
  // Non-posted DW writes, one per enabled DW
  assign tag_req_o = active && live && np_mode_q && seg_found && np_ready && tag_avail_i
                  && (entry_ready_i || !pend_valid_q);
  assign go_np = tag_req_o && tag_grant_i;
  // Beats of error bursts, of bursts cut by the link, and beats with
  // nothing left
  assign go_skip = active && (!live || (!seg_found && !zero_close));

  assign beat_end = go_skip || (go_p && last_seg);
  assign burst_end = beat_end && w_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_seg_q   <= 1'b0;
      open_from_q  <= 1'b0;
      open_stop_q  <= 1'b0;
      open_hdr_q   <= 1'b0;
      beat_addr_q  <= '0;
      bw_q         <= '0;
      pend_valid_q <= 1'b0;
      posted_q     <= '0;
    end else if (clear_i) begin
      open_q       <= 1'b0;
      open_seg_q   <= 1'b0;
      open_from_q  <= 1'b0;
      open_stop_q  <= 1'b0;
      open_hdr_q   <= 1'b0;
      beat_addr_q  <= '0;
      bw_q         <= '0;
      pend_valid_q <= 1'b0;
      posted_q     <= '0;
    end else begin
      if (promote) begin
        beat_addr_q <= cmd.addr;
        bw_q        <= bw_promote;
      end else if (beat_end) begin
        beat_addr_q <= beat_next;
        bw_q        <= bw_next;
      end

      // A promoted burst starts with no open TLP and no posted count, even
      // when the burst before it closes its last TLP in the same cycle.
      if (promote) begin
        open_q      <= 1'b0;
        open_seg_q  <= 1'b0;
        open_from_q <= 1'b0;
        open_stop_q <= 1'b0;
        open_hdr_q  <= 1'b0;
      end else if (go_p) begin
        open_q      <= !close;
        open_seg_q  <= !close;
        open_from_q <= !close;
        open_stop_q <= !close;
        open_hdr_q  <= !close;
      end else if (go_zero) begin
        open_q      <= 1'b0;
        open_seg_q  <= 1'b0;
        open_from_q <= 1'b0;
        open_stop_q <= 1'b0;
        open_hdr_q  <= 1'b0;
      end

      if (promote) begin
        posted_q <= '0;
      end else if (hdr_push) begin
        posted_q <= posted_next;
      end

      if (go_np) begin
        pend_valid_q <= 1'b1;
      end else if (burst_end) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  // Enables of the first and last DW of the segment
  always_comb begin
    seg_first_be = '0;
    seg_last_be  = '0;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      seg_first_be = seg_first_be | (start_oh[dw] ? w_strb_q[dw*4+:4] : 4'h0);
      seg_last_be  = seg_last_be | (stop_oh[dw] ? w_strb_q[dw*4+:4] : 4'h0);
    end
  end

  // Open TLP
  assign tlp_addr     = open_hdr_q ? tlp_addr_q : seg_addr;
  assign tlp_first_be = open_hdr_q ? tlp_first_be_q : seg_first_be;
  assign tlp_dw       = zero_close ? (open_hdr_q ? tlp_dw_q : '0)
                                    : (open_hdr_q ? joined : DWCNT_W'(seg_count));
  assign tlp_last_be  = zero_close ? 4'hF : seg_last_be;

  // PCIe page of the segment. A beat never crosses a 4 KiB page, so the
  // page is summed when the burst moves up, kept in a register that steps
  // with the beat address, and kept again for an open TLP rather than
  // redone behind the open select. The step is an increment whose carries
  // come from a prefix AND kept as nets, because synthesis otherwise builds
  // a ripple incrementer and folds the late beat advance into it.
  localparam int unsigned PAGE_SCAN = $clog2(PAGE_W);

  (* keep *) logic [PAGE_W-1:0] seg_page_q;
  (* keep *) logic [PAGE_SCAN:0][PAGE_W-1:0] page_ones;
  logic [PAGE_W-1:0] page_carry;
  logic [PAGE_W-1:0] seg_page_step;
  logic [PAGE_W-1:0] seg_page;
  logic [PAGE_W-1:0] tlp_page_q;
  logic [PAGE_W-1:0] tlp_page;
  logic              page_cross;

  assign page_cross    = &(beat_addr_q[11:0] | size_mask[11:0]);
  assign page_ones[0]  = seg_page_q;

  for (genvar level = 0; level < PAGE_SCAN; level++) begin : g_page_scan
    assign page_ones[level+1] = page_ones[level]
                              & {page_ones[level][PAGE_W-1-(1<<level):0], {(1 << level){1'b1}}};
  end

  assign page_carry    = {page_ones[PAGE_SCAN][PAGE_W-2:0], 1'b1};
  assign seg_page_step = seg_page_q ^ (page_carry & {PAGE_W{page_cross}});
  assign seg_page      = seg_page_q;
  assign tlp_page      = open_hdr_q ? tlp_page_q : seg_page;

  always_ff @(posedge clk_i) begin
    if (promote) begin
      seg_page_q <= page_start;
    end else if (beat_end) begin
      seg_page_q <= seg_page_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_p && !open_hdr_q) begin
      tlp_addr_q     <= seg_addr;
      tlp_page_q     <= seg_page;
      tlp_first_be_q <= seg_first_be;
    end
    if (go_p) begin
      tlp_dw_q <= tlp_dw;
    end
    if (go_np) begin
      pend_index_q <= tag_index_i;
    end
  end

  // ===========================================================================
  // Headers and request queues
  // ===========================================================================

  logic       line_cross;
  logic [2:0] p_queued;
  logic       p_out_valid;
  logic       np_out_valid;

  assign line_cross = &(beat_addr_q[LINE_W-1:0] | size_mask[LINE_W-1:0]);

  frp_ob_tracker_wr_hdr u_hdr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .clear_i       (clear_i),
      .contain_i     (contain_i),
      .dl_up_i       (dl_up_i),
      .tag_index_i   (tag_index_i),
      .tag_gen_i     (tag_gen_i),
      .win_i         (win_q),
      .tc_i          (tc_q),
      .vc_i          (vc_q),
      .start_i       (promote),
      .line_start_i  (line_start),
      .beat_end_i    (beat_end),
      .line_cross_i  (line_cross),
      .data_i        (w_data_q),
      .tlp_page_i    (tlp_page),
      .tlp_addr_i    (tlp_addr),
      .tlp_dw_i      (tlp_dw),
      .tlp_first_be_i(tlp_first_be),
      .tlp_last_be_i (tlp_last_be),
      .seg_start_i   (seg_start),
      .start_oh_i    (start_oh),
      .seg_first_be_i(seg_first_be),
      .p_push_i      (hdr_push),
      .p_room_o      (hdr_ready),
      .p_valid_o     (p_valid_o),
      .p_ready_i     (p_ready_i),
      .p_o           (p_o),
      .p_left_o      (p_left_o),
      .p_held_o      (p_out_valid),
      .p_queued_o    (p_queued),
      .np_push_i     (go_np),
      .np_room_o     (np_ready),
      .np_valid_o    (np_valid_o),
      .np_ready_i    (np_ready_i),
      .np_o          (np_o),
      .np_held_o     (np_out_valid)
  );


  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic     pd_out_valid;
  logic     addr_unused;
  segment_t seg;

  assign seg.data  = w_data_q;
  assign seg.lane  = seg_start;
  assign seg.count = zero_close ? '0 : seg_count;
  assign seg.last  = zero_close || close;

  // The realigner is emptied while DL_Up is low, because the TLP it holds a
  // part of will not be finished
  frp_ob_tracker_realign u_realign (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || !dl_up_i),
      .seg_valid_i(go_p || go_zero),
      .seg_ready_o(seg_ready),
      .seg_i      (seg),
      .seg_over_i (seg_over),
      .fill_o     (realign_fill),
      .pd_valid_o (pd_out_valid),
      .pd_ready_i (pd_ready_i || !dl_up_i),
      .pd_o       (pd_o)
  );

  assign pd_valid_o = pd_out_valid && dl_up_i;

  // Entry list: each entry is pushed when the next one is issued, so the
  // last one of the burst can be marked
  assign entry_valid_o = pend_valid_q && (go_np || burst_end);
  assign entry_o.index = pend_index_q;
  assign entry_o.last = !go_np;
  assign entry_o.cut = 1'b0;

  // Entry fields
  assign alloc_info_o.kind = KIND_DW_WR;
  assign alloc_info_o.vc = vc_q;
  assign alloc_info_o.is_cfg = (win_q == WIN_CFG);
  assign alloc_info_o.bytes = BYTES_W'(4);
  assign alloc_info_o.lower_addr = '0;
  assign alloc_info_o.resv = '0;
  assign alloc_info_o.tick = aw_tick_q;
  assign alloc_info_o.dw_count = DWCNT_W'(1);

  // Burst record for B. A write whose last beat was taken with the link
  // alive keeps its response even if its TLPs are then lost with the link,
  // and any other write gets SLVERR. Headers already queued here are
  // counted in, so B waits until they have left or been dropped.
  logic [POSTED_W-1:0] posted_total;

  assign posted_total = hdr_push ? posted_next : posted_q;
  assign wdone_valid_o = burst_end;
  assign wdone_o.id = aw_id_q;
  assign wdone_o.vc = vc_q;
  assign wdone_o.resp = !w_ok_q ? AXI_SLVERR : (link_q ? AXI_OKAY : imm_resp_q);
  assign wdone_o.posted = posted_total;
  assign wdone_o.kind   = (pend_valid_q || go_np) ? WDONE_NP :
                          (hdr_push || (posted_q != '0)) ? WDONE_POSTED : WDONE_IMM;

  assign addr_unused = ^{seg_stop, cfg_i, dec_end_unused, dec_len_unused};

  assign idle_o = !dec_busy && !cmd_ready && !aw_valid_q && !w_valid_q && !p_out_valid
               && !pd_out_valid && !np_out_valid;

  // VC1 bursts from the decode on, for the idle check. A burst counts from
  // the cycle it leaves the decode until its B.
  assign vc_err_o   = cmd_push && dec_vc_err;
  assign vc1_take_o = cmd_push && (dec_vc == VC1);
  assign vc1_held_o = dec_vc1;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic dl_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_up_q <= 1'b0;
    end else begin
      dl_up_q <= dl_up_i;
    end
  end

  // ===========================================================================
  // Discard count
  // ===========================================================================

  // At the DL_Up fall, TLPs of writes owed OKAY that never reach the transmit
  // queue: headers still queued, the open TLP and the TLPs the last beat would
  // have made. Headers of the current burst are left out unless its last beat
  // was taken in time, because that burst gets SLVERR.
  logic                    last_ok;
  logic                    cur_excluded;
  logic     [         2:0] cur_queued;
  logic     [BEAT_DWS-1:0] joins;
  logic     [  LANE_W+1:0] unformed;
  discard_t                discard_q;

  assign last_ok = aw_valid_q && w_valid_q && w_last_q && w_ok_q;
  assign cur_excluded = aw_valid_q && !last_ok;
  assign cur_queued = (posted_q < POSTED_W'(p_queued)) ? 3'(posted_q) : p_queued;

  // A DW continues the TLP of the DW below it under the same rules as the
  // segment search
  always_comb begin
    joins[0] = 1'b0;
    for (int dw = 1; dw < BEAT_DWS; dw++) begin
      joins[dw] = nz[dw-1] && w_lower_q[dw] && (w_full_q[dw-1] || w_upper_q[dw-1]) && !narrow_q;
    end
    unformed = (LANE_W + 2)'($countones(nz & ~joins)) + (LANE_W + 2)'(open_q && !open_found);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else if (dl_up_q && !dl_up_i) begin
      discard_q <= DISCARD_W'(p_queued) - DISCARD_W'(cur_excluded ? cur_queued : 3'd0)
                 + ((last_ok && link_q && !np_mode_q) ? DISCARD_W'(unformed) : '0);
    end else begin
      discard_q <= '0;
    end
  end

  assign discard_o = discard_q;

  `FRP_ASSERT_HANDSHAKE(a_w_hs, s_axi_wvalid, s_axi_wready, {s_axi_wdata, s_axi_wstrb, s_axi_wlast})
  `FRP_ASSERT(a_quiet_down, !dl_up_i |-> !(p_valid_o || pd_valid_o || np_valid_o))
  `FRP_ASSERT(a_entry_fits, entry_valid_o |-> entry_ready_i)
  `FRP_ASSERT(a_w_owner, w_take |-> (!burst_end || promote))
  // TLP length with the segment length as encode and subtract
  logic [LANE_W:0] seg_count_sum;

  assign seg_count_sum = (LANE_W + 1)'(seg_stop) - (LANE_W + 1)'(seg_start) + 1'b1;

  `FRP_ASSERT(a_page_step_same, seg_page_step == frp_ob_page_add(seg_page_q, PAGE_W'(page_cross)))
  `FRP_ASSERT(a_tlp_dw_same, (go_p || go_zero) |-> (tlp_dw == ((open_hdr_q ? tlp_dw_q : '0)
      + (zero_close ? '0 : DWCNT_W'(seg_count_sum)))))
  `FRP_ASSERT(a_seg_page, (aw_valid_q && (win_q == WIN_MEM)) |-> (seg_page_q == frp_ob_page_add(
      beat_addr_q[AXI_ADDR_W-1:12], cfg_i.mem_offset[AXI_ADDR_W-1:12])))
  `FRP_ASSERT(a_open_copies,
              (open_seg_q == open_q) && (open_stop_q == open_q) && (open_hdr_q == open_q))
  `FRP_ASSERT(a_seg_last, (go_p && !zero_close) |-> (last_seg == !(|(nz & after_stop))))
  `FRP_ASSERT(a_seg_close, (go_p && !zero_close) |-> (close == !((|(stop_oh & bw_q.at_hi))
      && (|(stop_oh & (w_full_q | (start_oh & w_upper_q & {BEAT_DWS{!open_q}})))) && !w_last_q
      && !bw_q.mps_after && !np_mode_q && !narrow_q)))
  // Every TLP within the payload limit of its write, and never across a
  // boundary of that limit
  logic [DWCNT_W-1:0] limit_dws;
  logic [       11:0] limit_mask;

  assign limit_dws  = DWCNT_W'(32) << mps_q;
  assign limit_mask = 12'(12'd128 << mps_q) - 12'd1;

  `FRP_ASSERT(a_tlp_mps, hdr_push |-> (tlp_dw <= limit_dws))
  `FRP_ASSERT(a_tlp_mps_boundary, hdr_push |-> ((tlp_addr & ~limit_mask)
      == ((tlp_addr + 12'({tlp_dw, 2'b00}) - 12'd1) & ~limit_mask)))

`ifdef FRP_ASSERT_ON
  // TC error of each burst, carried beside the burst queue to the current
  // burst, so that no TLP leaves a burst answered for its TC
  logic       check_err_valid;
  logic       check_err_head;
  logic       check_err_q;
  logic [1:0] check_err_count_unused;

  frp_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_check_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (cmd_push),
      .in_ready_o (),
      .in_data_i  (dec_vc_err),
      .out_valid_o(check_err_valid),
      .out_ready_i(promote),
      .out_data_o (check_err_head),
      .count_o    (check_err_count_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_err_q <= 1'b0;
    end else if (clear_i) begin
      check_err_q <= 1'b0;
    end else if (promote) begin
      check_err_q <= check_err_head;
    end
  end

  `FRP_ASSERT(a_check_err_step, check_err_valid == cmd_ready)
  `FRP_ASSERT(a_no_tlp_unmapped, (hdr_push || go_np) |-> !check_err_q)
`endif

  `FRP_COVER(cov_write_ahead_at_fall, dl_up_q && !dl_up_i && cmd_alive_ahead)
  `FRP_COVER(cov_write_last_beat_at_fall, dl_up_q && !dl_up_i && w_take && s_axi_wlast)

endmodule
