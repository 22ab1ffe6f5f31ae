// =============================================================================
// frp_dl_tx_pack.sv : packs TLPs and DLLPs into LPHY beats
// =============================================================================

`include "frp_assert.svh"

module frp_dl_tx_pack
  import frp_pkg::*;
  import frp_dl_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_en_i,
    input logic tlp_en_i,

    input  logic              dllp_valid_i,
    input  logic [2*DW_W-1:0] dllp_i,
    output logic              dllp_take_o,

    input  logic         replay_valid_i,
    output logic         replay_ready_o,
    input  tx_tlp_beat_t replay_beat_i,
    input  logic         replay_active_i,

    input  logic         new_valid_i,
    output logic         new_take_o,
    input  tx_tlp_beat_t new_beat_i,

    output logic       beat_valid_o,
    input  logic       beat_ready_i,
    input  logic       beat_idle_i,
    output lphy_beat_t beat_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned REGIONS = 4;
  localparam int unsigned REGION_W = $clog2(REGIONS);
  localparam int unsigned RING_DWS = REGIONS * BEAT_DWS;
  localparam int unsigned RING_W = $clog2(RING_DWS);
  localparam int unsigned FILL_W = RING_W + 1;
  localparam int unsigned LEN_DW_W = POS_W + 1;
  localparam int unsigned MARK_W = $clog2(SLOTS + 1);
  localparam int unsigned DLLP_DWS = 2;
  // Room for one DLLP and one full fragment
  localparam int unsigned FILL_MAX = RING_DWS - DLLP_DWS - BEAT_DWS;

  typedef logic [BEAT_DWS-1:0][DW_W-1:0] beat_dws_t;

  function automatic beat_dws_t rotate_up(input beat_dws_t beat, input logic [POS_W-1:0] amount);
    beat_dws_t result;
    result = beat;
    for (int stage = 0; stage < POS_W; stage++) begin
      if (amount[stage]) begin
        result = beat_dws_t'({result, result} >> ((BEAT_DWS - (1 << stage)) * DW_W));
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic         [RING_DWS-1:0][  DW_W-1:0]            ring_q;
  logic         [  RING_W-1:0]                        wr_q;
  logic         [REGION_W-1:0]                        rd_q;
  logic         [  FILL_W-1:0]                        fill_q;
  logic         [ REGIONS-1:0][MARK_W-1:0]            sop_count_q;
  logic         [ REGIONS-1:0][ SLOTS-1:0][POS_W-1:0] sop_pos_q;
  logic         [ REGIONS-1:0][ SLOTS-1:0]            sop_dllp_q;
  logic         [ REGIONS-1:0][MARK_W-1:0]            eop_count_q;
  logic         [ REGIONS-1:0][ SLOTS-1:0][POS_W-1:0] eop_pos_q;
  logic                                               open_q;
  logic                                               open_replay_q;

  // ===========================================================================
  // Source select
  // ===========================================================================

  localparam int unsigned NEW = 0;
  localparam int unsigned REPLAY = 1;

  function automatic logic [LEN_DW_W-1:0] frag_length(input logic eop,
                                                      input logic [POS_W-1:0] eop_pos);
    return eop ? LEN_DW_W'(eop_pos) + 1'b1 : LEN_DW_W'(BEAT_DWS);
  endfunction

  logic                                               use_replay;
  logic                                               replay_start;
  logic                                               new_start;
  logic                                               frag_avail;
  logic                                               frag_sop;
  logic                                               frag_eop;
  logic         [  BEAT_W-1:0]                        frag_data;
  logic         [         1:0]                        src_eop;
  logic         [         1:0][LEN_DW_W-1:0]          src_len;
  logic         [LEN_DW_W-1:0]                        frag_len;
  logic                                               dllp_avail;

  // A packet in flight finishes from its own source. Replayed TLPs start
  // ahead of new ones, and no new TLP starts while a replay is active.
  assign replay_start = !open_q && replay_valid_i && start_en_i;
  assign new_start    = !open_q && new_valid_i && start_en_i && !replay_active_i && !replay_valid_i;
  assign use_replay   = open_q ? open_replay_q : replay_valid_i;
  assign frag_sop     = use_replay ? replay_beat_i.sop : new_beat_i.sop;
  assign frag_eop     = use_replay ? replay_beat_i.eop : new_beat_i.eop;
  assign frag_data    = use_replay ? replay_beat_i.data : new_beat_i.data;
  assign dllp_avail   = dllp_valid_i && !open_q;

  // Lengths and the sums below are taken for both sources ahead of the
  // source select, which arrives late from the replay valid
  assign src_eop[NEW]    = new_beat_i.eop;
  assign src_eop[REPLAY] = replay_beat_i.eop;
  assign src_len[NEW]    = frag_length(new_beat_i.eop, new_beat_i.eop_pos);
  assign src_len[REPLAY] = frag_length(replay_beat_i.eop, replay_beat_i.eop_pos);
  assign frag_len        = src_len[use_replay];

  always_comb begin
    if (open_q) begin
      frag_avail = tlp_en_i && (open_replay_q ? replay_valid_i : new_valid_i);
    end else begin
      frag_avail = replay_start || new_start;
    end
  end

  // ===========================================================================
  // Marker limits in the write region
  // ===========================================================================

  logic [   POS_W-1:0] wr_pos;
  logic [REGION_W-1:0] wr_region;
  logic [  MARK_W-1:0] sops_here;
  logic [  MARK_W-1:0] eops_here;
  logic [  RING_W-1:0] region_next;
  logic                dllp_ends_here;
  logic                tlp_starts_here_after;
  logic [         1:0] src_fits_both;
  logic [         1:0] src_fits_tlp;
  logic                fits_dllp;
  logic                fits_both;
  logic                fits_tlp;
  logic                room;

  assign wr_pos = wr_q[POS_W-1:0];
  assign wr_region = wr_q[RING_W-1:POS_W];
  assign sops_here = sop_count_q[wr_region];
  assign eops_here = eop_count_q[wr_region];
  assign region_next = {wr_region + 1'b1, POS_W'(0)};
  assign room = fill_q <= FILL_W'(FILL_MAX);

  assign dllp_ends_here = wr_pos != POS_W'(BEAT_DWS - 1);
  assign tlp_starts_here_after = (LEN_DW_W'(wr_pos) + LEN_DW_W'(DLLP_DWS)) < LEN_DW_W'(BEAT_DWS);

  always_comb begin
    for (int src = 0; src < 2; src++) begin
      logic ends_here_after;
      logic ends_here_alone;
      ends_here_after    = src_eop[src] && ((POS_W + 2)'(wr_pos) + (POS_W + 2)'(DLLP_DWS)
                           + (POS_W + 2)'(src_len[src]) <= (POS_W + 2)'(BEAT_DWS));
      ends_here_alone    = src_eop[src] && ((POS_W + 2)'(wr_pos) + (POS_W + 2)'(src_len[src])
                           <= (POS_W + 2)'(BEAT_DWS));
      src_fits_both[src] = (sops_here + MARK_W'(1) + MARK_W'(tlp_starts_here_after)
                            <= MARK_W'(SLOTS))
                        && (eops_here + MARK_W'(dllp_ends_here) + MARK_W'(ends_here_after)
                            <= MARK_W'(SLOTS));
      src_fits_tlp[src]  = (sops_here < MARK_W'(SLOTS))
                        && (eops_here + MARK_W'(ends_here_alone) <= MARK_W'(SLOTS));
    end
  end

  assign fits_dllp = (sops_here < MARK_W'(SLOTS))
                  && (eops_here + MARK_W'(dllp_ends_here) <= MARK_W'(SLOTS));
  assign fits_both = src_fits_both[use_replay];
  assign fits_tlp  = src_fits_tlp[use_replay];

  // ===========================================================================
  // Append decision
  // ===========================================================================

  logic do_dllp;
  logic do_tlp;
  logic pad;
  logic part_idle;
  logic flush;
  logic split;
  logic split_seal;
  logic seal;
  logic emit;
  logic close;

  // A region that cannot take another start or end is closed and the packet
  // goes to the next beat, which leaves idle DWs only at the end of a beat.
  // A DLLP and a TLP that fit together also fit as the DLLP alone, so the
  // DLLP is taken without looking at the fragment. This keeps the TLP
  // sources off the DLLP sent flags that link control reads.
  // A DLLP offered to an idle queue with a part-filled region goes to the
  // next region instead, so it never needs that region's markers.
  assign do_dllp = room && dllp_avail && (fits_dllp || part_idle);

  // The TLP decision is taken for each source, so that each take reads the
  // region limits of its own source only
  logic [1:0] src_do_tlp;

  always_comb begin
    pad = 1'b0;
    if (room && !open_q) begin
      if (dllp_avail) begin
        pad = !fits_dllp && !part_idle;
      end else if (frag_avail) begin
        pad = !fits_tlp;
      end
    end
    for (int src = 0; src < 2; src++) begin
      src_do_tlp[src] = 1'b0;
      if (room) begin
        if (open_q) begin
          src_do_tlp[src] = frag_avail;
        end else if (dllp_avail) begin
          src_do_tlp[src] = fits_dllp && frag_avail && src_fits_both[src];
        end else begin
          src_do_tlp[src] = frag_avail && src_fits_tlp[src];
        end
      end
    end
  end

  assign do_tlp = src_do_tlp[use_replay];

  // A part-filled beat goes out only between packets, when no packet is
  // offered and nothing is queued behind the output register. While beats
  // are queued it waits for more packets, so no queued beat carries idle DWs.
  // The offer is tested instead of the append decision, which is equivalent
  // below one beat of fill and keeps the packet length off this path.
  assign part_idle = beat_idle_i && !open_q && (fill_q != '0) && (fill_q < FILL_W'(BEAT_DWS));
  assign flush     = part_idle && !dllp_avail && !frag_avail;

  // A DLLP offered in that state does not join the waiting beat, which would
  // hold the beat for another cycle. The beat goes out and the DLLP starts
  // the next region. A TLP offered with the DLLP still joins the beat when
  // both fit, so small TLPs keep sharing beats.
  assign split      = part_idle && dllp_avail && !(frag_avail && fits_both);
  assign split_seal = split && !frag_avail;

  // A DLLP offered alone to an idle queue closes its region as it is
  // appended, so a DLLP that is offered every cycle (UpdateFCs at the
  // shortest interval) leaves in the next beat rather than waiting for four.
  assign seal = beat_idle_i && do_dllp && !frag_avail && dllp_ends_here && !split
             && (fill_q < FILL_W'(BEAT_DWS - DLLP_DWS));
  assign emit = flush || split || (beat_ready_i && (fill_q >= FILL_W'(BEAT_DWS)));
  assign close = pad || flush || split;

  assign dllp_take_o = do_dllp;
  assign replay_ready_o = use_replay && src_do_tlp[REPLAY];
  assign new_take_o = !use_replay && src_do_tlp[NEW];

  // ===========================================================================
  // Placement
  // ===========================================================================

  logic      [RING_W-1:0]             dllp_at;
  logic      [RING_W-1:0]             dllp_end;
  logic      [RING_W-1:0]             tlp_at;
  logic      [RING_W-1:0]             tlp_end;
  logic      [       1:0][RING_W-1:0] src_end_plain;
  logic      [       1:0][RING_W-1:0] src_end_after;
  beat_dws_t                          rotated_base;
  beat_dws_t                          rotated;

  assign dllp_at  = split ? region_next : wr_q;
  assign dllp_end = dllp_at + RING_W'(1);
  assign tlp_at   = wr_q + (do_dllp ? RING_W'(DLLP_DWS) : RING_W'(0));
  assign tlp_end  = do_dllp ? src_end_after[use_replay] : src_end_plain[use_replay];

  // Rotate by the write position from flops, then by two more DWs behind a
  // DLLP, so the late append decision only drives the last mux level.
  assign rotated_base = rotate_up(beat_dws_t'(frag_data), wr_pos);
  assign rotated      = do_dllp ? rotate_up(rotated_base, POS_W'(DLLP_DWS)) : rotated_base;

  // ===========================================================================
  // Write pointer and fill
  // ===========================================================================

  // Every outcome of the append is summed from the flops and the source
  // lengths beforehand, and the decision only selects
  logic [FILL_W-1:0]             close_dws;
  logic [       1:0][RING_W-1:0] src_wr_tlp;
  logic [       1:0][RING_W-1:0] src_wr_both;
  logic [       1:0][FILL_W-1:0] src_fill_tlp;
  logic [       1:0][FILL_W-1:0] src_fill_both;
  logic [RING_W-1:0]             wr_d;
  logic [FILL_W-1:0]             fill_sum;
  logic [FILL_W-1:0]             fill_d;

  assign close_dws   = FILL_W'(BEAT_DWS) - FILL_W'(wr_pos);

  always_comb begin
    for (int src = 0; src < 2; src++) begin
      src_end_plain[src] = wr_q + RING_W'(src_len[src]) - RING_W'(1);
      src_end_after[src] = wr_q + RING_W'(src_len[src]) + RING_W'(DLLP_DWS - 1);
      src_wr_tlp[src]    = wr_q + RING_W'(src_len[src]);
      src_wr_both[src]   = wr_q + RING_W'(src_len[src]) + RING_W'(DLLP_DWS);
      src_fill_tlp[src]  = fill_q + FILL_W'(src_len[src]);
      src_fill_both[src] = fill_q + FILL_W'(src_len[src]) + FILL_W'(DLLP_DWS);
    end
  end

  // A closed or sealed region moves the write pointer to the next one
  always_comb begin
    wr_d     = wr_q;
    fill_sum = fill_q;
    if (split) begin
      wr_d     = region_next + RING_W'(split_seal ? BEAT_DWS : DLLP_DWS);
      fill_sum = fill_q + close_dws + FILL_W'(split_seal ? BEAT_DWS : DLLP_DWS);
    end else if (seal || close) begin
      wr_d     = region_next;
      fill_sum = fill_q + close_dws;
    end else if (do_tlp) begin
      wr_d     = do_dllp ? src_wr_both[use_replay] : src_wr_tlp[use_replay];
      fill_sum = do_dllp ? src_fill_both[use_replay] : src_fill_tlp[use_replay];
    end else if (do_dllp) begin
      wr_d     = wr_q + RING_W'(DLLP_DWS);
      fill_sum = fill_q + FILL_W'(DLLP_DWS);
    end
  end

  assign fill_d = emit ? fill_sum - FILL_W'(BEAT_DWS) : fill_sum;

  // DWs appended, summed term by term, for the assertions
  logic [FILL_W-1:0] added;

  always_comb begin
    added = '0;
    if (do_dllp) begin
      added = added + FILL_W'(DLLP_DWS);
    end
    if (do_tlp) begin
      added = added + FILL_W'(frag_len);
    end
    if (close) begin
      added = added + close_dws;
    end
    if (seal) begin
      added = close_dws;
    end
    if (split_seal) begin
      added = close_dws + FILL_W'(BEAT_DWS);
    end
  end

  // ===========================================================================
  // Ring
  // ===========================================================================

  logic [RING_DWS-1:0][DW_W-1:0] ring_d;
  logic [RING_DWS-1:0]           span_plain;
  logic [RING_DWS-1:0]           span_after_dllp;

  // DWs the fragment covers, worked out for both placements before the
  // append decision, which then only selects
  always_comb begin
    for (int dw = 0; dw < RING_DWS; dw++) begin
      logic [RING_W-1:0] offset_plain;
      logic [RING_W-1:0] offset_after;
      offset_plain        = RING_W'(dw) - wr_q;
      offset_after        = offset_plain - RING_W'(DLLP_DWS);
      span_plain[dw]      = FILL_W'(offset_plain) < FILL_W'(frag_len);
      span_after_dllp[dw] = FILL_W'(offset_after) < FILL_W'(frag_len);
    end
  end

  always_comb begin
    for (int dw = 0; dw < RING_DWS; dw++) begin
      ring_d[dw] = ring_q[dw];
      if (do_tlp && (do_dllp ? span_after_dllp[dw] : span_plain[dw])) begin
        ring_d[dw] = rotated[dw%BEAT_DWS];
      end
      if (do_dllp && (RING_W'(dw) == dllp_at)) begin
        ring_d[dw] = dllp_i[DW_W-1:0];
      end
      if (do_dllp && (RING_W'(dw) == dllp_end)) begin
        ring_d[dw] = dllp_i[2*DW_W-1:DW_W];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ring_q <= ring_d;
  end

  // ===========================================================================
  // Markers and pointers
  // ===========================================================================

  logic [REGIONS-1:0][MARK_W-1:0]            sop_count_d;
  logic [REGIONS-1:0][ SLOTS-1:0][POS_W-1:0] sop_pos_d;
  logic [REGIONS-1:0][ SLOTS-1:0]            sop_dllp_d;
  logic [REGIONS-1:0][MARK_W-1:0]            eop_count_d;
  logic [REGIONS-1:0][ SLOTS-1:0][POS_W-1:0] eop_pos_d;

  always_comb begin
    sop_count_d = sop_count_q;
    sop_pos_d   = sop_pos_q;
    sop_dllp_d  = sop_dllp_q;
    eop_count_d = eop_count_q;
    eop_pos_d   = eop_pos_q;
    for (int region = 0; region < REGIONS; region++) begin
      if (emit && (REGION_W'(region) == rd_q)) begin
        sop_count_d[region] = '0;
        eop_count_d[region] = '0;
      end
      if (do_dllp && (dllp_at[RING_W-1:POS_W] == REGION_W'(region))) begin
        sop_pos_d[region][sop_count_d[region][MARK_W-2:0]] = dllp_at[POS_W-1:0];
        sop_dllp_d[region][sop_count_d[region][MARK_W-2:0]] = 1'b1;
        sop_count_d[region] = sop_count_d[region] + 1'b1;
      end
      if (do_tlp && frag_sop && (tlp_at[RING_W-1:POS_W] == REGION_W'(region))) begin
        sop_pos_d[region][sop_count_d[region][MARK_W-2:0]] = tlp_at[POS_W-1:0];
        sop_dllp_d[region][sop_count_d[region][MARK_W-2:0]] = 1'b0;
        sop_count_d[region] = sop_count_d[region] + 1'b1;
      end
      if (do_dllp && (dllp_end[RING_W-1:POS_W] == REGION_W'(region))) begin
        eop_pos_d[region][eop_count_d[region][MARK_W-2:0]] = dllp_end[POS_W-1:0];
        eop_count_d[region] = eop_count_d[region] + 1'b1;
      end
      if (do_tlp && frag_eop && (tlp_end[RING_W-1:POS_W] == REGION_W'(region))) begin
        eop_pos_d[region][eop_count_d[region][MARK_W-2:0]] = tlp_end[POS_W-1:0];
        eop_count_d[region] = eop_count_d[region] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q          <= '0;
      rd_q          <= '0;
      fill_q        <= '0;
      sop_count_q   <= '0;
      sop_pos_q     <= '0;
      sop_dllp_q    <= '0;
      eop_count_q   <= '0;
      eop_pos_q     <= '0;
      open_q        <= 1'b0;
      open_replay_q <= 1'b0;
    end else if (clear_i) begin
      wr_q          <= '0;
      rd_q          <= '0;
      fill_q        <= '0;
      sop_count_q   <= '0;
      sop_pos_q     <= '0;
      sop_dllp_q    <= '0;
      eop_count_q   <= '0;
      eop_pos_q     <= '0;
      open_q        <= 1'b0;
      open_replay_q <= 1'b0;
    end else begin
      wr_q        <= wr_d;
      rd_q        <= rd_q + REGION_W'(emit);
      fill_q      <= fill_d;
      sop_count_q <= sop_count_d;
      sop_pos_q   <= sop_pos_d;
      sop_dllp_q  <= sop_dllp_d;
      eop_count_q <= eop_count_d;
      eop_pos_q   <= eop_pos_d;
      if (do_tlp) begin
        open_q        <= !frag_eop;
        open_replay_q <= use_replay;
      end
    end
  end

  // ===========================================================================
  // Beat out
  // ===========================================================================

  assign beat_valid_o = emit;

  always_comb begin
    beat_o.data    = ring_q[rd_q*BEAT_DWS+:BEAT_DWS];
    beat_o.marks.sop_pos = sop_pos_q[rd_q];
    beat_o.marks.eop_pos = eop_pos_q[rd_q];
    for (int slot = 0; slot < SLOTS; slot++) begin
      beat_o.marks.sop[slot]      = MARK_W'(slot) < sop_count_q[rd_q];
      beat_o.marks.sop_dllp[slot] = (MARK_W'(slot) < sop_count_q[rd_q]) && sop_dllp_q[rd_q][slot];
      beat_o.marks.eop[slot]      = MARK_W'(slot) < eop_count_q[rd_q];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_fill_range, fill_q <= FILL_W'(RING_DWS))
  `FRP_ASSERT(a_both_fits_dllp, fits_both |-> fits_dllp)
  `FRP_ASSERT(a_wr_step, wr_d == wr_q + RING_W'(added))
  `FRP_ASSERT(a_fill_step, fill_d == fill_q + added - (emit ? FILL_W'(BEAT_DWS) : FILL_W'(0)))
  `FRP_ASSERT(a_tlp_end_sum, tlp_end == tlp_at + RING_W'(frag_len) - RING_W'(1))
  `FRP_ASSERT(
      a_marks_range,
      (sop_count_q[wr_region] <= MARK_W'(SLOTS)) && (eop_count_q[wr_region] <= MARK_W'(SLOTS)))
  `FRP_ASSERT(a_start_has_sop, (do_tlp && !open_q) |-> frag_sop)
  `FRP_ASSERT(a_middle_no_sop, (do_tlp && open_q) |-> !frag_sop)
  `FRP_ASSERT(a_pad_mid_region, pad |-> (wr_pos != '0))
  `FRP_ASSERT(a_flush_in_read_region, (flush || split) |-> (wr_region == rd_q))
  `FRP_ASSERT(a_emit_whole_or_flush, (emit && (fill_q < FILL_W'(BEAT_DWS))) |-> (flush || split))
  `FRP_ASSERT(a_split_no_tlp, split |-> (do_dllp && !do_tlp && !pad))
  `FRP_ASSERT(a_split_next_empty,
              split |-> ((sop_count_q[wr_region+1'b1] == '0) && (eop_count_q[wr_region+1'b1] == '0)))
  `FRP_ASSERT(a_flush_appends_nothing, flush |-> !(do_dllp || do_tlp || pad))
  `FRP_ASSERT_KNOWN(a_beat_valid_known, beat_valid_o)
  `FRP_ASSERT_KNOWN(a_beat_marks_known, beat_valid_o ? beat_o.marks : '0)

endmodule
