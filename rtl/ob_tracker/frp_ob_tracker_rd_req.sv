// =============================================================================
// frp_ob_tracker_rd_req.sv : AXI read decode, split and issue
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_rd_req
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

    // AXI read address
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // tags and ring space
    input  logic                        tag_avail_i,
    input  logic        [TAG_IDX_W-1:0] tag_index_i,
    input  logic        [          1:0] tag_gen_i,
    output logic                        tag_req_o,
    input  logic                        tag_grant_i,
    output alloc_t                      alloc_info_o,
    input  logic signed [ CREDIT_W-1:0] credit_i,
    output logic                        admit_o,
    output logic        [   RESV_W-1:0] admit_granules_o,
    input  logic                        r_beat_i,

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

    output logic idle_o
);

  // ===========================================================================
  // Windows
  // ===========================================================================

  windows_t windows;

  assign windows.mem_base = cfg_i.mem_base;
  assign windows.mem_limit = cfg_i.mem_limit;
  assign windows.io_base = cfg_i.io_base;
  assign windows.io_limit = cfg_i.io_limit;
  assign windows.ecam_base = cfg_i.ecam_base;
  assign windows.ecam_end = cfg_i.ecam_base + {{(AXI_ADDR_W - 28) {1'b0}}, cfg_i.ecam_buses, 20'h0};

  // ===========================================================================
  // AR register
  // ===========================================================================

  logic                         ar_valid_q;
  logic [         AXI_ID_W-1:0] ar_id_q;
  logic [       AXI_ADDR_W-1:0] ar_addr_q;
  logic [           SPAN_W-1:0] ar_low_q;
  logic [AXI_ADDR_W-SPAN_W-1:0] ar_high_q;
  logic                         ar_end_ok_q;
  logic [             SPAN_W:0] ar_low_next;
  logic [       AXI_ADDR_W-1:0] ar_end;
  logic [                  7:0] ar_len_q;
  logic [                  2:0] ar_size_q;
  logic                         ar_incr_q;
  logic [           TICK_W-1:0] ar_tick_q;
  win_e                         ar_win_q;
  logic [      AXI_ADDR_W-13:0] cur_page_q;
  logic [      AXI_ADDR_W-13:0] page_cur;
  logic                         ar_take;
  logic                         burst_done;

  assign ar_low_next = frp_ob_burst_low(s_axi_araddr[SPAN_W-1:0], s_axi_arlen, s_axi_arsize);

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

  assign s_axi_arready = live_q && (!ar_valid_q || burst_done);
  assign ar_take       = s_axi_arvalid && s_axi_arready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (clear_i) begin
      ar_valid_q <= 1'b0;
    end else if (ar_take) begin
      ar_valid_q <= 1'b1;
    end else if (burst_done) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_id_q   <= s_axi_arid;
      ar_addr_q <= s_axi_araddr;
      ar_win_q  <= frp_ob_window(windows, s_axi_araddr);
      ar_low_q  <= ar_low_next[SPAN_W-1:0];
      ar_len_q  <= s_axi_arlen;
      ar_size_q <= s_axi_arsize;
      ar_incr_q <= (s_axi_arburst == AXI_INCR);
      ar_tick_q <= tick_i;
    end
  end

  // Last byte of the burst. Only its low bits are summed from the AXI
  // inputs. A carry out of them means the burst crosses a 64 KiB boundary,
  // which AXI does not allow, and the decode then waits one cycle while the
  // upper bits are stepped from registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_end_ok_q <= 1'b1;
    end else if (clear_i) begin
      ar_end_ok_q <= 1'b1;
    end else if (ar_take) begin
      ar_end_ok_q <= !ar_low_next[SPAN_W];
    end else begin
      ar_end_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_high_q <= s_axi_araddr[AXI_ADDR_W-1:SPAN_W];
    end else if (!ar_end_ok_q) begin
      ar_high_q <= ar_high_q + 1'b1;
    end
  end

  assign ar_end = {ar_high_q, ar_low_q};

  // ===========================================================================
  // Decode
  // ===========================================================================

  win_e                       win_start;
  win_e                       win_end;
  logic                       link_ok;
  axi_resp_e                  imm_resp;
  logic      [    OWED_W-1:0] owed_q;
  logic                       owed_ok;
  logic                       first_q;
  logic      [AXI_ADDR_W-1:0] cur_q;
  logic      [AXI_ADDR_W-1:0] cur;

  // The start window is decoded from the AXI inputs into the AR register
  assign win_start = ar_win_q;
  assign win_end = frp_ob_window(windows, ar_end);
  assign link_ok   = dl_up_i && !contain_i && ar_incr_q && (win_start != WIN_NONE)
                  && (win_start == win_end);
  assign imm_resp = (!dl_up_i || contain_i || !ar_incr_q) ? AXI_SLVERR : AXI_DECERR;
  assign owed_ok = (32'(owed_q) + 32'(ar_len_q) + 32'd1) <= R_BEATS_MAX;
  assign cur = first_q ? ar_addr_q : cur_q;

  // ===========================================================================
  // Split
  // ===========================================================================

  logic [          11:0] block_mask;
  logic                  same_block;
  logic [AXI_ADDR_W-1:0] tlp_end;
  logic [   DWCNT_W-1:0] dw_count;
  logic [   BYTES_W-1:0] tlp_bytes;
  logic [    RESV_W-1:0] worst;
  logic                  last_tlp;
  logic [           3:0] first_be;
  logic [           3:0] last_be;
  logic                  is_mem;

  // Reads larger than MRRS are cut on MRRS-aligned addresses, which also
  // keeps every request inside one 4 KiB page.
  assign is_mem = (win_start == WIN_MEM);
  assign block_mask = !is_mem ? 12'h003 :
                      (cfg_i.mrrs >= 3'd5) ? 12'hFFF : 12'((128 << cfg_i.mrrs) - 1);
  assign same_block = ((ar_end ^ cur) & ~AXI_ADDR_W'(block_mask)) == '0;
  assign tlp_end = same_block ? ar_end : (cur | AXI_ADDR_W'(block_mask));
  assign last_tlp = same_block;
  assign dw_count = DWCNT_W'(tlp_end[11:2] - cur[11:2]) + 1'b1;
  assign tlp_bytes = BYTES_W'(tlp_end[11:0] - cur[11:0]) + 1'b1;
  // Completions after the first start on RCB boundaries, so only a first
  // completion that starts inside a granule costs one granule more
  assign worst = RESV_W'((dw_count + DWCNT_W'(GRAN_DWS - 1)) >> 2) + RESV_W'(cur[3:2] != 2'b00);
  assign first_be = (dw_count == DWCNT_W'(1)) ? (frp_ob_first_be(
      cur[1:0]
  ) & frp_ob_last_be(
      tlp_end[1:0]
  )) : frp_ob_first_be(
      cur[1:0]
  );
  assign last_be = (dw_count == DWCNT_W'(1)) ? 4'b0000 : frp_ob_last_be(tlp_end[1:0]);

  // ===========================================================================
  // Header
  // ===========================================================================

  logic         [AXI_ADDR_W-1:0] pcie_addr;
  logic                          addr64;
  logic         [          31:0] io_addr;
  logic         [          27:0] ecam_off;
  hdr_cfg_dw2_t                  cfg_dw2;
  logic         [           1:0] gen;
  tlp_hdr_t                      hdr;

  // The memory window offset is taken in 4 KiB units so that page and
  // MRRS boundaries are the same on both sides.
  // The PCIe page of the first TLP is summed from the AR register. Later
  // TLPs take it from a register that steps when a TLP crosses 4 KiB, so
  // the first-TLP select is not in front of the adder.
  assign page_cur = first_q ? frp_ob_page_add(
      ar_addr_q[AXI_ADDR_W-1:12], cfg_i.mem_offset[AXI_ADDR_W-1:12]
  ) : cur_page_q;
  assign pcie_addr = {page_cur, cur[11:0]};
  assign addr64 = (pcie_addr[AXI_ADDR_W-1:32] != '0);
  assign io_addr = cur[31:0] - cfg_i.io_base[31:0];
  assign ecam_off = cur[27:0] - cfg_i.ecam_base[27:0];
  assign gen = cfg_i.tag10_en ? tag_gen_i : 2'b00;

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
    hdr[1] = frp_ob_dw1(cfg_i.root_id, tag_index_i, last_be, first_be);
    unique case (win_start)
      WIN_IO: begin
        hdr[0] = frp_ob_dw0(FMT_3DW, TYPE_IO, gen, LEN_W'(1));
        hdr[2] = frp_bswap({io_addr[31:2], 2'b00});
      end
      WIN_CFG: begin
        hdr[0] = frp_ob_dw0(FMT_3DW, (ecam_off[27:20] == cfg_i.secondary_bus) ? TYPE_CFG0 :
                            TYPE_CFG1, gen, LEN_W'(1));
        hdr[2] = frp_bswap(cfg_dw2);
      end
      default: begin
        if (addr64) begin
          hdr[0] = frp_ob_dw0(FMT_4DW, TYPE_MEM, gen, dw_count[LEN_W-1:0]);
          hdr[2] = frp_bswap(pcie_addr[63:32]);
          hdr[3] = frp_bswap({pcie_addr[31:2], 2'b00});
        end else begin
          hdr[0] = frp_ob_dw0(FMT_3DW, TYPE_MEM, gen, dw_count[LEN_W-1:0]);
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
  logic decode_valid;

  assign need_burst = first_q;
  assign credit_ok = (credit_i >= $signed(CREDIT_W'(worst)));

  assign decode_valid = ar_valid_q && ar_end_ok_q;

  // Error burst with no entries
  assign imm_go = decode_valid && first_q && !link_ok && burst_ready_i && owed_ok;
  // Link lost after part of a burst was issued: close its entry list
  assign cut_go = decode_valid && !first_q && (!dl_up_i || contain_i) && entry_ready_i;
  assign tag_req_o = decode_valid && link_ok && out_ready && entry_ready_i && credit_ok
                  && tag_avail_i && (!need_burst || (burst_ready_i && owed_ok));
  assign tlp_go = tag_req_o && tag_grant_i;

  assign burst_done = imm_go || cut_go || (tlp_go && last_tlp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      cur_q   <= '0;
    end else if (clear_i) begin
      first_q <= 1'b1;
      cur_q   <= '0;
    end else if (burst_done) begin
      first_q <= 1'b1;
    end else if (tlp_go) begin
      // Not the last TLP, so it ends at the block boundary
      first_q <= 1'b0;
      cur_q   <= frp_ob_increment(cur | AXI_ADDR_W'(block_mask));
    end
  end

  always_ff @(posedge clk_i) begin
    if (tlp_go) begin
      cur_page_q <= frp_ob_page_add(page_cur, PAGE_W'(&(cur[11:0] | block_mask)));
    end
  end

  // Beats owed on R by admitted bursts
  logic burst_push;

  assign burst_push = imm_go || (tlp_go && need_burst);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (clear_i) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (burst_push ? OWED_W'(ar_len_q) + 1'b1 : '0) - OWED_W'(r_beat_i);
    end
  end

  // Burst record
  assign burst_valid_o           = burst_push;
  assign burst_o.id              = ar_id_q;
  assign burst_o.size            = ar_size_q;
  assign burst_o.addr            = ar_addr_q[LINE_W-1:0];
  assign burst_o.len             = ar_len_q;
  assign burst_o.lines           = 9'(ar_end[15:LINE_W] - ar_addr_q[15:LINE_W]) + 1'b1;
  assign burst_o.link            = link_ok;
  assign burst_o.resp            = imm_resp;

  // Entry list
  assign entry_valid_o           = tlp_go || cut_go;
  assign entry_o.index           = tag_index_i;
  assign entry_o.last            = cut_go || last_tlp;
  assign entry_o.cut             = cut_go;

  // Entry fields and ring reservation
  assign alloc_info_o.kind       = is_mem ? KIND_MEM_RD : KIND_DW_RD;
  assign alloc_info_o.is_cfg     = (win_start == WIN_CFG);
  assign alloc_info_o.bytes      = tlp_bytes;
  assign alloc_info_o.lower_addr = cur[6:0];
  assign alloc_info_o.resv       = worst;
  assign alloc_info_o.tick       = ar_tick_q;
  assign alloc_info_o.dw_count   = dw_count;
  assign admit_o                 = tlp_go;
  assign admit_granules_o        = worst;

  // Request output
  logic    [1:0] np_count_unused;
  logic          addr_unused;
  tx_req_t       np_in;

  assign np_in.hdr     = hdr;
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
      .out_valid_o(np_valid_o),
      .out_ready_i(np_ready_i),
      .out_data_o (np_o),
      .count_o    (np_count_unused)
  );

  assign addr_unused = ^{pcie_addr[1:0], io_addr[1:0], ecam_off[1:0], cfg_i};
  assign idle_o      = !ar_valid_q && !np_valid_o;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_ar_hs, s_axi_arvalid, s_axi_arready, {
                        s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst})
  `FRP_ASSERT_KNOWN(a_ar_valid_known, s_axi_arvalid)
  `FRP_ASSERT(a_owed_limit, owed_q <= OWED_W'(R_BEATS_MAX))
  `FRP_ASSERT(a_burst_fits, burst_valid_o |-> burst_ready_i)
  `FRP_ASSERT(a_entry_fits, entry_valid_o |-> entry_ready_i)
  `FRP_ASSERT(a_tlp_in_page, tlp_go |-> (tlp_end[AXI_ADDR_W-1:12] == cur[AXI_ADDR_W-1:12]))
  `FRP_ASSERT(a_tlp_mrrs, tlp_go |-> (32'(tlp_bytes) <= (32'd128 << cfg_i.mrrs)))

endmodule
