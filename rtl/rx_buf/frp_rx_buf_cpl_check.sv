// =============================================================================
// frp_rx_buf_cpl_check.sv : completion tag check before the ring commit
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_cpl_check
  import frp_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        block_i,
    input  logic                        tag10_i,
    input  logic         [        15:0] root_id_i,
    input  vc_cfg_t                     vc_cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the end markers and headers, and the flags of the check, are read
    input  rx_tlp_beat_t                rx_tlp_i,
    input  rx_chk_beat_t                rx_chk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_open_t                   tag_open_i,
    input  tag_close_t                  tag_close_i,
    input  logic         [RX_SLOTS-1:0][HDR_W-1:0] beat_hdr_i,
    output logic         [VCS-1:0][RX_SLOTS-1:0] pass_o,
    output logic         [VCS-1:0][CPL_GRAN_W:0] resv_return_o,
    output cpl_stray_t                  stray_count_o,
    output hdr_log_t                    stray_log_o
);

  localparam int unsigned DWS_W = CPL_DWS_W;
  localparam int unsigned GRAN_W = CPL_GRAN_W;
  localparam int unsigned TOT_DWS_W = DWS_W + 3;
  localparam int unsigned TOT_GRAN_W = GRAN_W + 3;
  localparam int unsigned SUBSETS = 1 << (RX_SLOTS - 1);
  localparam int unsigned AHEAD_W = RX_SLOTS - 1;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // One record per tag index, opened when the tracker issues a request and
  // closed when the tracker reaches its outcome. The DWs and granules still
  // owed fall as completions pass here, ahead of the tracker's own stage.
  logic [      TAGS-1:0]                open_q;
  logic [      TAGS-1:0][          1:0] gen_q;
  logic [      TAGS-1:0][    DWS_W-1:0] dws_q;
  logic [      TAGS-1:0][   GRAN_W-1:0] gran_q;
  vc_e  [      TAGS-1:0]                vc_q;

  // Record writes of the check stage, applied one cycle after it
  logic [  RX_SLOTS-1:0]                wr_valid_q;
  logic [  RX_SLOTS-1:0][ RX_SLOTS-1:0] take_q;
  logic [  RX_SLOTS-1:0][TAG_IDX_W-1:0] wr_index_q;
  logic [  RX_SLOTS-1:0][    DWS_W-1:0] wr_dws_q;
  logic [  RX_SLOTS-1:0][   GRAN_W-1:0] wr_gran_q;
  logic [TAG_CLOSES-1:0]                shut_valid_q;
  logic [TAG_CLOSES-1:0][TAG_IDX_W-1:0] shut_index_q;

  // ===========================================================================
  // Stage 1: header fields, two cycles ahead of rx_chk_i
  // ===========================================================================

  logic [  RX_SLOTS-1:0]                s1_end_q;
  logic [  RX_SLOTS-1:0]                s1_ok_q;
  logic [  RX_SLOTS-1:0][TAG_IDX_W-1:0] s1_index_q;
  logic [  RX_SLOTS-1:0][          1:0] s1_gen_q;
  logic [  RX_SLOTS-1:0]                s1_rid_ok_q;
  vc_e  [  RX_SLOTS-1:0]                s1_vc_q;
  logic [  RX_SLOTS-1:0][    DWS_W-1:0] s1_dws_q;
  logic [  RX_SLOTS-1:0][   GRAN_W-1:0] s1_gran_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_end_q <= '0;
      s1_ok_q  <= '0;
    end else if (clear_i) begin
      s1_end_q <= '0;
      s1_ok_q  <= '0;
    end else begin
      s1_end_q <= rx_tlp_i.eop & {RX_SLOTS{rx_tlp_i.valid}};
      s1_ok_q  <= rx_tlp_i.eop & rx_tlp_i.eop_ok & {RX_SLOTS{rx_tlp_i.valid}};
    end
  end

  logic [RX_SLOTS-1:0][TAG_IDX_W-1:0] tag;
  logic [RX_SLOTS-1:0][          1:0] gen;
  logic [RX_SLOTS-1:0]                rid_ok;
  vc_e  [RX_SLOTS-1:0]                hdr_vc;
  logic [RX_SLOTS-1:0][    DWS_W-1:0] dws;

  for (genvar slot = 0; slot < RX_SLOTS; slot++) begin : g_decode
    /* verilator lint_off UNUSEDSIGNAL */
    // Fmt, Length, TC, tag and requester ID are all that count here
    hdr_dw0_t     dw0;
    hdr_cpl_dw2_t dw2;
    /* verilator lint_on UNUSEDSIGNAL */
    tlp_hdr_t     hdr;

    assign hdr = rx_tlp_i.eop_hdr[slot];
    assign dw0 = frp_hdr_dw0(hdr);
    assign dw2 = hdr_cpl_dw2_t'(frp_bswap(hdr[2]));
    assign tag[slot] = dw2.tag;
    assign hdr_vc[slot] = frp_tc_vc(vc_cfg_i, dw0.tc);
    assign gen[slot] = {dw0.tag9, dw0.tag8};
    assign rid_ok[slot] = (dw2.requester_id == root_id_i);
    assign dws[slot] = !frp_fmt_has_data(
        dw0.fmt
    ) ? '0 : (dw0.length == '0) ? DWS_W'(1 << LEN_W) : DWS_W'(dw0.length);
  end

  always_ff @(posedge clk_i) begin
    s1_index_q  <= tag;
    s1_gen_q    <= gen;
    s1_rid_ok_q <= rid_ok;
    s1_vc_q     <= hdr_vc;
    s1_dws_q    <= dws;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      s1_gran_q[slot] <= GRAN_W'((dws[slot] + DWS_W'(3)) >> 2);
    end
  end

  // ===========================================================================
  // Stage 2: entry lookup, slot pairs and subset sums
  // ===========================================================================

  // For every slot and every set of earlier slots, the DWs and granules of
  // the slot together with that set. The check stage then only compares and
  // picks, so no adder sits behind the pass decisions of earlier slots.
  logic [  RX_SLOTS-1:0][ SUBSETS-1:0][ TOT_DWS_W-1:0] tot_dws;
  logic [  RX_SLOTS-1:0][ SUBSETS-1:0][TOT_GRAN_W-1:0] tot_gran;
  logic [  RX_SLOTS-1:0][ AHEAD_W-1:0]                 same;
  logic [TAG_CLOSES-1:0][RX_SLOTS-1:0]                 close_same;

  always_comb begin
    tot_dws    = '0;
    tot_gran   = '0;
    same       = '0;
    close_same = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      for (int unsigned set = 0; set < (1 << slot); set++) begin
        tot_dws[slot][set]  = TOT_DWS_W'(s1_dws_q[slot]);
        tot_gran[slot][set] = TOT_GRAN_W'(s1_gran_q[slot]);
        for (int unsigned ahead = 0; ahead < slot; ahead++) begin
          if (set[ahead]) begin
            tot_dws[slot][set]  = tot_dws[slot][set] + TOT_DWS_W'(s1_dws_q[ahead]);
            tot_gran[slot][set] = tot_gran[slot][set] + TOT_GRAN_W'(s1_gran_q[ahead]);
          end
        end
      end
      for (int unsigned ahead = 0; ahead < slot; ahead++) begin
        same[slot][ahead] = (s1_index_q[ahead] == s1_index_q[slot]);
      end
      for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
        close_same[close][slot] = (tag_close_i.index[close] == s1_index_q[slot]);
      end
    end
  end

  logic [  RX_SLOTS-1:0]                                 s2_end_q;
  logic [  RX_SLOTS-1:0]                                 s2_ok_q;
  logic                                                  block_q;
  logic [TAG_CLOSES-1:0]                                 s2_close_q;
  logic [TAG_CLOSES-1:0][ TAG_IDX_W-1:0]                 s2_close_index_q;
  logic [TAG_CLOSES-1:0][    GRAN_W-1:0]                 s2_close_gran_q;
  logic [TAG_CLOSES-1:0][  RX_SLOTS-1:0]                 s2_close_same_q;
  logic [  RX_SLOTS-1:0][ TAG_IDX_W-1:0]                 s2_index_q;
  logic [  RX_SLOTS-1:0][           1:0]                 s2_gen_q;
  logic [  RX_SLOTS-1:0]                                 s2_rid_ok_q;
  vc_e  [  RX_SLOTS-1:0]                                 s2_vc_q;
  logic [  RX_SLOTS-1:0]                                 s2_open_q;
  logic [  RX_SLOTS-1:0][           1:0]                 s2_entry_gen_q;
  vc_e  [  RX_SLOTS-1:0]                                 s2_entry_vc_q;
  vc_e  [TAG_CLOSES-1:0]                                 s2_close_vc_q;
  logic [  RX_SLOTS-1:0][     DWS_W-1:0]                 s2_owed_dws_q;
  logic [  RX_SLOTS-1:0][    GRAN_W-1:0]                 s2_owed_gran_q;
  logic [  RX_SLOTS-1:0][   AHEAD_W-1:0]                 s2_same_q;
  logic [  RX_SLOTS-1:0][TAG_CLOSES-1:0]                 s2_near_close_q;
  logic [TAG_CLOSES-1:0][  RX_SLOTS-1:0]                 s2_close_near_q;
  logic [  RX_SLOTS-1:0][   SUBSETS-1:0][ TOT_DWS_W-1:0] s2_tot_dws_q;
  logic [  RX_SLOTS-1:0][   SUBSETS-1:0][TOT_GRAN_W-1:0] s2_tot_gran_q;
  logic [  RX_SLOTS-1:0][   SUBSETS-1:0]                 s2_fits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_end_q   <= '0;
      s2_ok_q    <= '0;
      s2_close_q <= '0;
      block_q    <= 1'b0;
    end else if (clear_i) begin
      s2_end_q   <= '0;
      s2_ok_q    <= '0;
      s2_close_q <= '0;
      block_q    <= 1'b0;
    end else begin
      s2_end_q   <= s1_end_q;
      s2_ok_q    <= s1_ok_q;
      s2_close_q <= tag_close_i.valid;
      block_q    <= block_i;
    end
  end

  // The record read misses the writes of the check one cycle ahead, which
  // are applied only at the end of this cycle, and takes them from their
  // flops. For the check running in this cycle it only notes which slots
  // share an index, so the next cycle needs no index compare.
  logic [  RX_SLOTS-1:0]                 look_open;
  logic [  RX_SLOTS-1:0][     DWS_W-1:0] look_dws;
  logic [  RX_SLOTS-1:0][    GRAN_W-1:0] look_gran;
  logic [TAG_CLOSES-1:0][    GRAN_W-1:0] look_close_gran;
  logic [  RX_SLOTS-1:0][  RX_SLOTS-1:0] near;
  logic [  RX_SLOTS-1:0][TAG_CLOSES-1:0] near_close;
  logic [TAG_CLOSES-1:0][  RX_SLOTS-1:0] close_near;
  logic [  RX_SLOTS-1:0][   SUBSETS-1:0] look_fits;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      look_open[slot] = open_q[s1_index_q[slot]];
      look_dws[slot]  = dws_q[s1_index_q[slot]];
      look_gran[slot] = gran_q[s1_index_q[slot]];
      for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
        if (shut_valid_q[close] && (shut_index_q[close] == s1_index_q[slot])) begin
          look_open[slot] = 1'b0;
        end
        near_close[slot][close] = (s2_close_index_q[close] == s1_index_q[slot]);
      end
      for (int unsigned other = 0; other < RX_SLOTS; other++) begin
        if (wr_valid_q[other] && (wr_index_q[other] == s1_index_q[slot])) begin
          look_dws[slot]  = wr_dws_q[other];
          look_gran[slot] = wr_gran_q[other];
        end
        near[slot][other] = (s2_index_q[other] == s1_index_q[slot]);
      end
    end
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      for (int unsigned set = 0; set < SUBSETS; set++) begin
        look_fits[slot][set] = (TOT_DWS_W'(look_dws[slot]) >= tot_dws[slot][set])
                            && (TOT_GRAN_W'(look_gran[slot]) >= tot_gran[slot][set]);
      end
    end
    for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
      look_close_gran[close] = gran_q[tag_close_i.index[close]];
      for (int unsigned other = 0; other < RX_SLOTS; other++) begin
        if (wr_valid_q[other] && (wr_index_q[other] == tag_close_i.index[close])) begin
          look_close_gran[close] = wr_gran_q[other];
        end
        close_near[close][other] = (s2_index_q[other] == tag_close_i.index[close]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      s2_index_q[slot]     <= s1_index_q[slot];
      s2_gen_q[slot]       <= s1_gen_q[slot];
      s2_rid_ok_q[slot]    <= s1_rid_ok_q[slot];
      s2_vc_q[slot]        <= s1_vc_q[slot];
      s2_entry_gen_q[slot] <= gen_q[s1_index_q[slot]];
      s2_entry_vc_q[slot]  <= vc_q[s1_index_q[slot]];
    end
    for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
      s2_close_vc_q[close] <= vc_q[tag_close_i.index[close]];
    end
    s2_open_q        <= look_open;
    s2_owed_dws_q    <= look_dws;
    s2_owed_gran_q   <= look_gran;
    s2_near_close_q  <= near_close;
    s2_close_index_q <= tag_close_i.index;
    s2_close_gran_q  <= look_close_gran;
    s2_close_near_q  <= close_near;
    s2_same_q        <= same;
    s2_close_same_q  <= close_same;
    s2_tot_dws_q     <= tot_dws;
    s2_tot_gran_q    <= tot_gran;
    s2_fits_q        <= look_fits;
  end

  // ===========================================================================
  // Check stage, aligned with rx_chk_i
  // ===========================================================================

  logic [  RX_SLOTS-1:0]             cand;
  logic [  RX_SLOTS-1:0]             open;
  logic [  RX_SLOTS-1:0][ DWS_W-1:0] owed_dws;
  logic [  RX_SLOTS-1:0][GRAN_W-1:0] owed_gran;
  logic [TAG_CLOSES-1:0][GRAN_W-1:0] close_gran;
  logic [  RX_SLOTS-1:0]             bypassed;

  // The checker's queue and drop flags come from its output register, and
  // the data link's accept flag was kept from rx_tlp_i, so these are the only
  // inputs of this beat that arrive in the check cycle. The writes of the
  // check one cycle ahead are taken where the lookup noted a shared index.
  always_comb begin
    bypassed = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      cand[slot] = s2_ok_q[slot] && !rx_chk_i.eop_drop[slot]
                && (rx_queue_e'(rx_chk_i.eop_queue[slot]) == RXQ_CPL) && !block_q;
      open[slot] = s2_open_q[slot] && !(|(s2_near_close_q[slot] & shut_valid_q));
      owed_dws[slot] = s2_owed_dws_q[slot];
      owed_gran[slot] = s2_owed_gran_q[slot];
      for (int unsigned other = 0; other < RX_SLOTS; other++) begin
        if (take_q[slot][other]) begin
          owed_dws[slot]  = wr_dws_q[other];
          owed_gran[slot] = wr_gran_q[other];
          bypassed[slot]  = 1'b1;
        end
      end
    end
    for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
      close_gran[close] = s2_close_gran_q[close];
      for (int unsigned other = 0; other < RX_SLOTS; other++) begin
        if (wr_valid_q[other] && s2_close_near_q[close][other]) begin
          close_gran[close] = wr_gran_q[other];
        end
      end
    end
  end

  // What is left owed after the slot and each set of earlier slots, all
  // formed at once, for the record writes. Whether a set fits was found in
  // the lookup stage from the record as read. Where a write of the check one
  // cycle ahead is taken instead, the set is compared with every write flop
  // at once and the results are merged by AND-OR, so no select sits ahead of
  // a compare on the way into the pass decisions. The compares are written
  // as trees, because plain ones were mapped to ripple chains.
  localparam int unsigned CMP_GROUPS = (TOT_DWS_W + 3) / 4;

  function automatic logic count_ge(input logic [TOT_DWS_W-1:0] a,
                                    input logic [TOT_DWS_W-1:0] b);
    logic [4*CMP_GROUPS-1:0] wide_a;
    logic [4*CMP_GROUPS-1:0] wide_b;
    logic [  CMP_GROUPS-1:0] gt;
    logic [  CMP_GROUPS-1:0] eq;
    wide_a = (4 * CMP_GROUPS)'(a);
    wide_b = (4 * CMP_GROUPS)'(b);
    for (int g = 0; g < CMP_GROUPS; g++) begin
      gt[g] = wide_a[4*g+:4] > wide_b[4*g+:4];
      eq[g] = wide_a[4*g+:4] == wide_b[4*g+:4];
    end
    for (int step = 1; step < CMP_GROUPS; step = 2 * step) begin
      for (int g = 0; g + step < CMP_GROUPS; g = g + 2 * step) begin
        gt[g] = gt[g+step] || (eq[g+step] && gt[g]);
        eq[g] = eq[g+step] && eq[g];
      end
    end
    return gt[0] || eq[0];
  endfunction

  logic [RX_SLOTS-1:0][SUBSETS-1:0][ TOT_DWS_W-1:0] left_dws;
  logic [RX_SLOTS-1:0][SUBSETS-1:0][TOT_GRAN_W-1:0] left_gran;
  logic [RX_SLOTS-1:0][SUBSETS-1:0]                 fits;

  always_comb begin
    left_dws  = '0;
    left_gran = '0;
    fits      = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      for (int unsigned set = 0; set < (1 << slot); set++) begin
        left_dws[slot][set]  = TOT_DWS_W'(owed_dws[slot]) - s2_tot_dws_q[slot][set];
        left_gran[slot][set] = TOT_GRAN_W'(owed_gran[slot]) - s2_tot_gran_q[slot][set];
        fits[slot][set]      = s2_fits_q[slot][set] && !bypassed[slot];
        for (int unsigned other = 0; other < RX_SLOTS; other++) begin
          fits[slot][set] = fits[slot][set] || (take_q[slot][other]
              && count_ge(TOT_DWS_W'(wr_dws_q[other]), s2_tot_dws_q[slot][set])
              && count_ge(TOT_DWS_W'(wr_gran_q[other]), TOT_DWS_W'(s2_tot_gran_q[slot][set])));
        end
      end
    end
  end

  // Pass decisions in slot order. A slot is checked against what its read
  // owes after the earlier completions of the same read in this beat that
  // passed, so only a chain of selects runs through the slots.
  logic [RX_SLOTS-1:0]              match;
  logic [RX_SLOTS-1:0]              pass;
  logic [RX_SLOTS-1:0][AHEAD_W-1:0] taken_ahead;
  logic [RX_SLOTS-1:0][  DWS_W-1:0] wr_dws;
  logic [RX_SLOTS-1:0][ GRAN_W-1:0] wr_gran;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      match[slot] = cand[slot] && open[slot] && (s2_gen_q[slot] == s2_entry_gen_q[slot])
                 && s2_rid_ok_q[slot] && (s2_vc_q[slot] == s2_entry_vc_q[slot]);
    end
    pass        = '0;
    taken_ahead = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      for (int unsigned ahead = 0; ahead < slot; ahead++) begin
        taken_ahead[slot][ahead] = pass[ahead] && s2_same_q[slot][ahead];
      end
      pass[slot] = match[slot] && fits[slot][taken_ahead[slot]];
    end
  end

  // The remaining counts are picked by an AND-OR of decoded sets. Written as
  // an indexed select, the subtractions were shared into one behind the
  // select, at the end of the pass decisions.
  always_comb begin
    wr_dws  = '0;
    wr_gran = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      for (int unsigned set = 0; set < (1 << slot); set++) begin
        logic picked;
        picked        = (taken_ahead[slot] == AHEAD_W'(set));
        wr_dws[slot]  = wr_dws[slot] | (DWS_W'(left_dws[slot][set]) & {DWS_W{picked}});
        wr_gran[slot] = wr_gran[slot] | (GRAN_W'(left_gran[slot][set]) & {GRAN_W{picked}});
      end
    end
  end

  // The VC of the check is that of the header's TC at its end, and the TLP is
  // filed under the VC of its start (eop_vc). The two differ only when the
  // map changes while the TLP is received. Each VC's front is told only of
  // the passes of its own reads, so a completion is never written to a ring
  // its read did not reserve in, and one filed under the other VC is a stray.
  logic [RX_SLOTS-1:0] vc_agree;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      vc_agree[slot] = (rx_chk_i.eop_vc[slot] == s2_entry_vc_q[slot]);
      for (int unsigned v = 0; v < VCS; v++) begin
        pass_o[v][slot] = pass[slot] && (s2_entry_vc_q[slot] == vc_e'(v));
      end
    end
  end

  // Reservation left at a close, after the completions of this beat. It is
  // selected a cycle later from the pass and write flops, which keeps the
  // select off the end of the pass chain, and the two are then added.
  logic [TAG_CLOSES-1:0][GRAN_W-1:0]   close_left;
  logic [TAG_CLOSES-1:0]               left_valid_q;
  logic [TAG_CLOSES-1:0][GRAN_W-1:0]   close_gran_q;
  logic [TAG_CLOSES-1:0][RX_SLOTS-1:0] close_same_q;
  vc_e  [TAG_CLOSES-1:0]               close_vc_q;
  logic [       VCS-1:0][CPL_GRAN_W:0] resv_return_d;

  always_comb begin
    for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
      close_left[close] = close_gran_q[close];
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        if (wr_valid_q[slot] && close_same_q[close][slot]) begin
          close_left[close] = wr_gran_q[slot];
        end
      end
    end
    resv_return_d = '0;
    for (int unsigned vc = 0; vc < VCS; vc++) begin
      for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
        if (left_valid_q[close] && (close_vc_q[close] == vc_e'(vc))) begin
          resv_return_d[vc] = resv_return_d[vc] + (CPL_GRAN_W + 1)'(close_left[close]);
        end
      end
    end
  end

  // The write of this check that each slot of the next check takes, the
  // last that passed on the same index. It is found here, so that the next
  // check selects from flops alone.
  logic [RX_SLOTS-1:0][RX_SLOTS-1:0] take;

  always_comb begin
    take = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      for (int unsigned other = 0; other < RX_SLOTS; other++) begin
        if (pass[other] && near[slot][other]) begin
          take[slot]        = '0;
          take[slot][other] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q    <= '0;
      take_q        <= '0;
      shut_valid_q  <= '0;
      left_valid_q  <= '0;
      resv_return_o <= '0;
    end else if (clear_i) begin
      wr_valid_q    <= '0;
      take_q        <= '0;
      shut_valid_q  <= '0;
      left_valid_q  <= '0;
      resv_return_o <= '0;
    end else begin
      wr_valid_q    <= pass;
      take_q        <= take;
      shut_valid_q  <= s2_close_q;
      left_valid_q  <= s2_close_q;
      resv_return_o <= resv_return_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_index_q   <= s2_index_q;
    wr_dws_q     <= wr_dws;
    wr_gran_q    <= wr_gran;
    shut_index_q <= s2_close_index_q;
    close_gran_q <= close_gran;
    close_same_q <= s2_close_same_q;
    close_vc_q   <= s2_close_vc_q;
  end

  // ===========================================================================
  // Entry writes
  // ===========================================================================

  // The writes of the check stage are applied one cycle after it, from
  // flops, which keeps the pass decisions off the record enables. A request
  // is opened only on an index whose close has already been applied, so the
  // open never meets a write for the read before it. It still wins over
  // both, to keep the new request whole.
  for (genvar index = 0; index < TAGS; index++) begin : g_entry
    logic open_hit;
    logic close_hit;

    assign open_hit = tag_open_i.valid && (tag_open_i.index == TAG_IDX_W'(index));

    always_comb begin
      close_hit = 1'b0;
      for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
        if (shut_valid_q[close] && (shut_index_q[close] == TAG_IDX_W'(index))) begin
          close_hit = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[index] <= 1'b0;
      end else if (clear_i) begin
        open_q[index] <= 1'b0;
      end else if (open_hit) begin
        open_q[index] <= 1'b1;
      end else if (close_hit) begin
        open_q[index] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (open_hit) begin
        gen_q[index]  <= tag_open_i.gen;
        dws_q[index]  <= tag_open_i.dws;
        gran_q[index] <= tag_open_i.granules;
        vc_q[index]   <= tag_open_i.vc;
      end else begin
        for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
          if (wr_valid_q[slot] && (wr_index_q[slot] == TAG_IDX_W'(index))) begin
            dws_q[index]  <= wr_dws_q[slot];
            gran_q[index] <= wr_gran_q[slot];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stray completions
  // ===========================================================================

  logic       [RX_SLOTS-1:0] stray;
  cpl_stray_t                stray_count;
  logic       [RX_SLOTS-1:0] stray_pick;
  logic                      log_valid_q;
  logic       [RX_SLOTS-1:0] log_pick_q;
  tlp_hdr_t                  log_hdr;

  assign stray = cand & ~(pass & vc_agree);

  // The strays of a beat are counted a cycle after the check, which keeps
  // the adder off the end of the check's own path
  logic [RX_SLOTS-1:0] stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= '0;
    end else if (clear_i) begin
      stray_q <= '0;
    end else begin
      stray_q <= stray;
    end
  end

  // The first stray of the beat is noted, and its header is picked a cycle
  // later from the front's copy of the beat, which keeps the wide header
  // select off the end of the pass decisions.
  always_comb begin
    stray_count = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      stray_count = stray_count + CPL_STRAY_W'(stray_q[slot]);
    end
    stray_pick = stray & ~(stray - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_count_o <= '0;
      log_valid_q   <= 1'b0;
    end else if (clear_i) begin
      stray_count_o <= '0;
      log_valid_q   <= 1'b0;
    end else begin
      stray_count_o <= stray_count;
      log_valid_q   <= |stray;
    end
  end

  always_ff @(posedge clk_i) begin
    log_pick_q <= stray_pick;
  end

  always_comb begin
    log_hdr = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      if (log_pick_q[slot]) begin
        log_hdr = beat_hdr_i[slot];
      end
    end
  end

  assign stray_log_o.valid = log_valid_q;
  assign stray_log_o.err   = ERR_UNEXP_CPL;
  assign stray_log_o.hdr   = log_hdr;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [RX_SLOTS-1:0] stray_unused;
  logic [RX_SLOTS-1:0] stray_stale;
  logic [RX_SLOTS-1:0] stray_requester;
  logic [RX_SLOTS-1:0] stray_vc;
  logic [RX_SLOTS-1:0] stray_long;
  logic [RX_SLOTS-1:0] chained;
  logic                open_reused;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic unused;
      logic stale;
      unused                = !open[slot] || (tag10_i && (s2_gen_q[slot] == 2'b00));
      stale                 = !unused && (s2_gen_q[slot] != s2_entry_gen_q[slot]);
      stray_unused[slot]    = stray[slot] && unused;
      stray_stale[slot]     = stray[slot] && stale;
      stray_requester[slot] = stray[slot] && !unused && !stale && !s2_rid_ok_q[slot];
      stray_vc[slot]        = stray[slot] && !unused && !stale && s2_rid_ok_q[slot]
                            && (!vc_agree[slot] || (s2_vc_q[slot] != s2_entry_vc_q[slot]));
      stray_long[slot]      = stray[slot] && match[slot];
      chained[slot]         = pass[slot] && (taken_ahead[slot] != '0);
    end
    open_reused = open_q[tag_open_i.index];
    for (int unsigned close = 0; close < TAG_CLOSES; close++) begin
      if (shut_valid_q[close] && (shut_index_q[close] == tag_open_i.index)) begin
        open_reused = 1'b0;
      end
      if (s2_close_q[close] && (s2_close_index_q[close] == tag_open_i.index)) begin
        open_reused = 1'b1;
      end
    end
  end

  `FRP_ASSERT(a_ccheck_aligned, s2_end_q == (rx_chk_i.beat.eop & {RX_SLOTS{rx_chk_i.beat.valid}}))
  `FRP_ASSERT(a_ccheck_open_closed, tag_open_i.valid |-> !open_reused)
  `FRP_ASSERT(a_ccheck_closes_apart, (&s2_close_q) |-> (s2_close_index_q[0] != s2_close_index_q[1]))
  `FRP_ASSERT(a_ccheck_pass_fits, (pass & ~match) == '0)
  `FRP_ASSERT_KNOWN(a_ccheck_pass_known, pass)

  `FRP_COVER(cov_stray_unused_tag, |stray_unused)
  `FRP_COVER(cov_stray_stale_gen, |stray_stale)
  `FRP_COVER(cov_stray_requester, |stray_requester)
  `FRP_COVER(cov_stray_wrong_vc, |stray_vc)
  `FRP_COVER(cov_stray_too_long, |stray_long)
  `FRP_COVER(cov_cpl_same_read_in_beat, |chained)
  `FRP_COVER(cov_cpl_bypass, |(pass & bypassed))
  `FRP_ASSERT(a_ccheck_ok_matches, s2_ok_q == (rx_chk_i.beat.eop_ok & rx_chk_i.beat.eop))

endmodule
