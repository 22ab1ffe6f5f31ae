// =============================================================================
// frp_ob_tracker_table.sv : tracker entries, completion stage, timeout scan
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_table
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input frp_cfg_t              cfg_i,
    input logic                  clear_i,
    input logic                  contain_i,
    input logic     [TICK_W-1:0] tick_i,

    // tag allocation
    output logic   [      VCS-1:0] tag_avail_o,
    output logic   [TAG_IDX_W-1:0] tag_index_o,
    output logic   [          1:0] tag_gen_o,
    input  logic                   alloc_i,
    input  alloc_t                 alloc_info_i,

    // transmit queue events
    input  logic                 np_done_valid_i,
    input  logic [TAG_IDX_W-1:0] np_done_index_i,
    output logic                 np_cancel_valid_o,
    output logic [TAG_IDX_W-1:0] np_cancel_index_o,

    // completions
    input  logic                  cq_valid_i,
    output logic                  cq_ready_o,
    input  rx_cpl_t               cq_i,
    input  logic    [VCS-1:0][STAMP_W-1:0] p_retired_i,

    // ring chunks, in the ring of the completion's VC
    input  logic   [    VCS-1:0] chunk_full_i,
    output logic                 chunk_claim_o,
    output vc_e                  chunk_claim_vc_o,
    output vc_e                  chunk_vc_o,
    input  logic   [CHUNK_W-1:0] chunk_slot_i,
    output logic                 chunk_push_o,
    output chunk_t               chunk_o,
    output logic                 chunk_garbage_o,
    output logic                 chunk_link_o,
    output logic   [CHUNK_W-1:0] chunk_link_from_o,

    // outcomes towards the early completion check
    output tag_close_t tag_close_o,

    // read side lookup
    input  logic      [TAG_IDX_W-1:0] rd_index_i,
    output logic                      rd_done_o,
    output axi_resp_e                 rd_resp_o,
    output logic                      rd_ones_o,
    output logic                      rd_ordered_o,
    output logic      [  CHUNK_W-1:0] rd_chunk_head_o,
    output logic      [          7:0] rd_chunks_o,
    input  logic                      rd_taken_i,

    // write side lookup
    input  logic      [TAG_IDX_W-1:0] wr_index_i,
    output logic                      wr_done_o,
    output axi_resp_e                 wr_resp_o,
    input  logic                      wr_taken_i,

    output logic     idle_o,
    output logic     vc1_open_o,
    output hdr_log_t hdr_log_o,
    output err_vec_t err_o
);

  // ===========================================================================
  // Entry state
  // ===========================================================================

  logic      [TAGS-1:0]              busy_q;
  logic      [TAGS-1:0]              done_q;
  logic      [TAGS-1:0]              left_q;
  logic      [TAGS-1:0]              taken_q;
  logic      [TAGS-1:0]              quar_q;
  logic      [TAGS-1:0]              fail_q;
  logic      [TAGS-1:0]              ones_q;
  logic      [TAGS-1:0]              stamp_valid_q;
  logic      [TAGS-1:0]              ordered_q;
  logic      [TAGS-1:0][        1:0] gen_q;
  req_kind_e [TAGS-1:0]              kind_q;
  logic      [TAGS-1:0]              is_cfg_q;
  vc_e       [TAGS-1:0]              vc_q;
  logic      [TAGS-1:0][BYTES_W-1:0] remaining_q;
  logic      [TAGS-1:0][        6:0] next_la_q;
  logic      [TAGS-1:0][ TICK_W-1:0] tick_q;
  axi_resp_e [TAGS-1:0]              resp_q;
  logic      [TAGS-1:0][CHUNK_W-1:0] head_q;
  logic      [TAGS-1:0][CHUNK_W-1:0] tail_q;
  logic      [TAGS-1:0][        7:0] chunks_q;
  logic      [TAGS-1:0][STAMP_W-1:0] stamp_q;

  // ===========================================================================
  // Free list
  // ===========================================================================

  localparam int unsigned FREE_W = TAG_IDX_W + 2;

  logic [       TAG_IDX_W:0] fresh_q;
  logic                      fresh_avail;
  logic                      free_push;
  logic [        FREE_W-1:0] free_push_data;
  logic                      free_pop;
  logic                      free_out_valid;
  logic [        FREE_W-1:0] free_out_data;
  logic [$clog2(TAGS+1)-1:0] free_count;
  logic                      free_ready;

  logic tag_avail;

  assign fresh_avail = !fresh_q[TAG_IDX_W];
  assign tag_avail   = fresh_avail || free_out_valid;
  assign tag_index_o = fresh_avail ? fresh_q[TAG_IDX_W-1:0] : free_out_data[TAG_IDX_W-1:0];
  assign tag_gen_o   = fresh_avail ? 2'b01 : free_out_data[FREE_W-1:TAG_IDX_W];
  assign free_pop    = alloc_i && !fresh_avail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (clear_i) begin
      fresh_q <= '0;
    end else if (alloc_i && fresh_avail) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  frp_fifo #(
      .WIDTH(FREE_W),
      .DEPTH(TAGS)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (free_push),
      .in_ready_o (free_ready),
      .in_data_i  (free_push_data),
      .out_valid_o(free_out_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_out_data),
      .count_o    (free_count)
  );

  // ===========================================================================
  // Completion input register
  // ===========================================================================

  logic    cpl_valid_q;
  rx_cpl_t cpl_q;

  assign cq_ready_o = !chunk_full_i[cq_i.vc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else if (clear_i) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= cq_valid_i && cq_ready_o;
    end
  end

  // Sizes that depend on the header alone are formed before the input
  // register, so the completion stage starts its entry checks from flops.
  hdr_dw0_t                   in_dw0;
  hdr_cpl_dw1_t               in_dw1;
  hdr_cpl_dw2_t               in_dw2;
  logic                       in_has_data;
  logic         [DWCNT_W-1:0] in_len;
  logic         [BYTES_W-1:0] in_bcount;
  logic         [BYTES_W-1:0] in_avail;
  logic                       in_final;
  logic         [BYTES_W-1:0] in_bytes;
  logic         [        6:0] in_end_la;
  logic                       c_has_data_q;
  logic         [DWCNT_W-1:0] c_len_q;
  logic         [BYTES_W-1:0] c_bcount_q;
  logic                       c_final_q;
  logic         [        6:0] c_end_la_q;
  logic         [BYTES_W-1:0] c_bytes_q;
  logic                       c_len_match_q;

  assign in_dw0 = hdr_dw0_t'(frp_bswap(cq_i.hdr[0]));
  assign in_dw1 = hdr_cpl_dw1_t'(frp_bswap(cq_i.hdr[1]));
  assign in_dw2 = hdr_cpl_dw2_t'(frp_bswap(cq_i.hdr[2]));
  assign in_has_data = frp_fmt_has_data(in_dw0.fmt);
  assign in_len = (in_dw0.length == '0) ? DWCNT_W'(1024) : DWCNT_W'(in_dw0.length);
  assign in_bcount = (in_dw1.byte_count == '0) ? BYTES_W'(4096) : BYTES_W'(in_dw1.byte_count);
  assign in_avail = BYTES_W'({in_len, 2'b00}) - BYTES_W'(in_dw2.lower_addr[1:0]);
  assign in_final = (in_bcount <= in_avail);
  assign in_bytes = in_final ? in_bcount : in_avail;

  // The end offset is summed for both outcomes of the final compare, which
  // only selects, so no adder follows the compare from the port. Both sums
  // are kept as nets, because synthesis otherwise moves the select ahead of
  // a shared adder.
  (* keep *) logic [6:0] in_end_final;
  (* keep *) logic [6:0] in_end_avail;

  assign in_end_final = in_dw2.lower_addr + in_dw1.byte_count[6:0];
  assign in_end_avail = {in_dw2.lower_addr[6:2] + in_dw0.length[4:0], 2'b00};
  assign in_end_la    = in_final ? in_end_final : in_end_avail;

  // A completion with data claims its chunk slot as it is taken
  assign chunk_claim_o    = cq_valid_i && cq_ready_o && in_has_data;
  assign chunk_claim_vc_o = cq_i.vc;

  always_ff @(posedge clk_i) begin
    if (cq_valid_i && cq_ready_o) begin
      cpl_q <= cq_i;
      c_has_data_q <= in_has_data;
      c_len_q <= in_len;
      c_bcount_q <= in_bcount;
      c_final_q <= in_final;
      c_end_la_q <= in_end_la;
      c_bytes_q <= in_bytes;
      c_len_match_q <= ((BYTES_W'(in_dw2.lower_addr[1:0]) + in_bcount + BYTES_W'(3)) >> 2)
                       == BYTES_W'(in_len);
    end
  end

  // ===========================================================================
  // Completion stage
  // ===========================================================================

  hdr_dw0_t                     cpl_dw0;
  hdr_cpl_dw1_t                 cpl_dw1;
  hdr_cpl_dw2_t                 cpl_dw2;
  logic         [TAG_IDX_W-1:0] c_index;
  logic                         c_active;
  logic                         c_has_data;
  logic         [  DWCNT_W-1:0] c_len;
  logic         [  BYTES_W-1:0] c_bcount;
  logic                         c_final;
  logic         [          6:0] c_end_la;
  logic                         c_match;
  logic                         c_sc;
  logic                         c_ca;
  logic                         c_crs_cfg;
  logic                         c_ur;
  logic                         c_ok_shape;
  logic                         c_poisoned;
  logic                         c_write;
  logic                         c_append;
  logic                         c_outcome;
  axi_resp_e                    c_resp;
  logic                         c_ones;
  logic                         c_fail;
  logic                         c_unexpected;
  logic                         c_malformed;
  logic                         c_ur_ca;
  logic                         c_ro;

  assign cpl_dw0 = hdr_dw0_t'(frp_bswap(cpl_q.hdr[0]));
  assign cpl_dw1 = hdr_cpl_dw1_t'(frp_bswap(cpl_q.hdr[1]));
  assign cpl_dw2 = hdr_cpl_dw2_t'(frp_bswap(cpl_q.hdr[2]));
  assign c_index = cpl_dw2.tag;
  assign c_active = cpl_valid_q && !contain_i;
  assign c_has_data = c_has_data_q;
  assign c_len = c_len_q;
  assign c_bcount = c_bcount_q;
  assign c_final = c_final_q;
  assign c_end_la = c_end_la_q;
  assign c_ro = cfg_i.ro_en && cpl_dw0.attr[ATTR_RO];

  // Tag, generation and requester ID
  assign c_match = busy_q[c_index] && !done_q[c_index]
                && ({cpl_dw0.tag9, cpl_dw0.tag8} == (cfg_i.tag10_en ? gen_q[c_index] : 2'b00))
                && (cpl_dw2.requester_id == cfg_i.root_id);

  // Status classes. A reserved status, or CRS on a request other than
  // configuration, is handled as UR.
  assign c_sc = (cpl_dw1.status == CPL_SC);
  assign c_ca = (cpl_dw1.status == CPL_CA);
  assign c_crs_cfg = (cpl_dw1.status == CPL_CRS) && is_cfg_q[c_index];
  assign c_ur = !c_sc && !c_ca && !c_crs_cfg;
  assign c_write = (kind_q[c_index] == KIND_DW_WR);

  // Byte count, lower address and length against the entry
  always_comb begin
    c_ok_shape = 1'b0;
    unique case (kind_q[c_index])
      KIND_MEM_RD: begin
        c_ok_shape = c_has_data
                  && (c_bcount == remaining_q[c_index])
                  && (cpl_dw2.lower_addr == next_la_q[c_index])
                  && (c_final ? c_len_match_q : (c_end_la[5:0] == 6'h00));
      end
      KIND_DW_RD: c_ok_shape = c_has_data && (c_len == DWCNT_W'(1));
      KIND_DW_WR: c_ok_shape = !c_has_data;
      default:    c_ok_shape = 1'b0;
    endcase
  end

  assign c_poisoned = c_has_data && cpl_dw0.ep;

  // Outcome of the completion
  always_comb begin
    c_append    = 1'b0;
    c_outcome   = 1'b0;
    c_resp      = AXI_OKAY;
    c_ones      = 1'b0;
    c_fail      = fail_q[c_index];
    c_malformed = 1'b0;
    c_ur_ca     = 1'b0;
    if (c_sc) begin
      if (!c_ok_shape) begin
        // The early check has already taken this completion off what the
        // read owes, so no later completion can complete it. End it now.
        c_malformed = 1'b1;
        c_outcome   = 1'b1;
        c_resp      = AXI_SLVERR;
      end else begin
        c_fail    = fail_q[c_index] || c_poisoned;
        c_append  = !c_write && !c_fail;
        c_outcome = c_write || (kind_q[c_index] == KIND_DW_RD) || c_final;
        c_resp    = c_fail ? AXI_SLVERR : AXI_OKAY;
      end
    end else if (c_crs_cfg) begin
      c_outcome = 1'b1;
      c_ones    = (kind_q[c_index] == KIND_DW_RD) && cfg_i.cfg_ur_ones;
      c_resp    = c_ones ? AXI_OKAY : AXI_SLVERR;
    end else begin
      c_outcome = 1'b1;
      c_ur_ca   = 1'b1;
      c_ones    = c_ur && is_cfg_q[c_index] && (kind_q[c_index] == KIND_DW_RD)
               && cfg_i.cfg_ur_ones;
      c_resp    = c_ones ? AXI_OKAY : (c_ca ? AXI_SLVERR : AXI_DECERR);
    end
  end

  assign c_unexpected = !c_match;

  logic c_we;
  assign c_we              = c_active && c_match;

  // Ring chunk for the data of every completion taken. Its space was
  // reserved by its read and passed the early check, so nothing is charged.
  assign chunk_push_o      = c_active && c_has_data;
  assign chunk_vc_o        = cpl_q.vc;
  assign chunk_o.granule   = cpl_q.granule;
  assign chunk_o.dw_count  = c_len;
  assign chunk_garbage_o   = !(c_we && c_append);
  assign chunk_link_o      = c_active && c_we && c_append && (chunks_q[c_index] != '0);
  assign chunk_link_from_o = tail_q[c_index];

  // ===========================================================================
  // Timeout and quarantine scan
  // ===========================================================================

  // The scan never waits, so it visits every entry once in TAGS cycles. When
  // the completion stage works on the entry under the scan, the completion is
  // applied first: its outcome stands, and otherwise the timeout is taken in
  // the same cycle.
  logic [TAG_IDX_W-1:0] scan_q;
  logic [   TICK_W-1:0] s_elapsed;
  logic                 s_expire;
  logic                 s_cpl_outcome;
  logic                 s_timeout;
  logic                 s_enter_quar;
  logic                 s_free;
  logic                 s_ordered;
  logic [  STAMP_W-1:0] s_stamp_diff;

  // The tick of the entry under the scan is read a cycle ahead into a
  // register, with the tick of an entry allocated in that cycle taken
  // directly. The subtract and the compares are prefix trees. Together
  // these keep the scan to the free list count within the cycle.
  logic [TAG_IDX_W-1:0] scan_next;
  (* keep *) logic [TICK_W-1:0] scan_tick_q;
  logic [         31:0] s_elapsed_wide;
  logic                 s_timeout_due;
  logic                 s_quar_due;

  assign scan_next = clear_i ? '0 : scan_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_tick_q <= '0;
    end else if (alloc_i && (tag_index_o == scan_next)) begin
      scan_tick_q <= alloc_info_i.tick;
    end else begin
      scan_tick_q <= tick_q[scan_next];
    end
  end

  assign s_elapsed_wide = frp_ob_offset(32'(tick_i), 32'(scan_tick_q));
  assign s_elapsed      = s_elapsed_wide[TICK_W-1:0];
  assign s_timeout_due  = frp_ob_at_least(AXI_ADDR_W'(s_elapsed), AXI_ADDR_W'(cfg_i.cpl_timeout));
  assign s_quar_due     = frp_ob_at_least(AXI_ADDR_W'(s_elapsed), AXI_ADDR_W'(cfg_i.quarantine));

  assign s_expire     = busy_q[scan_q] && !done_q[scan_q]
                     && (contain_i || ((cfg_i.cpl_timeout != '0) && s_timeout_due));
  assign s_cpl_outcome = c_we && c_outcome && (c_index == scan_q);
  assign s_timeout = s_expire && !s_cpl_outcome;
  assign s_enter_quar = busy_q[scan_q] && done_q[scan_q] && left_q[scan_q]
                     && taken_q[scan_q] && !quar_q[scan_q] && (cfg_i.quarantine != '0);
  assign s_free       = busy_q[scan_q] && done_q[scan_q] && left_q[scan_q]
                     && taken_q[scan_q]
                     && (quar_q[scan_q] ? s_quar_due
                                        : (cfg_i.quarantine == '0));
  assign s_stamp_diff = p_retired_i[vc_q[scan_q]] - stamp_q[scan_q];
  assign s_ordered = stamp_valid_q[scan_q] && !s_stamp_diff[STAMP_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
    end else if (clear_i) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
    end
  end

  assign free_push      = s_free;
  assign free_push_data = {(gen_q[scan_q] == 2'b11) ? 2'b01 : gen_q[scan_q] + 2'b01, scan_q};

  // Cancel a request that timed out before it left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_cancel_valid_o <= 1'b0;
      np_cancel_index_o <= '0;
    end else if (clear_i) begin
      np_cancel_valid_o <= 1'b0;
      np_cancel_index_o <= '0;
    end else begin
      np_cancel_valid_o <= s_timeout && !contain_i && !left_q[scan_q];
      np_cancel_index_o <= scan_q;
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [TAG_IDX_W-1:0] alloc_index;
  logic [          1:0] alloc_gen;

  // A completion's order is taken as it enters, while its stamp is at most
  // STAMP_AGE behind the retired count, and is then kept in ordered_q. A stamp
  // still ahead is caught by the scan before the count can pass it by half
  // the stamp range.
  logic [STAMP_W-1:0] c_stamp_gap;
  logic               c_stamp_ordered;

  assign c_stamp_gap     = p_retired_i[cpl_q.vc] - cpl_q.stamp;
  assign c_stamp_ordered = !c_stamp_gap[STAMP_W-1];

  assign alloc_index = tag_index_o;
  assign alloc_gen   = tag_gen_o;

  for (genvar i = 0; i < TAGS; i++) begin : g_entry
    logic alloc_hit;
    logic c_hit;
    logic s_hit;
    logic done_hit;
    logic taken_hit;

    assign alloc_hit = alloc_i && (alloc_index == TAG_IDX_W'(i));
    assign c_hit = c_we && (c_index == TAG_IDX_W'(i));
    assign s_hit = (scan_q == TAG_IDX_W'(i));
    assign done_hit = np_done_valid_i && (np_done_index_i == TAG_IDX_W'(i));
    assign taken_hit = (rd_taken_i && (rd_index_i == TAG_IDX_W'(i)))
                    || (wr_taken_i && (wr_index_i == TAG_IDX_W'(i)));

    // Control flags
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[i]        <= 1'b0;
        done_q[i]        <= 1'b0;
        left_q[i]        <= 1'b0;
        taken_q[i]       <= 1'b0;
        quar_q[i]        <= 1'b0;
        fail_q[i]        <= 1'b0;
        ones_q[i]        <= 1'b0;
        stamp_valid_q[i] <= 1'b0;
        ordered_q[i]     <= 1'b0;
        gen_q[i]         <= 2'b00;
        kind_q[i]        <= KIND_MEM_RD;
        vc_q[i]          <= VC0;
        is_cfg_q[i]      <= 1'b0;
        resp_q[i]        <= AXI_OKAY;
        chunks_q[i]      <= '0;
        remaining_q[i]   <= '0;
        next_la_q[i]     <= '0;
        tick_q[i]        <= '0;
      end else if (clear_i) begin
        busy_q[i]        <= 1'b0;
        done_q[i]        <= 1'b0;
        left_q[i]        <= 1'b0;
        taken_q[i]       <= 1'b0;
        quar_q[i]        <= 1'b0;
        fail_q[i]        <= 1'b0;
        ones_q[i]        <= 1'b0;
        stamp_valid_q[i] <= 1'b0;
        ordered_q[i]     <= 1'b0;
        gen_q[i]         <= 2'b00;
        chunks_q[i]      <= '0;
      end else if (alloc_hit) begin
        busy_q[i]        <= 1'b1;
        done_q[i]        <= 1'b0;
        left_q[i]        <= 1'b0;
        taken_q[i]       <= 1'b0;
        quar_q[i]        <= 1'b0;
        fail_q[i]        <= 1'b0;
        ones_q[i]        <= 1'b0;
        stamp_valid_q[i] <= 1'b0;
        ordered_q[i]     <= 1'b0;
        gen_q[i]         <= alloc_gen;
        kind_q[i]        <= alloc_info_i.kind;
        vc_q[i]          <= alloc_info_i.vc;
        is_cfg_q[i]      <= alloc_info_i.is_cfg;
        resp_q[i]        <= AXI_OKAY;
        chunks_q[i]      <= '0;
        remaining_q[i]   <= alloc_info_i.bytes;
        next_la_q[i]     <= alloc_info_i.lower_addr;
        tick_q[i]        <= alloc_info_i.tick;
      end else begin
        if (done_hit) begin
          left_q[i] <= 1'b1;
        end
        if (taken_hit) begin
          taken_q[i] <= 1'b1;
        end

        // Scan first, so that the completion's writes below take precedence
        if (s_hit) begin
          if (s_expire) begin
            done_q[i] <= 1'b1;
            resp_q[i] <= AXI_SLVERR;
          end
          if (s_ordered) begin
            ordered_q[i] <= 1'b1;
          end
          if (s_enter_quar) begin
            quar_q[i] <= 1'b1;
            tick_q[i] <= tick_i;
          end
          if (s_free) begin
            busy_q[i] <= 1'b0;
          end
        end

        if (c_hit) begin
          fail_q[i]      <= c_fail;
          remaining_q[i] <= remaining_q[i] - c_bytes_q;
          next_la_q[i]   <= c_end_la;
          if (c_append) begin
            chunks_q[i] <= chunks_q[i] + 1'b1;
            if (!c_ro) begin
              stamp_valid_q[i] <= 1'b1;
              ordered_q[i]     <= c_stamp_ordered;
            end
          end
          if (c_outcome) begin
            done_q[i] <= 1'b1;
            resp_q[i] <= c_resp;
            ones_q[i] <= c_ones;
          end
        end
      end
    end

    // Chunk list and ordering stamp
    always_ff @(posedge clk_i) begin
      if (c_hit && c_append) begin
        tail_q[i] <= chunk_slot_i;
        if (chunks_q[i] == '0) begin
          head_q[i] <= chunk_slot_i;
        end
        if (!c_ro) begin
          stamp_q[i] <= cpl_q.stamp;
        end
      end
    end
  end

  // Every outcome closes the entry at the early check, which returns the
  // ring space its read still holds
  logic [TAG_CLOSES-1:0]                close_valid_q;
  logic [TAG_CLOSES-1:0][TAG_IDX_W-1:0] close_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= '0;
    end else if (clear_i) begin
      close_valid_q <= '0;
    end else begin
      close_valid_q <= {s_timeout, c_we && c_outcome};
    end
  end

  always_ff @(posedge clk_i) begin
    close_index_q <= {scan_q, c_index};
  end

  assign tag_close_o.valid = close_valid_q;
  assign tag_close_o.index = close_index_q;

  // ===========================================================================
  // Lookups
  // ===========================================================================

  logic [STAMP_W-1:0] rd_stamp_diff;

  assign rd_stamp_diff = p_retired_i[vc_q[rd_index_i]] - stamp_q[rd_index_i];
  assign rd_done_o = done_q[rd_index_i] || contain_i;
  assign rd_resp_o = contain_i ? AXI_SLVERR : resp_q[rd_index_i];
  assign rd_ones_o = ones_q[rd_index_i];
  assign rd_ordered_o    = !stamp_valid_q[rd_index_i] || ordered_q[rd_index_i]
                        || !rd_stamp_diff[STAMP_W-1];
  assign rd_chunk_head_o = head_q[rd_index_i];
  assign rd_chunks_o = chunks_q[rd_index_i];
  assign wr_done_o = done_q[wr_index_i] || contain_i;
  assign wr_resp_o = contain_i ? AXI_SLVERR : resp_q[wr_index_i];

  assign idle_o = ((busy_q & ~done_q) == '0) && !cpl_valid_q;

  // VC1 entries still waiting for their outcome
  always_comb begin
    vc1_open_o = 1'b0;
    for (int i = 0; i < TAGS; i++) begin
      vc1_open_o |= busy_q[i] && !done_q[i] && (vc_q[i] == VC1);
    end
  end

  // ===========================================================================
  // Entry share of VC0
  // ===========================================================================

  // While VC1 is enabled, VC0 holds at most TAGS less the VC1 share of the
  // entries, counted from allocation until the index is freed. The free is
  // counted one cycle late, which keeps the count off the scan path and only
  // holds VC0 back for that cycle.
  localparam int unsigned COUNT_W = TAG_IDX_W + 1;

  logic [COUNT_W-1:0] vc0_held_q;
  logic [COUNT_W-1:0] vc0_held_d;
  logic [COUNT_W-1:0] vc0_limit_q;
  logic               vc0_room_q;
  logic               vc0_free_q;
  logic               vc1_en_q;

  always_comb begin
    vc0_held_d = vc0_held_q;
    if (alloc_i && (alloc_info_i.vc == VC0)) begin
      vc0_held_d = vc0_held_d + 1'b1;
    end
    if (vc0_free_q) begin
      vc0_held_d = vc0_held_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc0_held_q  <= '0;
      vc0_free_q  <= 1'b0;
      vc0_limit_q <= COUNT_W'(TAGS);
      vc0_room_q  <= 1'b1;
      vc1_en_q    <= 1'b0;
    end else if (clear_i) begin
      vc0_held_q  <= '0;
      vc0_free_q  <= 1'b0;
      vc0_room_q  <= 1'b1;
    end else begin
      vc0_held_q  <= vc0_held_d;
      vc0_free_q  <= s_free && (vc_q[scan_q] == VC0);
      vc0_limit_q <= (cfg_i.vc.vc1_entries >= SHARE_W'(TAGS)) ? '0
                   : COUNT_W'(TAGS) - COUNT_W'(cfg_i.vc.vc1_entries);
      vc0_room_q  <= vc0_held_d < vc0_limit_q;
      vc1_en_q    <= cfg_i.vc.vc1_en;
    end
  end

  assign tag_avail_o[VC0] = tag_avail && (!vc1_en_q || vc0_room_q);
  assign tag_avail_o[VC1] = tag_avail;

  logic fields_unused;

  assign fields_unused = ^{cfg_i, alloc_info_i.dw_count, alloc_info_i.resv, cpl_dw0, cpl_dw1, cpl_dw2,
                          in_dw0, in_dw1, in_dw2, s_elapsed_wide[31:TICK_W]};

  // ===========================================================================
  // Errors and header log
  // ===========================================================================

  logic     log_valid_q;
  err_e     log_err_q;
  tlp_hdr_t log_hdr_q;

  assign hdr_log_o.valid = log_valid_q;
  assign hdr_log_o.err   = log_err_q;
  assign hdr_log_o.hdr   = log_hdr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o       <= '0;
      log_valid_q <= 1'b0;
      log_err_q   <= ERR_UNEXP_CPL;
    end else begin
      err_o <= '0;
      err_o[ERR_UNEXP_CPL] <= c_active && c_unexpected;
      err_o[ERR_MALFORMED] <= c_active && c_match && c_malformed;
      err_o[ERR_POISONED] <= c_we && c_sc && !c_malformed && c_poisoned;
      err_o[ERR_CPL_UR_CA] <= c_we && c_ur_ca;
      err_o[ERR_CPL_TIMEOUT] <= s_timeout && !contain_i;
      log_valid_q <= c_active && (c_unexpected || c_malformed || (c_we && c_sc && c_poisoned));
      log_err_q <= c_unexpected ? ERR_UNEXP_CPL : c_malformed ? ERR_MALFORMED : ERR_POISONED;
    end
  end

  always_ff @(posedge clk_i) begin
    log_hdr_q <= cpl_q.hdr;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic c_outcome_we;
  logic s_outcome_we;

  assign c_outcome_we = c_we && c_outcome;
  assign s_outcome_we = s_timeout;

  `FRP_ASSERT(a_one_outcome_per_cycle, !(c_outcome_we && s_outcome_we && (c_index == scan_q)))
  `FRP_ASSERT(a_outcome_once_cpl, c_outcome_we |-> !done_q[c_index])
  `FRP_ASSERT(a_outcome_once_scan, s_outcome_we |-> !done_q[scan_q])
  `FRP_ASSERT(a_alloc_free, alloc_i |-> (tag_avail && !busy_q[alloc_index]))
  `FRP_ASSERT(a_scan_tick_ahead, scan_tick_q == tick_q[scan_q])
  `FRP_ASSERT(a_done_live,
              np_done_valid_i |-> (busy_q[np_done_index_i] && !left_q[np_done_index_i]))
  `FRP_ASSERT(a_free_fits, free_push |-> free_ready)
  `FRP_ASSERT(a_free_count, 32'(free_count) <= 32'(fresh_q))
  `FRP_ASSERT(a_gen_nonzero, (alloc_i && cfg_i.tag10_en) |-> (alloc_gen != 2'b00))
  `FRP_ASSERT_KNOWN(a_cq_known, cq_valid_i)

  // The early check drops a completion on another VC than its request's
  `FRP_ASSERT(a_cpl_vc, (c_active && c_match) |-> (cpl_q.vc == vc_q[c_index]))
  // VC0 is admitted within its share while VC1 is enabled
  `FRP_ASSERT(a_vc0_entry_share, (alloc_i && (alloc_info_i.vc == VC0) && vc1_en_q)
              |-> (vc0_held_q < $past(vc0_limit_q)))
  `FRP_ASSERT(a_vc0_held, 32'(vc0_held_q) <= TAGS)

  // A read found ordered stays ordered until its entry takes a new stamp
  logic rd_restamp;

  assign rd_restamp = c_we && c_append && !c_ro && (c_index == rd_index_i);

  `FRP_ASSERT(a_rd_stays_ordered,
              (rd_ordered_o && !rd_restamp && !clear_i && !contain_i && busy_q[rd_index_i])
              |=> (rd_ordered_o || $changed(rd_index_i) || !busy_q[rd_index_i]))
  `FRP_ASSERT(a_ordered_needs_stamp, (ordered_q & ~stamp_valid_q) == '0)

  // Completion stage on the entry under the scan, with its timeout due
  logic s_meet;
  logic c_split;

  assign s_meet  = c_we && (c_index == scan_q) && s_expire;
  assign c_split = (chunks_q[c_index] != '0) || fail_q[c_index];

  `FRP_COVER(cov_all_tags_busy, &busy_q)
  `FRP_COVER(cov_cpl_meets_timeout, s_meet)
  `FRP_COVER(cov_poisoned_last_at_timeout,
             s_meet && c_sc && !c_malformed && c_poisoned && c_final && c_split)
  // The receive buffers move a waiting head's stamp forward once it is aged,
  // so only the header and granule must hold
  `FRP_ASSERT_HANDSHAKE(a_cq_hs, cq_valid_i, cq_ready_o, {cq_i.hdr, cq_i.granule})

endmodule
