// =============================================================================
// frp_rx_buf_commit.sv : room and credit checks, commit and queue placement
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_commit
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
#(
    parameter int unsigned PQ_HDRS        = frp_pkg::PQ_HDRS,
    parameter int unsigned PQ_BYTES       = frp_pkg::PQ_BYTES,
    parameter int unsigned NPQ_HDRS       = frp_pkg::NPQ_HDRS,
    parameter int unsigned CPLQ_HDRS      = frp_pkg::CPLQ_HDRS,
    parameter int unsigned CPL_RING_BYTES = frp_pkg::CPL_RING_BYTES,
    parameter int unsigned HQ_CNT_W       = $clog2(frp_pkg::PQ_HDRS) + 1,
    parameter int unsigned CQ_CNT_W       = $clog2(frp_pkg::CPLQ_HDRS) + 1,
    parameter vc_e         VC             = VC0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  seg_t       [     SEGS-1:0]      seg_i,
    input  tlp_end_t   [ RX_SLOTS-1:0]      tlp_end_i,
    input  logic                            open_start_i,
    input  logic       [    SEG_W-1:0]      open_seg_i,
    input  logic       [  P_PTR_W-1:0]      p_free_ptr_i,
    input  logic       [  C_PTR_W-1:0]      ring_release_i,
    input  fc_credit_t [          1:0]      available_i,
    input  logic       [ HQ_CNT_W-1:0]      pq_count_i,
    input  logic       [ HQ_CNT_W-1:0]      npq_count_i,
    input  logic       [ CQ_CNT_W-1:0]      cq_count_i,
    input  logic       [   PUSH_W-1:0]      cq_base_i,
    input  logic                            cq_stop_i,
    output logic       [     SEGS-1:0]      seg_fit_o,
    output logic       [ RX_SLOTS-1:0]      pq_take_o,
    output logic       [ RX_SLOTS-1:0]      npq_take_o,
    output logic       [ RX_SLOTS-1:0]      job_take_o,
    output logic       [   PUSH_W-1:0]      cq_push_o,
    output logic       [ RX_SLOTS-1:0]      cq_take_o,
    output rx_req_t    [ RX_SLOTS-1:0]      pq_entry_o,
    output rx_req_t    [ RX_SLOTS-1:0]      npq_entry_o,
    output rx_cpl_t    [ RX_SLOTS-1:0]      cq_entry_o,
    output job_t       [ RX_SLOTS-1:0]      job_entry_o,
    output logic       [  STAMP_W-1:0]      p_count_o,
    output logic       [DISCARD_W-1:0]      discard_next_o,
    output logic       [ RX_SLOTS-1:0]      overflow_o,
    output logic       [ RX_SLOTS-1:0]      refused_o,
    output logic       [ RX_SLOTS-1:0]      drop_o,
    output logic       [ RX_SLOTS-1:0][1:0] fc_index_o,
    output logic                            rewind_p_o,
    output logic       [  P_PTR_W-1:0]      rewind_p_ptr_o,
    output logic                            rewind_c_o,
    output logic       [  C_PTR_W-1:0]      rewind_c_ptr_o
);

  localparam int unsigned P_GRANULES = PQ_BYTES / GRANULE_BYTES;
  localparam int unsigned RING_GRANULES = CPL_RING_BYTES / GRANULE_BYTES;

  // ===========================================================================
  // Free space
  // ===========================================================================

  // Compare trees
  //
  // The room and credit checks are written as compare trees on the pointer
  // bits rather than as a subtract with a test of its result. Synthesis
  // builds the subtract as a ripple of 12 full adders, which put the checks
  // 16 levels deep before the commit decision.
  localparam int unsigned CMP_W = 16;

  // a <= b, unsigned
  function automatic logic at_most(input logic [CMP_W-1:0] a, input logic [CMP_W-1:0] b);
    logic [CMP_W-1:0] less;
    logic [CMP_W-1:0] same;
    for (int unsigned index = 0; index < CMP_W; index++) begin
      less[index] = !a[index] && b[index];
      same[index] = (a[index] == b[index]);
    end
    for (int unsigned span = 1; span < CMP_W; span = span * 2) begin
      for (int unsigned index = 0; index + span < CMP_W; index = index + 2 * span) begin
        less[index] = less[index+span] || (same[index+span] && less[index]);
        same[index] = same[index+span] && same[index];
      end
    end
    return less[0] || same[0];
  endfunction

  // (tail - free) mod 2^width <= 2^(width - 1), a ring of half the compare range
  function automatic logic ring_fit(input logic [CMP_W-1:0] tail, input logic [CMP_W-1:0] free,
                                    input int unsigned width);
    logic [CMP_W-1:0] low_mask;
    low_mask = CMP_W'((1 << (width - 1)) - 1);
    if (tail[width-1] == free[width-1]) begin
      return at_most(free & low_mask, tail & low_mask);
    end
    return at_most(tail & low_mask, free & low_mask);
  endfunction

  // Sign of (a - b) mod 2^width
  function automatic logic diff_negative(input logic [CMP_W-1:0] a, input logic [CMP_W-1:0] b,
                                         input int unsigned width);
    logic [CMP_W-1:0] low_mask;
    low_mask = CMP_W'((1 << (width - 1)) - 1);
    return a[width-1] ^ b[width-1] ^ !at_most(b & low_mask, a & low_mask);
  endfunction

  // A ring smaller than the full size keeps full-width pointers and uses their
  // low bits, so its room is compared over the ring's own width. The used
  // count never reaches twice the ring, so the low bits hold it exactly.
  localparam int unsigned P_FIT_W = $clog2(P_GRANULES) + 1;
  localparam int unsigned C_FIT_W = $clog2(RING_GRANULES) + 1;

  if ((P_GRANULES != 2 ** (P_FIT_W - 1)) || (RING_GRANULES != 2 ** (C_FIT_W - 1))
      || (P_FIT_W > P_PTR_W) || (C_FIT_W > C_PTR_W)
      || (C_PTR_W > CMP_W) || (FC_DATA_W > CMP_W)) begin : g_bad_ring
    $error("frp_rx_buf: each ring must be a power of two within its pointer range");
  end

  // A TLP is written only if all of its payload fits below the oldest unread
  // granule, so a duplicate or a bad TLP never overwrites queued data.
  logic [C_PTR_W-1:0] release_q;
  logic [   SEGS-1:0] seg_fit;
  logic               open_fit_q;

  // The release pointer is registered to keep the tracker's logic off the
  // commit path. It only advances, and the space of any completion was
  // reserved many cycles before it arrives, so the old value never refuses
  // a completion that follows the rules.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= ring_release_i;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < SEGS; index++) begin
      unique case (seg_i[index].ring)
        RING_P:
        seg_fit[index] =
            ring_fit(CMP_W'(P_PTR_W'(seg_i[index].tail)), CMP_W'(p_free_ptr_i), P_FIT_W);
        RING_CPL: seg_fit[index] = ring_fit(CMP_W'(seg_i[index].tail), CMP_W'(release_q), C_FIT_W);
        default: seg_fit[index] = 1'b1;
      endcase
      if (index == 0) begin
        seg_fit[index] = open_fit_q;
      end
    end
  end

  // A TLP left open behind a rewind writes no more of its payload
  logic  rewind_p;
  logic  rewind_c;
  logic  behind_p_q;
  logic  behind_c_q;
  logic  open_start_fit;
  ring_e open_start_ring;

  always_comb begin
    open_start_fit  = 1'b1;
    open_start_ring = RING_NONE;
    for (int unsigned index = 0; index < SEGS; index++) begin
      if (open_seg_i == SEG_W'(index)) begin
        open_start_fit  = seg_fit[index];
        open_start_ring = seg_i[index].ring;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_fit_q <= 1'b1;
    end else if (clear_i) begin
      open_fit_q <= 1'b1;
    end else if (open_start_i) begin
      open_fit_q <= open_start_fit
                 && !((rewind_p || behind_p_q) && (open_start_ring == RING_P))
                 && !((rewind_c || behind_c_q) && (open_start_ring == RING_CPL));
    end
  end

  // The same checks per ending TLP, from the end pointer that stage B passes
  // with each end, so the commit needs no select by segment. The two rings
  // are kept apart so that neither pointer reaches the other queue's commit.
  // A TLP carried in from an earlier beat keeps the decision made at its start.
  logic [RX_SLOTS-1:0] p_fit;
  logic [RX_SLOTS-1:0] c_fit;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic p_room;
      logic c_room;
      p_room = ring_fit(CMP_W'(P_PTR_W'(tlp_end_i[slot].tail)), CMP_W'(p_free_ptr_i), P_FIT_W);
      c_room = ring_fit(CMP_W'(tlp_end_i[slot].tail), CMP_W'(release_q), C_FIT_W);
      p_fit[slot] = tlp_end_i[slot].carried ? open_fit_q : p_room;
      c_fit[slot] = tlp_end_i[slot].carried ? open_fit_q : c_room;
    end
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  logic [ STAMP_W-1:0]              p_count_q;
  logic [RX_SLOTS-1:0]              commit_p;
  logic [RX_SLOTS-1:0]              commit_np;
  logic [RX_SLOTS-1:0]              commit_c;
  logic [RX_SLOTS-1:0]              overflow;
  logic [RX_SLOTS-1:0]              credit_bad_tree;
  logic [RX_SLOTS-1:0]              counted;
  logic [RX_SLOTS-1:0][        1:0] fc_index;
  logic [RX_SLOTS-1:0][STAMP_W-1:0] stamp;
  logic [RX_SLOTS-1:0]              drop;
  logic [RX_SLOTS-1:0]              refused;
  logic [  PUSH_W-1:0]              p_posted;

  // A kept TLP that fails its checks stops the kept TLPs of its queue behind
  // it in the beat, and a posted one stops all of them, so the TLPs taken are
  // a prefix of the kept ones of each queue and their places and stamps come
  // from stage B. The failure is a receiver overflow or a completion without
  // space. The three queues are decided apart, so that a
  // completion's ring check never reaches a posted commit.
  always_comb begin
    logic stop_p;
    logic stop_np;
    logic stop_c;

    stop_p  = 1'b0;
    stop_np = 1'b0;
    stop_c  = 1'b0;

    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic credit_bad;
      logic kept;
      logic ok_p;
      logic ok_np;
      logic ok_c;
      /* verilator lint_off UNUSEDSIGNAL */
      // Local copy of the record, read field by field
      tlp_end_t tlp;
      /* verilator lint_on UNUSEDSIGNAL */
      tlp = tlp_end_i[slot];

      fc_index[slot] = (tlp.dest == RXQ_NP) ? 2'(FC_NP) : 2'(FC_P);
      counted[slot] = tlp.valid && tlp.ok && (tlp.dest inside {RXQ_P, RXQ_NP});

      // Receiver overflow against what this side advertised, with the
      // running sum of this type in the beat formed a stage earlier
      credit_bad = 1'b0;
      for (int unsigned kind = 0; kind < 2; kind++) begin
        logic hdr_short;
        logic data_short;
        hdr_short = diff_negative(CMP_W'(available_i[kind].hdr), CMP_W'(tlp.cum_hdr), FC_HDR_W);
        data_short = diff_negative(CMP_W'(available_i[kind].data), CMP_W'(tlp.cum_data), FC_DATA_W);
        if (counted[slot] && (fc_index[slot] == 2'(kind))) begin
          credit_bad = hdr_short || data_short;
        end
      end
      credit_bad_tree[slot] = credit_bad;

      // Header slots, counted against every kept TLP ahead in the beat. The
      // completion queue is shared, and the completions of VC1 are placed
      // behind every kept completion of VC0 in the beat (cq_base_i). They are
      // stopped when one of VC0 is refused, so the queue takes a prefix.
      kept = tlp.valid && tlp.keep;
      ok_p = ((pq_count_i + HQ_CNT_W'(tlp.pos)) < HQ_CNT_W'(PQ_HDRS)) && p_fit[slot] && !credit_bad
           && !(behind_p_q && (tlp.granules != '0));
      ok_np = ((npq_count_i + HQ_CNT_W'(tlp.pos)) < HQ_CNT_W'(NPQ_HDRS)) && !credit_bad;
      ok_c = ((cq_count_i + CQ_CNT_W'(cq_base_i) + CQ_CNT_W'(tlp.pos)) < CQ_CNT_W'(CPLQ_HDRS))
           && c_fit[slot] && !(behind_c_q && (tlp.granules != '0));

      commit_p[slot] = kept && (tlp.dest == RXQ_P) && ok_p && !stop_p;
      commit_np[slot] = kept && (tlp.dest == RXQ_NP) && ok_np && !stop_p && !stop_np;
      commit_c[slot] = kept && (tlp.dest == RXQ_CPL) && ok_c && !stop_p && !stop_c && !cq_stop_i;
      stop_p = stop_p || (kept && (tlp.dest == RXQ_P) && !ok_p);
      stop_np = stop_np || (kept && (tlp.dest == RXQ_NP) && !ok_np);
      stop_c = stop_c || (kept && (tlp.dest == RXQ_CPL) && !ok_c);

      // A dead TLP is counted here whatever its queue, which keeps it off
      // the completion refusals and the stop of VC1 completions behind them
      overflow[slot] = (counted[slot]
                        && (credit_bad || (tlp.keep && !(commit_p[slot] || commit_np[slot]))))
                     || (tlp.valid && tlp.stopped);

      // A completion that passed the early check always has its space, so
      // a refusal here is reported rather than lost without trace
      refused[slot] = kept && (tlp.dest == RXQ_CPL) && !commit_c[slot];
      stamp[slot] = p_count_q + STAMP_W'(tlp.posted_before);

      // Credits of an accepted TLP that is not queued are returned
      drop[slot] = counted[slot] && !(commit_p[slot] || commit_np[slot]);
    end
  end

  // ===========================================================================
  // Queue entries, packed in arrival order
  // ===========================================================================

  // Entry data is placed by the stage B positions alone, and only the push
  // counts depend on the commit decisions. Each queue's takes come from its
  // own commits, so no other queue's checks reach its count.
  logic    [RX_SLOTS-1:0] pq_take;
  logic    [RX_SLOTS-1:0] npq_take;
  logic    [RX_SLOTS-1:0] job_take;
  logic    [RX_SLOTS-1:0] job_slot;
  logic    [  PUSH_W-1:0] cq_push;
  rx_req_t [RX_SLOTS-1:0] pq_entry;
  rx_req_t [RX_SLOTS-1:0] npq_entry;
  rx_cpl_t [RX_SLOTS-1:0] cq_entry;
  job_t    [RX_SLOTS-1:0] job_entry;

  always_comb begin
    pq_entry  = '0;
    npq_entry = '0;
    cq_entry  = '0;
    job_entry = '0;
    for (int unsigned place = 0; place < RX_SLOTS; place++) begin
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        // Local copy of the record, read field by field
        tlp_end_t tlp;
        /* verilator lint_on UNUSEDSIGNAL */
        tlp = tlp_end_i[slot];
        if (tlp.valid && tlp.keep && (tlp.pos == PUSH_W'(place))) begin
          unique case (tlp.dest)
            RXQ_P:   pq_entry[place] = '{hdr: tlp.hdr, ur: 1'b0, stamp: stamp[slot]};
            RXQ_NP:  npq_entry[place] = '{hdr: tlp.hdr, ur: tlp.ur, stamp: stamp[slot]};
            RXQ_CPL: begin
              cq_entry[place] = '{
                  hdr: tlp.hdr,
                  vc: VC,
                  granule: tlp.base[C_PTR_W-2:0],
                  stamp: stamp[slot]
              };
            end
            default: cq_entry[place] = cq_entry[place];
          endcase
        end
        if (tlp.valid && tlp.keep && (tlp.dest == RXQ_P) && (tlp.granules != '0)
            && (tlp.job_pos == PUSH_W'(place))) begin
          job_entry[place] = '{base: P_PTR_W'(tlp.base), granules: tlp.granules};
        end
      end
    end
  end

  always_comb begin
    pq_take  = '0;
    npq_take = '0;
    job_take = '0;
    cq_push  = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      job_slot[slot] = (tlp_end_i[slot].granules != '0);
      cq_push = cq_push + PUSH_W'(commit_c[slot]);
      for (int unsigned place = 0; place < RX_SLOTS; place++) begin
        if (tlp_end_i[slot].pos == PUSH_W'(place)) begin
          pq_take[place]  = pq_take[place] || commit_p[slot];
          npq_take[place] = npq_take[place] || commit_np[slot];
        end
        if (job_slot[slot] && (tlp_end_i[slot].job_pos == PUSH_W'(place))) begin
          job_take[place] = job_take[place] || commit_p[slot];
        end
      end
    end
  end

  // Posted count steps
  //
  // The posted takes are packed from place 0, so their count is where they
  // end. The stamp count and the discard count are formed for every count
  // from registers, and the takes only pick one.
  logic [   RX_SLOTS:0]                p_end;
  logic [   RX_SLOTS:0][  STAMP_W-1:0] p_count_step;
  logic [   RX_SLOTS:0][DISCARD_W-1:0] discard_step;
  logic [  STAMP_W-1:0]                p_count_d;
  logic [DISCARD_W-1:0]                discard_d;

  assign p_end = packed_end(pq_take);

  always_comb begin
    for (int unsigned step = 0; step <= RX_SLOTS; step++) begin
      p_count_step[step] = p_count_q + STAMP_W'(step);
      discard_step[step] = DISCARD_W'(pq_count_i) + DISCARD_W'(step);
    end

    p_posted  = '0;
    p_count_d = '0;
    discard_d = '0;
    for (int unsigned step = 0; step <= RX_SLOTS; step++) begin
      p_posted  = p_posted | (PUSH_W'(step) & {PUSH_W{p_end[step]}});
      p_count_d = p_count_d | (p_count_step[step] & {STAMP_W{p_end[step]}});
      discard_d = discard_d | (discard_step[step] & {DISCARD_W{p_end[step]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_count_q <= '0;
    end else if (clear_i) begin
      p_count_q <= '0;
    end else begin
      p_count_q <= p_count_d;
    end
  end

  // ===========================================================================
  // Rewind
  // ===========================================================================

  // The TLPs committed to a ring in a beat are a prefix of its kept TLPs, so
  // the first one refused sits at the place where the commits end, and its
  // base is the end of the last one committed. The beat behind a rewind was
  // placed from the old pointer, and its refusals rewind nothing.
  logic [RX_SLOTS-1:0]               c_take;
  logic [  RX_SLOTS:0]               c_end;
  logic [  RX_SLOTS:0]               p_kept_at;
  logic [  RX_SLOTS:0]               c_kept_at;
  logic [  RX_SLOTS:0][C_PTR_W-1:0]  p_base_at;
  logic [  RX_SLOTS:0][C_PTR_W-1:0]  c_base_at;
  logic [   C_PTR_W-1:0]             rewind_p_ptr;
  logic [   C_PTR_W-1:0]             rewind_c_ptr;

  always_comb begin
    c_take    = '0;
    p_kept_at = '0;
    c_kept_at = '0;
    p_base_at = '0;
    c_base_at = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic kept;
      kept = tlp_end_i[slot].valid && tlp_end_i[slot].keep;
      for (int unsigned place = 0; place < RX_SLOTS; place++) begin
        if (tlp_end_i[slot].pos == PUSH_W'(place)) begin
          c_take[place] = c_take[place] || commit_c[slot];
          if (kept && (tlp_end_i[slot].dest == RXQ_P)) begin
            p_kept_at[place] = 1'b1;
            p_base_at[place] = tlp_end_i[slot].base;
          end
          if (kept && (tlp_end_i[slot].dest == RXQ_CPL)) begin
            c_kept_at[place] = 1'b1;
            c_base_at[place] = tlp_end_i[slot].base;
          end
        end
      end
    end
  end

  assign c_end = packed_end(c_take);

  always_comb begin
    rewind_p     = 1'b0;
    rewind_c     = 1'b0;
    rewind_p_ptr = '0;
    rewind_c_ptr = '0;
    for (int unsigned step = 0; step <= RX_SLOTS; step++) begin
      rewind_p     = rewind_p || (p_end[step] && p_kept_at[step]);
      rewind_c     = rewind_c || (c_end[step] && c_kept_at[step]);
      rewind_p_ptr = rewind_p_ptr | (p_base_at[step] & {C_PTR_W{p_end[step]}});
      rewind_c_ptr = rewind_c_ptr | (c_base_at[step] & {C_PTR_W{c_end[step]}});
    end
    rewind_p = rewind_p && !behind_p_q;
    rewind_c = rewind_c && !behind_c_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_p_q <= 1'b0;
      behind_c_q <= 1'b0;
    end else if (clear_i) begin
      behind_p_q <= 1'b0;
      behind_c_q <= 1'b0;
    end else begin
      behind_p_q <= rewind_p;
      behind_c_q <= rewind_c;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign seg_fit_o      = seg_fit;
  assign pq_take_o      = pq_take;
  assign npq_take_o     = npq_take;
  assign job_take_o     = job_take;
  assign cq_push_o      = cq_push;
  assign cq_take_o      = c_take;
  assign pq_entry_o     = pq_entry;
  assign npq_entry_o    = npq_entry;
  assign cq_entry_o     = cq_entry;
  assign job_entry_o    = job_entry;
  assign p_count_o      = p_count_q;
  assign discard_next_o = discard_d;
  assign overflow_o     = overflow;
  assign refused_o      = refused;
  assign drop_o         = drop;
  assign fc_index_o     = fc_index;
  assign rewind_p_o     = rewind_p;
  assign rewind_p_ptr_o = P_PTR_W'(rewind_p_ptr);
  assign rewind_c_o     = rewind_c;
  assign rewind_c_ptr_o = rewind_c_ptr;

  // Subtract forms of the room and credit checks, read by assertions only
  logic [    SEGS-1:0] seg_fit_sub;
  logic [RX_SLOTS-1:0] p_fit_sub;
  logic [RX_SLOTS-1:0] c_fit_sub;
  logic [RX_SLOTS-1:0] credit_bad_sub;

  // The room compares read the low bits of the used count, which hold it
  // only while a written segment ends within twice its ring of the oldest
  // unread granule.
  logic [    SEGS-1:0] seg_span_ok;

  always_comb begin
    for (int unsigned index = 0; index < SEGS; index++) begin
      logic [P_PTR_W-1:0] p_used;
      logic [C_PTR_W-1:0] c_used;
      p_used = P_PTR_W'(seg_i[index].tail) - p_free_ptr_i;
      c_used = seg_i[index].tail - release_q;
      seg_span_ok[index] = !seg_i[index].valid
                         || ((seg_i[index].ring == RING_P) && (32'(p_used) < 2 * P_GRANULES))
                         || ((seg_i[index].ring == RING_CPL) && (32'(c_used) < 2 * RING_GRANULES))
                         || ((seg_i[index].ring != RING_P) && (seg_i[index].ring != RING_CPL));
      unique case (seg_i[index].ring)
        RING_P:   seg_fit_sub[index] = (P_FIT_W'(p_used) <= P_FIT_W'(P_GRANULES));
        RING_CPL: seg_fit_sub[index] = (C_FIT_W'(c_used) <= C_FIT_W'(RING_GRANULES));
        default:  seg_fit_sub[index] = 1'b1;
      endcase
      if (index == 0) begin
        seg_fit_sub[index] = open_fit_q;
      end
    end

    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic [P_FIT_W-1:0] p_used;
      logic [C_FIT_W-1:0] c_used;
      p_used = P_FIT_W'(P_PTR_W'(tlp_end_i[slot].tail) - p_free_ptr_i);
      c_used = C_FIT_W'(tlp_end_i[slot].tail - release_q);
      p_fit_sub[slot] = tlp_end_i[slot].carried ? open_fit_q : (p_used <= P_FIT_W'(P_GRANULES));
      c_fit_sub[slot] = tlp_end_i[slot].carried ? open_fit_q : (c_used <= C_FIT_W'(RING_GRANULES));

      credit_bad_sub[slot] = 1'b0;
      for (int unsigned kind = 0; kind < 2; kind++) begin
        fc_credit_t limit;
        limit.hdr  = available_i[kind].hdr - FC_HDR_W'(tlp_end_i[slot].cum_hdr);
        limit.data = available_i[kind].data - tlp_end_i[slot].cum_data;
        if (counted[slot] && (fc_index[slot] == 2'(kind))) begin
          credit_bad_sub[slot] = limit.hdr[FC_HDR_W-1] || limit.data[FC_DATA_W-1];
        end
      end
    end
  end

  `FRP_ASSERT(a_rxb_open_fit_known, !$isunknown(open_fit_q))
  `FRP_ASSERT(a_rxb_places_match, $countones(pq_take) == int'(p_posted))
  `FRP_ASSERT(a_rxb_fit_tree,
              (seg_fit == seg_fit_sub) && (p_fit == p_fit_sub) && (c_fit == c_fit_sub))
  `FRP_ASSERT(a_rxb_credit_tree, credit_bad_tree == credit_bad_sub)
  `FRP_ASSERT(a_rxb_ring_span, &seg_span_ok)
  `FRP_ASSERT(a_rxb_posted_packed, (pq_take & (pq_take + 1'b1)) == '0)
  `FRP_ASSERT(a_rxb_cpl_packed, (c_take & (c_take + 1'b1)) == '0)
  `FRP_ASSERT(a_rxb_cpl_takes_match, $countones(c_take) == int'(cq_push))
  `FRP_ASSERT(a_rxb_rewind_count,
              (rewind_c || behind_c_q)
              || (int'($countones(c_take)) == $countones(c_kept_at)))
  `FRP_ASSERT(a_rxb_p_count_step, p_count_d == p_count_q + STAMP_W'($countones(commit_p)))
  `FRP_ASSERT(a_rxb_discard_step,
              discard_d == DISCARD_W'(pq_count_i) + DISCARD_W'($countones(commit_p)))
  `FRP_ASSERT(a_rxb_takes_match,
              ($countones(npq_take) == $countones(commit_np))
              && ($countones(job_take) == $countones(commit_p & job_slot)))

endmodule
