// =============================================================================
// frp_ob_tracker_rd_req.sv : AXI read decode, split and issue
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_rd_req
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
#(
    parameter int unsigned VC0_GRANULES = frp_pkg::RING_GRANULES,
    parameter int unsigned VC1_GRANULES = frp_pkg::CPL_RING1_BYTES / frp_pkg::GRANULE_BYTES
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input frp_cfg_t              cfg_i,
    input logic                  clear_i,
    input logic                  contain_i,
    input logic                  dl_up_i,
    input logic                  hold_i,
    input logic     [TICK_W-1:0] tick_i,
    input vc_state_e             vc1_state_i,

    // AXI read address
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  tc_t                   s_axi_aruser,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // tags and ring space, per VC
    input  logic        [      VCS-1:0]               tag_avail_i,
    input  logic        [TAG_IDX_W-1:0]               tag_index_i,
    input  logic        [          1:0]               tag_gen_i,
    output logic                                      tag_req_o,
    input  logic                                      tag_grant_i,
    output alloc_t                                    alloc_info_o,
    input  logic signed [      VCS-1:0][CREDIT_W-1:0] credit_i,
    output logic        [      VCS-1:0]               admit_o,
    output logic        [   RESV_W-1:0]               admit_granules_o,
    input  logic        [      VCS-1:0]               r_beat_i,

    // requests and R side lists
    output logic       np_valid_o,
    input  logic       np_ready_i,
    output tx_req_t    np_o,
    output logic       burst_valid_o,
    input  logic       burst_ready_i,
    output rd_burst_t  burst_o,
    output logic       entry_valid_o,
    input  logic       entry_ready_i,
    output entry_ref_t entry_o,

    output logic vc_err_o,
    output logic vc1_held_o,
    output logic idle_o
);

  // ===========================================================================
  // AR register and decode
  // ===========================================================================

  logic                       decode_valid;
  logic                       decode_busy;
  logic                       decode_vc1;
  logic                       decode_alive;
  logic      [  AXI_ID_W-1:0] ar_id;
  logic      [AXI_ADDR_W-1:0] ar_addr;
  logic      [AXI_ADDR_W-1:0] ar_end;
  logic      [           7:0] ar_len;
  logic      [           2:0] ar_size;
  logic      [    TICK_W-1:0] ar_tick;
  win_e                       win_start;
  tc_t                        ar_tc;
  vc_e                        ar_vc;
  logic                       ar_vc_err;
  logic                       link_ok;
  axi_resp_e                  imm_resp;
  logic                       burst_done;
  logic                       ar_admit;
  win_e                       offer_win;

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
      .a_id_i     (s_axi_arid),
      .a_addr_i (s_axi_araddr),
      .a_user_i (s_axi_aruser),
      .a_len_i  (s_axi_arlen),
      .a_size_i (s_axi_arsize),
      .a_burst_i(s_axi_arburst),
      .a_valid_i(s_axi_arvalid),
      .a_ready_o(s_axi_arready),
      .a_admit_i(ar_admit),
      .a_win_o  (offer_win),
      .valid_o  (decode_valid),
      .done_i   (burst_done),
      .id_o     (ar_id),
      .addr_o   (ar_addr),
      .end_o    (ar_end),
      .len_o    (ar_len),
      .size_o   (ar_size),
      .tick_o   (ar_tick),
      .win_o    (win_start),
      .tc_o     (ar_tc),
      .vc_o     (ar_vc),
      .vc_err_o (ar_vc_err),
      .link_o   (link_ok),
      .resp_o   (imm_resp),
      .alive_o  (decode_alive),
      .busy_o   (decode_busy),
      .vc1_o    (decode_vc1)
  );

  // PCIe page and I/O and ECAM offsets of the start address. They are
  // summed in the cut cycle from the AR register and from the offset and
  // bases as they were at the handshake, which are kept for that purpose,
  // so that no adder follows the AXI inputs and a register write in between
  // cannot change the result.
  logic [PAGE_W-1:0] mem_offset_q;
  logic [      31:0] io_base_q;
  logic [      27:0] ecam_base_q;
  logic [PAGE_W-1:0] page_start;
  logic [      31:0] io_start;
  logic [      31:0] ecam_start;

  always_ff @(posedge clk_i) begin
    if (s_axi_arvalid && s_axi_arready) begin
      mem_offset_q <= cfg_i.mem_offset[AXI_ADDR_W-1:12];
      io_base_q    <= cfg_i.io_base[31:0];
      ecam_base_q  <= cfg_i.ecam_base[27:0];
    end
  end

  assign page_start = frp_ob_page_add(ar_addr[AXI_ADDR_W-1:12], mem_offset_q);
  assign io_start   = frp_ob_offset(ar_addr[31:0], io_base_q);
  assign ecam_start = frp_ob_offset({4'h0, ar_addr[27:0]}, {4'h0, ecam_base_q});

  logic                  first_q;
  logic [    SPAN_W-1:0] cur_low_q;
  logic                  cur_up_q;
  logic [AXI_ADDR_W-1:0] cur_low_next;
  logic                  next_up;
  logic [AXI_ADDR_W-1:0] cur;
  logic [AXI_ADDR_W-1:0] next;

  // VC0 beat share. While VC1 is enabled, the beats owed to VC0 stay within
  // R_BEATS_MAX less the VC1 share.
  logic [OWED_W-1:0] vc0_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc0_beats_q <= OWED_W'(R_BEATS_MAX);
    end else begin
      vc0_beats_q <= !cfg_i.vc.vc1_en ? OWED_W'(R_BEATS_MAX)
                   : (cfg_i.vc.vc1_beats >= SHARE_W'(R_BEATS_MAX)) ? '0
                   : OWED_W'(R_BEATS_MAX) - OWED_W'(cfg_i.vc.vc1_beats);
    end
  end

  // Piece address. Only its low bits are stepped. A burst spans less than
  // 64 KiB, so once the low bits carry, the upper bits are those of the
  // last byte.
  assign cur = first_q ? ar_addr : {
    cur_up_q ? ar_end[AXI_ADDR_W-1:SPAN_W] : ar_addr[AXI_ADDR_W-1:SPAN_W], cur_low_q
  };

  // ===========================================================================
  // Split
  // ===========================================================================

  // Each piece is cut a cycle ahead of its issue into the piece register.
  // The first piece of a burst is cut from the AR register in the first
  // decode cycle, which costs the burst one cycle. A later piece starts on
  // a block boundary, so it is cut with increments alone in the cycle its
  // predecessor issues. The tag, ring and credit decisions and the ring
  // credit update then start from flops.
  typedef struct packed {
    logic               last;
    logic [DWCNT_W-1:0] dw_count;
    logic [BYTES_W-1:0] bytes;
    logic [RESV_W-1:0]  worst;
    logic [3:0]         first_be;
    logic [3:0]         last_be;
    logic               page_end;
  } piece_t;

  // Piece that starts at any address
  function automatic piece_t cut_any(input logic [AXI_ADDR_W-1:0] at,
                                     input logic [AXI_ADDR_W-1:0] last_byte,
                                     input logic [11:0] mask);
    piece_t                  piece;
    logic                    same;
    logic [11:0]             stop;
    same           = ((last_byte ^ at) & ~AXI_ADDR_W'(mask)) == '0;
    stop           = same ? last_byte[11:0] : (at[11:0] | mask);
    piece.last     = same;
    piece.dw_count = DWCNT_W'(stop[11:2] - at[11:2]) + 1'b1;
    piece.bytes    = BYTES_W'(stop[11:0] - at[11:0]) + 1'b1;
    // Completions after the first start on RCB boundaries, so only a first
    // completion that starts inside a granule costs one granule more
    piece.worst    = RESV_W'((piece.dw_count + DWCNT_W'(GRAN_DWS - 1)) >> 2)
                   + RESV_W'(at[3:2] != 2'b00);
    piece.first_be = (piece.dw_count == DWCNT_W'(1)) ?
        (frp_ob_first_be(at[1:0]) & frp_ob_last_be(stop[1:0])) : frp_ob_first_be(at[1:0]);
    piece.last_be  = (piece.dw_count == DWCNT_W'(1)) ? 4'b0000 : frp_ob_last_be(stop[1:0]);
    piece.page_end = &(at[11:0] | mask);
    return piece;
  endfunction

  // Piece that starts on a block boundary: its size is the offset of its
  // last byte in the block plus one
  function automatic piece_t cut_aligned(input logic [AXI_ADDR_W-1:0] at,
                                         input logic [AXI_ADDR_W-1:0] last_byte,
                                         input logic [11:0] mask);
    piece_t      piece;
    logic        same;
    logic [11:0] span;
    same           = ((last_byte ^ at) & ~AXI_ADDR_W'(mask)) == '0;
    span           = same ? (last_byte[11:0] & mask) : mask;
    piece.last     = same;
    piece.dw_count = DWCNT_W'(span[11:2]) + 1'b1;
    piece.bytes    = BYTES_W'(span) + 1'b1;
    piece.worst    = RESV_W'(span[11:4]) + 1'b1 + RESV_W'(at[3:2] != 2'b00);
    piece.first_be = (span[11:2] == '0) ? frp_ob_last_be(span[1:0]) : 4'hF;
    piece.last_be  = (span[11:2] == '0) ? 4'b0000 : frp_ob_last_be(span[1:0]);
    piece.page_end = &(at[11:0] | mask);
    return piece;
  endfunction

  logic [11:0] block_mask;
  logic        is_mem;
  logic        piece_valid_q;
  piece_t      piece_q;
  piece_t      piece_first;
  piece_t      piece_next;
  logic        prep;

  // Reads larger than MRRS are cut on MRRS-aligned addresses, which also
  // keeps every request inside one 4 KiB page.
  assign is_mem = (win_start == WIN_MEM);
  assign block_mask = !is_mem ? 12'h003 :
                      (cfg_i.mrrs >= 3'd5) ? 12'hFFF : 12'((128 << cfg_i.mrrs) - 1);
  assign cur_low_next = frp_ob_increment(AXI_ADDR_W'(cur[SPAN_W-1:0] | SPAN_W'(block_mask)));
  assign next_up = (!first_q && cur_up_q) || cur_low_next[SPAN_W];
  assign next = {
    next_up ? ar_end[AXI_ADDR_W-1:SPAN_W] : ar_addr[AXI_ADDR_W-1:SPAN_W],
    cur_low_next[SPAN_W-1:0]
  };
  assign piece_first = cut_any(ar_addr, ar_end, block_mask);
  assign piece_next = cut_aligned(next, ar_end, block_mask);
  assign prep = decode_valid && !piece_valid_q;

  // The window part of the link state is kept from the cut cycle, because
  // DL_Up, the alive bit and containment can only take it away
  logic link_window_q;
  logic link_issue;

  always_ff @(posedge clk_i) begin
    if (prep) begin
      link_window_q <= link_ok;
    end
  end

  assign link_issue = link_window_q && decode_alive && !contain_i;

  // ===========================================================================
  // Header
  // ===========================================================================

  logic         [AXI_ADDR_W-1:0] pcie_addr;
  logic                          addr64;
  logic         [          31:0] offset_q;
  logic         [          31:0] offset;
  logic         [          31:0] io_addr;
  logic         [          27:0] ecam_off;
  hdr_cfg_dw2_t                  cfg_dw2;
  logic         [           1:0] gen;
  logic                          type0;
  tlp_hdr_t                      hdr;

  // The memory window offset is taken in 4 KiB units so that page and
  // MRRS boundaries are the same on both sides. The PCIe page and the I/O
  // or ECAM offset of the first piece are loaded with it, and later pieces
  // step them.
  // The page step is kept as a net so that the TLP issue, which comes
  // late from the tag grant, only selects it and is not folded into the
  // adder.
  logic [PAGE_W-1:0] page_q;
  (* keep *) logic [PAGE_W-1:0] page_step;
  logic [PAGE_W-1:0] offset_step;

  assign offset = offset_q;
  assign page_step = frp_ob_page_add(page_q, PAGE_W'(piece_q.page_end));
  assign offset_step = frp_ob_page_add(PAGE_W'(offset_q), PAGE_W'(3'd4 - {1'b0, cur[1:0]}));
  assign pcie_addr = {page_q, cur[11:0]};
  assign addr64 = (pcie_addr[AXI_ADDR_W-1:32] != '0);
  assign io_addr = offset;
  assign ecam_off = offset[27:0];
  assign gen = cfg_i.tag10_en ? tag_gen_i : 2'b00;
  assign type0 = (ecam_off[27:20] == cfg_i.secondary_bus);

  always_comb begin
    cfg_dw2         = '0;
    cfg_dw2.bus     = ecam_off[27:20];
    cfg_dw2.dev     = ecam_off[19:15];
    cfg_dw2.func    = ecam_off[14:12];
    cfg_dw2.ext_reg = ecam_off[11:8];
    cfg_dw2.reg_num = ecam_off[7:2];
  end

  always_comb begin
    hdr    = '0;
    hdr[1] = frp_ob_dw1(cfg_i.root_id, tag_index_i, piece_q.last_be, piece_q.first_be);
    unique case (win_start)
      WIN_IO: begin
        hdr[0] = frp_ob_dw0(FMT_3DW, TYPE_IO, gen, LEN_W'(1));
        hdr[2] = frp_bswap({io_addr[31:2], 2'b00});
      end
      WIN_CFG: begin
        hdr[0] = frp_ob_dw0(FMT_3DW, type0 ? TYPE_CFG0 : TYPE_CFG1, gen, LEN_W'(1));
        hdr[2] = frp_bswap(cfg_dw2);
      end
      default: begin
        if (addr64) begin
          hdr[0] = frp_ob_dw0(FMT_4DW, TYPE_MEM, gen, piece_q.dw_count[LEN_W-1:0], ar_tc);
          hdr[2] = frp_bswap(pcie_addr[63:32]);
          hdr[3] = frp_bswap({pcie_addr[31:2], 2'b00});
        end else begin
          hdr[0] = frp_ob_dw0(FMT_3DW, TYPE_MEM, gen, piece_q.dw_count[LEN_W-1:0], ar_tc);
          hdr[2] = frp_bswap({pcie_addr[31:2], 2'b00});
        end
      end
    endcase
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic out_ready;
  logic need_burst;
  logic tlp_go;
  logic imm_go;
  logic cut_go;
  logic credit_ok;

  assign need_burst = first_q;
  assign credit_ok = (credit_i[ar_vc] >= $signed(CREDIT_W'(piece_q.worst)));

  // Error burst with no entries
  assign imm_go = decode_valid && piece_valid_q && first_q && !link_issue && burst_ready_i;
  // Link lost after part of a burst was issued: close its entry list
  assign cut_go = decode_valid && piece_valid_q && !first_q && !link_issue && entry_ready_i;
  assign tag_req_o = decode_valid && link_issue && piece_valid_q && out_ready && entry_ready_i
                  && credit_ok && tag_avail_i[ar_vc] && (!need_burst || burst_ready_i);
  assign tlp_go = tag_req_o && tag_grant_i;

  assign burst_done = imm_go || cut_go || (tlp_go && piece_q.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= 1'b1;
      cur_low_q     <= '0;
      cur_up_q      <= 1'b0;
      piece_valid_q <= 1'b0;
    end else if (clear_i) begin
      first_q       <= 1'b1;
      cur_low_q     <= '0;
      cur_up_q      <= 1'b0;
      piece_valid_q <= 1'b0;
    end else if (burst_done) begin
      first_q       <= 1'b1;
      piece_valid_q <= 1'b0;
    end else if (tlp_go) begin
      // Not the last TLP, so it ends at the block boundary
      first_q   <= 1'b0;
      cur_low_q <= cur_low_next[SPAN_W-1:0];
      cur_up_q  <= next_up;
    end else if (prep) begin
      piece_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep) begin
      piece_q  <= piece_first;
      page_q   <= page_start;
      offset_q <= (win_start == WIN_IO) ? io_start : {4'h0, ecam_start[27:0]};
    end else if (tlp_go) begin
      piece_q  <= piece_next;
      page_q   <= page_step;
      offset_q <= offset_step[31:0];
    end
  end

  logic burst_push;

  assign burst_push = imm_go || (tlp_go && need_burst);

  // ===========================================================================
  // Admission
  // ===========================================================================

  localparam int unsigned NEED_W = 15;
  localparam int unsigned ROOM_W = NEED_W + 2;
  localparam int unsigned FAST_BEATS = R_BEATS_MAX - AXI_BURST_BEATS;
  localparam int unsigned FAST_VC0 = (PAGE_DW_GRANULES < VC0_GRANULES) ? PAGE_DW_GRANULES
                                                                      : VC0_GRANULES;
  localparam int unsigned FAST_VC1 = (PAGE_MEM_GRANULES < VC1_GRANULES) ? PAGE_MEM_GRANULES
                                                                       : VC1_GRANULES;

  // Ring need of a burst, the sum of the reservations of its TLPs. Every
  // TLP after the first starts on a granule boundary, so a memory read needs
  // its span in granules, one more when it starts off a boundary, and one
  // less when it is a single TLP that ends in an earlier DW of its last
  // granule than it starts in. An I/O or configuration read needs one
  // granule per DW and one more for each DW off a boundary.
  //
  // The spans in DWs and granules are summed without the end address, as
  // the bytes from the start to the end of the size mask plus len << size.
  // Only these operands are registered from the AXI inputs, and the sums
  // and the need are formed after the register.
  localparam int unsigned BYTE_SPAN_W = SPAN_W - 1;

  logic [            6:0] size_mask;
  logic [     PAGE_W-1:0] dw_wide;
  logic [     PAGE_W-1:0] granule_wide;
  logic [BYTE_SPAN_W-1:0] dw_sum;
  logic [BYTE_SPAN_W-1:0] granule_sum;
  logic [           11:0] offer_mask;
  logic [           11:0] block_room;
  logic [            3:0] check_end_low;
  logic                   sum_unused;

  assign size_mask  = 7'((8'd1 << s_axi_arsize) - 1'b1);
  assign offer_mask = (cfg_i.mrrs >= 3'd5) ? 12'hFFF : 12'((128 << cfg_i.mrrs) - 1);
  assign block_room = ~(s_axi_araddr[11:0] | 12'(size_mask)) & offer_mask;
  assign sum_unused = ^{dw_sum[1:0], granule_sum[3:0], dw_wide[PAGE_W-1:BYTE_SPAN_W],
                        granule_wide[PAGE_W-1:BYTE_SPAN_W], check_end_low[1:0]};

  // Check of the offered burst, registered, valid while it is still offered.
  // Its window comes from the byte compares of the decode, so it is formed
  // in the check cycle and selects among results formed for every window.
  logic                   ar_take;
  logic                   check_q;
  logic                   check_incr_q;
  vc_e                    check_user_vc_q;
  logic                   check_mem;
  logic                   check_dw;
  vc_e                    check_vc;
  logic                   check_vc1_en_q;
  logic [            6:0] check_dw_base_q;
  logic [            6:0] check_granule_base_q;
  logic [BYTE_SPAN_W-1:0] check_len_bytes_q;
  logic [            3:2] check_addr_q;
  logic [           11:0] check_block_room_q;
  logic [            7:0] check_len_q;
  logic [     OWED_W-1:0] check_owed_room_q;

  assign ar_take = s_axi_arvalid && s_axi_arready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else if (clear_i) begin
      check_q <= 1'b0;
    end else begin
      check_q <= s_axi_arvalid && !ar_take;
    end
  end

  always_ff @(posedge clk_i) begin
    check_incr_q         <= (s_axi_arburst == AXI_INCR);
    check_user_vc_q      <= frp_tc_vc(cfg_i.vc, s_axi_aruser);
    check_vc1_en_q       <= cfg_i.vc.vc1_en;
    check_dw_base_q      <= {size_mask[6:2] & ~s_axi_araddr[6:2], size_mask[1:0] | s_axi_araddr[1:0]};
    check_granule_base_q <= {size_mask[6:4] & ~s_axi_araddr[6:4], size_mask[3:0] | s_axi_araddr[3:0]};
    check_len_bytes_q    <= BYTE_SPAN_W'(s_axi_arlen) << s_axi_arsize;
    check_addr_q         <= s_axi_araddr[3:2];
    check_block_room_q   <= block_room;
    check_len_q          <= s_axi_arlen;
    check_owed_room_q    <= OWED_W'(R_BEATS_MAX - 1) - OWED_W'(s_axi_arlen);
  end

  // Spans of the offered burst, and whether it is a single TLP that ends in
  // an earlier DW of its last granule than it starts in. A burst is a
  // single TLP when len << size fits in the bytes of its block after the
  // end of its size mask, which needs a compare and no sum.
  logic                   check_skew;
  logic                   check_single;
  logic                   check_short;
  logic [BYTE_SPAN_W-3:0] check_dw_span;
  logic [BYTE_SPAN_W-5:0] check_granule_span;

  assign dw_wide      = frp_ob_page_add(PAGE_W'(check_dw_base_q), PAGE_W'(check_len_bytes_q));
  assign granule_wide = frp_ob_page_add(PAGE_W'(check_granule_base_q),
                                        PAGE_W'(check_len_bytes_q));
  assign dw_sum       = dw_wide[BYTE_SPAN_W-1:0];
  assign granule_sum  = granule_wide[BYTE_SPAN_W-1:0];
  assign check_dw_span      = dw_sum[BYTE_SPAN_W-1:2];
  assign check_granule_span = granule_sum[BYTE_SPAN_W-1:4];
  assign check_skew    = (check_addr_q != 2'b00);
  assign check_single  = (check_len_bytes_q[BYTE_SPAN_W-1:12] == '0)
                      && frp_ob_at_least(AXI_ADDR_W'(check_block_room_q),
                                         AXI_ADDR_W'(check_len_bytes_q[11:0]));
  assign check_end_low = check_granule_base_q[3:0] + check_len_bytes_q[3:0];
  assign check_short   = check_single && (check_end_low[3:2] < check_addr_q);

  logic [NEED_W-1:0] check_need;
  logic [NEED_W-1:0] need_mem_full;
  logic [NEED_W-1:0] need_mem;
  logic [NEED_W-1:0] need_dw;

  assign check_mem = check_incr_q && (offer_win == WIN_MEM);
  assign check_dw  = check_incr_q && ((offer_win == WIN_IO) || (offer_win == WIN_CFG));
  assign check_vc  = (offer_win == WIN_MEM) ? check_user_vc_q : VC0;

  assign need_mem_full = NEED_W'(check_granule_span) + 1'b1 + NEED_W'(check_skew);
  assign need_mem      = need_mem_full - NEED_W'(check_short);
  assign need_dw       = (NEED_W'(check_dw_span) << 1) - NEED_W'(check_granule_span) + 1'b1
                       + NEED_W'(check_skew);

  always_comb begin
    if (check_mem) begin
      check_need = need_mem;
    end else if (check_dw) begin
      check_need = need_dw;
    end else begin
      check_need = '0;
    end
  end

  // Owed R beats and ring space held by the burst in the AR register. A
  // burst is charged in the cycle after its handshake, from the check
  // registers and the AR register. The AR register is busy in that cycle,
  // so every handshake sees the counts with all bursts before it.
  logic                          charge_q;
  logic [OWED_W-1:0]             owed_q;
  logic [OWED_W-1:0]             vc0_owed_q;
  logic [VCS-1:0][NEED_W-1:0]    pending_q;
  logic [OWED_W-1:0]             owed_less;
  logic [OWED_W-1:0]             owed_more;
  logic [OWED_W-1:0]             vc0_owed_less;
  logic [OWED_W-1:0]             vc0_owed_more;

  assign owed_less     = owed_q - OWED_W'(|r_beat_i);
  assign owed_more     = owed_less + OWED_W'(ar_len) + 1'b1;
  assign vc0_owed_less = vc0_owed_q - OWED_W'(r_beat_i[VC0]);
  assign vc0_owed_more = vc0_owed_less + OWED_W'(ar_len) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q   <= 1'b0;
      owed_q     <= '0;
      vc0_owed_q <= '0;
    end else if (clear_i) begin
      charge_q   <= 1'b0;
      owed_q     <= '0;
      vc0_owed_q <= '0;
    end else begin
      charge_q   <= ar_take;
      owed_q     <= charge_q ? owed_more : owed_less;
      vc0_owed_q <= (charge_q && (ar_vc == VC0)) ? vc0_owed_more : vc0_owed_less;
    end
  end

  // Each TLP moves its reservation from the pending count to the ring
  // credit, and the rest is dropped when the burst ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (charge_q) begin
          pending_q[vc] <= (ar_vc == vc_e'(vc)) ? check_need : '0;
        end else if (burst_done) begin
          pending_q[vc] <= '0;
        end else if (admit_o[vc]) begin
          pending_q[vc] <= (pending_q[vc] > NEED_W'(piece_q.worst)) ?
              pending_q[vc] - NEED_W'(piece_q.worst) : '0;
        end
      end
    end
  end

  // Ring space free for new bursts, per VC, the credit less the pending
  // count. It is registered with the charge of the cycle taken off, so it
  // lags only the space that the ring gives back.
  logic signed [ROOM_W-1:0] room        [VCS];
  logic signed [ROOM_W-1:0] room_q      [VCS];
  logic signed [ROOM_W-1:0] check_room;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      room[vc] = $signed({{(ROOM_W - CREDIT_W) {credit_i[vc][CREDIT_W-1]}}, credit_i[vc]})
               - $signed(ROOM_W'(pending_q[vc]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q[VC0] <= ROOM_W'(VC0_GRANULES);
      room_q[VC1] <= ROOM_W'(VC1_GRANULES);
    end else if (clear_i) begin
      room_q[VC0] <= ROOM_W'(VC0_GRANULES);
      room_q[VC1] <= ROOM_W'(VC1_GRANULES);
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        room_q[vc] <= room[vc] - $signed(ROOM_W'((charge_q && (ar_vc == vc_e'(vc))) ? check_need
                                                                                    : '0));
      end
    end
  end

  assign check_room = room_q[check_vc];

  // Ready stays high while every count has room for the largest read inside
  // one 4 KiB page, on either VC. Otherwise a burst is taken once its own
  // check, registered in the cycle before, finds it room. Both come from
  // flops, so no AR input reaches s_axi_arready.
  logic fast;
  logic checked;

  assign fast = frp_ob_at_least(AXI_ADDR_W'(FAST_BEATS), AXI_ADDR_W'(owed_q))
             && ((OWED_W + 1)'(vc0_owed_q) + (OWED_W + 1)'(AXI_BURST_BEATS)
                 <= (OWED_W + 1)'(vc0_beats_q))
             && (room_q[VC0] >= $signed(ROOM_W'(FAST_VC0)))
             && (room_q[VC1] >= $signed(ROOM_W'(FAST_VC1)));

  // Room is compared for the need of every window, and the window selects
  // the result last. A VC1 enable or disable in between moves the offered
  // burst to another VC.
  logic share_ok;
  logic fit_mem;
  logic fit_mem_full;
  logic fit_mem_short;
  logic fit_dw;
  logic fit_none;

  assign share_ok = (OWED_W + 1)'(vc0_owed_q) + (OWED_W + 1)'(check_len_q) + 1'b1
                 <= (OWED_W + 1)'(vc0_beats_q);
  assign fit_mem_full  = room_q[check_user_vc_q] >= $signed(ROOM_W'(need_mem_full));
  assign fit_mem_short = room_q[check_user_vc_q] >= $signed(ROOM_W'(need_mem_full) - 1'b1);
  assign fit_mem  = ((check_user_vc_q == VC1) || share_ok)
                 && (check_short ? fit_mem_short : fit_mem_full);
  assign fit_dw   = share_ok && (room_q[VC0] >= $signed(ROOM_W'(need_dw)));
  assign fit_none = share_ok && (room_q[VC0] >= $signed(ROOM_W'(0)));

  assign checked = check_q && (check_vc1_en_q == cfg_i.vc.vc1_en)
                && frp_ob_at_least(AXI_ADDR_W'(check_owed_room_q), AXI_ADDR_W'(owed_q))
                && (check_mem ? fit_mem : check_dw ? fit_dw : fit_none);

  assign ar_admit = fast || checked;

  // Burst record
  assign burst_valid_o           = burst_push;
  assign burst_o.id              = ar_id;
  assign burst_o.vc              = ar_vc;
  assign burst_o.size            = ar_size;
  assign burst_o.addr            = ar_addr[LINE_W-1:0];
  assign burst_o.len             = ar_len;
  assign burst_o.lines           = 9'(ar_end[15:LINE_W] - ar_addr[15:LINE_W]) + 1'b1;
  assign burst_o.link            = link_issue;
  assign burst_o.resp            = imm_resp;

  // Entry list
  assign entry_valid_o           = tlp_go || cut_go;
  assign entry_o.index           = tag_index_i;
  assign entry_o.last            = cut_go || piece_q.last;
  assign entry_o.cut             = cut_go;

  // Entry fields and ring reservation
  assign alloc_info_o.kind       = is_mem ? KIND_MEM_RD : KIND_DW_RD;
  assign alloc_info_o.vc         = ar_vc;
  assign alloc_info_o.is_cfg     = (win_start == WIN_CFG);
  assign alloc_info_o.bytes      = piece_q.bytes;
  assign alloc_info_o.lower_addr = cur[6:0];
  assign alloc_info_o.resv       = piece_q.worst;
  assign alloc_info_o.tick       = ar_tick;
  assign alloc_info_o.dw_count   = piece_q.dw_count;
  assign admit_o[VC0]            = tlp_go && (ar_vc == VC0);
  assign admit_o[VC1]            = tlp_go && (ar_vc == VC1);
  assign admit_granules_o        = piece_q.worst;

  // Request output. While DL_Up is low a request is held back, and it is
  // dropped only by containment.
  logic    [1:0] np_count_unused;
  logic          addr_unused;
  logic          out_valid;
  tx_req_t       np_in;

  assign np_in.hdr     = hdr;
  assign np_in.vc      = ar_vc;
  assign np_in.np_data = '0;
  assign np_in.index   = tag_index_i;

  frp_fifo #(
      .WIDTH($bits(tx_req_t)),
      .DEPTH(2)
  ) u_np_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (tlp_go),
      .in_ready_o (out_ready),
      .in_data_i  (np_in),
      .out_valid_o(out_valid),
      .out_ready_i(np_ready_i && (dl_up_i || contain_i)),
      .out_data_o (np_o),
      .count_o    (np_count_unused)
  );

  assign np_valid_o = out_valid && dl_up_i;
  assign addr_unused = ^{pcie_addr[1:0], io_addr[1:0], ecam_off[1:0], cfg_i, ecam_start[31:28],
                         offset_step[PAGE_W-1:32]};
  assign idle_o = !decode_busy && !out_valid;

  // An error burst takes its place among the R responses, so the error is
  // reported as its answer is queued
  assign vc_err_o   = imm_go && ar_vc_err;
  assign vc1_held_o = decode_vc1;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_owed_limit, owed_q <= OWED_W'(R_BEATS_MAX))
  `FRP_ASSERT(a_vc0_owed_within, vc0_owed_q <= owed_q)
  `FRP_ASSERT(a_ar_counted, charge_q |-> !s_axi_arready)
  `FRP_ASSERT(a_ar_owed_fits, ar_take |->
              ((32'(owed_q) + 32'(s_axi_arlen) + 32'd1) <= R_BEATS_MAX))
`ifdef FRP_ASSERT_ON
  // Window and VC of the offered burst as whole compares, from a copy of
  // the end of the ECAM window
  logic [AXI_ADDR_W:0] ecam_end_ref_q;
  windows_t            offer_windows;
  win_e                offer_win_now;
  vc_e                 offer_vc;

  always_ff @(posedge clk_i) begin
    ecam_end_ref_q <= frp_ob_ecam_end(cfg_i.ecam_base, cfg_i.ecam_buses);
  end

  assign offer_windows.mem_base  = cfg_i.mem_base;
  assign offer_windows.mem_limit = cfg_i.mem_limit;
  assign offer_windows.io_base   = cfg_i.io_base;
  assign offer_windows.io_limit  = cfg_i.io_limit;
  assign offer_windows.ecam_base = cfg_i.ecam_base;
  assign offer_windows.ecam_end  = ecam_end_ref_q;
  assign offer_win_now = frp_ob_window(offer_windows, s_axi_araddr);
  assign offer_vc = (offer_win_now == WIN_MEM) ? frp_tc_vc(cfg_i.vc, s_axi_aruser) : VC0;

  `FRP_ASSERT(a_ar_vc0_share_fits, (ar_take && (offer_vc == VC0)) |->
              ((32'(vc0_owed_q) + 32'(s_axi_arlen) + 32'd1) <= 32'(vc0_beats_q)))

  // Ring need of the offered burst from its end address, as a second form
  logic [  SPAN_W:0] offer_low_now;
  logic              offer_single;
  logic [SPAN_W-3:0] offer_dw_span;
  logic [SPAN_W-5:0] offer_granule_span;
  logic [NEED_W-1:0] offer_dws;
  logic [NEED_W-1:0] offer_granules;
  logic [NEED_W-1:0] offer_need;
  logic [NEED_W-1:0] offer_need_q;
  logic              offer_skew;

  // The spans wrap at 64 KiB like the end address
  assign offer_low_now = frp_ob_burst_low(s_axi_araddr[SPAN_W-1:0], s_axi_arlen, s_axi_arsize);
  assign offer_single  = !offer_low_now[SPAN_W]
                      && (((offer_low_now[SPAN_W-1:0] ^ s_axi_araddr[SPAN_W-1:0])
                           & ~SPAN_W'(offer_mask)) == '0);
  assign offer_dw_span      = offer_low_now[SPAN_W-1:2] - s_axi_araddr[SPAN_W-1:2];
  assign offer_granule_span = offer_low_now[SPAN_W-1:4] - s_axi_araddr[SPAN_W-1:4];
  assign offer_dws          = NEED_W'(offer_dw_span) + 1'b1;
  assign offer_granules     = NEED_W'(offer_granule_span) + 1'b1;
  assign offer_skew     = (s_axi_araddr[3:2] != 2'b00);
  assign offer_need     = (s_axi_arburst != AXI_INCR) ? '0
                        : (offer_win_now == WIN_MEM) ? offer_granules + NEED_W'(offer_skew)
                            - NEED_W'(offer_single && (offer_low_now[3:2] < s_axi_araddr[3:2]))
                        : (offer_win_now == WIN_NONE) ? '0
                        : (offer_dws << 1) - offer_granules + NEED_W'(offer_skew);

  logic offer_single_q;

  always_ff @(posedge clk_i) begin
    offer_need_q   <= offer_need;
    offer_single_q <= offer_single;
  end

  `FRP_ASSERT(a_ar_need, check_need == offer_need_q)
  `FRP_ASSERT(a_ar_single, check_single == offer_single_q)
  // Only a burst that needs more than the fast path keeps free can be taken
  // without its ring space
  `FRP_ASSERT(a_ar_ring_fits, (ar_take && (32'(offer_need) <= ((offer_vc == VC0) ? FAST_VC0 : FAST_VC1)))
              |-> (room[offer_vc] >= $signed(ROOM_W'(offer_need))))
`endif
  `FRP_ASSERT(a_ar_room_kept, (room_q[VC0] <= room[VC0]) && (room_q[VC1] <= room[VC1]))
  `FRP_ASSERT(a_no_tlp_unmapped, tlp_go |-> !ar_vc_err)
  `FRP_ASSERT(a_burst_fits, burst_valid_o |-> burst_ready_i)
  `FRP_ASSERT(a_entry_fits, entry_valid_o |-> entry_ready_i)
  `FRP_ASSERT(a_tlp_in_page, tlp_go |-> ((13'(cur[11:0]) + 13'(piece_q.bytes)) <= 13'h1000))
  `FRP_ASSERT(a_tlp_mrrs, tlp_go |-> (32'(piece_q.bytes) <= (32'd128 << cfg_i.mrrs)))
  `FRP_ASSERT(a_piece_ahead, tag_req_o |-> (piece_q == cut_any(cur, ar_end, block_mask)))
  // Only a memory request uses the page, and a MEM_OFFSET write beside
  // another window's request is legal
  `FRP_ASSERT(a_page_ahead, (tag_req_o && is_mem) |-> (page_q == frp_ob_page_add(
      cur[AXI_ADDR_W-1:12], cfg_i.mem_offset[AXI_ADDR_W-1:12])))
  `FRP_ASSERT(a_np_quiet_down, !dl_up_i |-> !np_valid_o)

  `FRP_ASSERT(a_link_issue, (decode_valid && piece_valid_q) |-> (link_issue == link_ok))

  `FRP_COVER(cov_read_owed_limit, s_axi_arvalid && check_q && !fast
             && !frp_ob_at_least(AXI_ADDR_W'(check_owed_room_q), AXI_ADDR_W'(owed_q)))
  `FRP_COVER(cov_read_ring_wait, s_axi_arvalid && check_q && !fast
             && (check_room < $signed(ROOM_W'(check_need))))
  `FRP_COVER(cov_read_checked, ar_take && !fast)
  `FRP_COVER(cov_read_mem_3dw, tlp_go && is_mem && !addr64)
  `FRP_COVER(cov_read_mem_4dw, tlp_go && is_mem && addr64)
  `FRP_COVER(cov_read_io, tlp_go && (win_start == WIN_IO))
  `FRP_COVER(cov_read_cfg0, tlp_go && (win_start == WIN_CFG) && type0)
  `FRP_COVER(cov_read_cfg1, tlp_go && (win_start == WIN_CFG) && !type0)

endmodule
