// =============================================================================
// frp_rx_buf_front.sv : receive TLP framing, payload runs and allocation
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_front
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
#(
    parameter vc_e VC = VC0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        block_i,
    input  rx_chk_beat_t                rx_chk_i,
    input  logic         [RX_SLOTS-1:0] cpl_pass_i,
    input  logic                        rewind_p_i,
    input  logic         [ P_PTR_W-1:0] rewind_p_ptr_i,
    input  logic                        rewind_c_i,
    input  logic         [ C_PTR_W-1:0] rewind_c_ptr_i,
    output logic                        valid_o,
    output logic         [  BEAT_W-1:0] data_o,
    output seg_t         [    SEGS-1:0] seg_o,
    output tlp_end_t     [RX_SLOTS-1:0] end_o,
    output logic                        open_start_o,
    output logic         [   SEG_W-1:0] open_seg_o,
    output rcv_credit_t                 rcv_o,
    output logic         [RX_SLOTS-1:0][HDR_W-1:0] hdr_o
);

  localparam int unsigned COUNT_W = $clog2(RX_SLOTS + 1);
  localparam int unsigned SLOT_W = $clog2(RX_SLOTS);
  localparam int unsigned LEN_EFF_W = LEN_W + 1;
  localparam int unsigned OFFSET_MAX = (1 << (OFFSET_W - 1)) - BEAT_DWS - 1;

  // ===========================================================================
  // Stage A: start DW decode
  // ===========================================================================

  logic                                    a_valid_q;
  logic      [RX_SLOTS-1:0]                a_sop_q;
  logic      [RX_SLOTS-1:0][    POS_W-1:0] a_sop_pos_q;
  logic      [RX_SLOTS-1:0]                a_hdr4_q;
  logic      [RX_SLOTS-1:0]                a_has_data_q;
  logic      [RX_SLOTS-1:0][    LEN_W-1:0] a_length_q;
  rx_queue_e [RX_SLOTS-1:0]                a_queue_q;
  logic      [RX_SLOTS-1:0]                a_eop_q;
  logic      [RX_SLOTS-1:0][    POS_W-1:0] a_eop_pos_q;
  logic      [RX_SLOTS-1:0]                a_ok_q;
  logic      [RX_SLOTS-1:0]                a_keep_q;
  logic      [RX_SLOTS-1:0]                a_ur_q;
  rx_queue_e [RX_SLOTS-1:0]                a_eop_queue_q;
  logic      [RX_SLOTS-1:0][    HDR_W-1:0] a_hdr_q;
  logic      [  BEAT_W-1:0]                a_data_q;

  logic      [RX_SLOTS-1:0]                sop;
  logic      [RX_SLOTS-1:0]                eop;
  logic      [RX_SLOTS-1:0]                hdr4;
  logic      [RX_SLOTS-1:0]                has_data;
  logic      [RX_SLOTS-1:0][    LEN_W-1:0] length;

  assign sop = rx_chk_i.beat.sop & {RX_SLOTS{rx_chk_i.beat.valid}};
  assign eop = rx_chk_i.beat.eop & {RX_SLOTS{rx_chk_i.beat.valid}};

  // TLPs of the other VC
  //
  // Each VC has its own front, which sees every TLP of the beat for the
  // framing and files those of the other VC under no queue, so they take
  // no ring space, no credit and no queue place here.
  rx_queue_e [RX_SLOTS-1:0] sop_queue;
  rx_queue_e [RX_SLOTS-1:0] eop_queue;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      sop_queue[slot] = (rx_chk_i.sop_vc[slot] == VC) ? rx_queue_e'(rx_chk_i.sop_queue[slot])
                                                       : RXQ_NONE;
      eop_queue[slot] = (rx_chk_i.eop_vc[slot] == VC) ? rx_queue_e'(rx_chk_i.eop_queue[slot])
                                                       : RXQ_NONE;
    end
  end

  for (genvar slot = 0; slot < RX_SLOTS; slot++) begin : g_start
    tlp_hdr_t start_hdr;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only Fmt and Length are needed at the start
    hdr_dw0_t start_dw0;
    /* verilator lint_on UNUSEDSIGNAL */

    assign start_hdr = {
      {(HDR_W - DW_W) {1'b0}}, rx_chk_i.beat.data[rx_chk_i.beat.sop_pos[slot]*DW_W+:DW_W]
    };
    assign start_dw0 = frp_hdr_dw0(start_hdr);
    assign hdr4[slot]     = frp_fmt_4dw(start_dw0.fmt);
    assign has_data[slot] = frp_fmt_has_data(start_dw0.fmt);
    assign length[slot]   = start_dw0.length;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_sop_q   <= '0;
      a_eop_q   <= '0;
    end else if (clear_i) begin
      a_valid_q <= 1'b0;
      a_sop_q   <= '0;
      a_eop_q   <= '0;
    end else begin
      a_valid_q <= rx_chk_i.beat.valid;
      a_sop_q   <= sop;
      a_eop_q   <= eop;
    end
  end

  always_ff @(posedge clk_i) begin
    a_sop_pos_q  <= rx_chk_i.beat.sop_pos;
    a_hdr4_q     <= hdr4;
    a_has_data_q <= has_data;
    a_length_q   <= length;
    a_eop_pos_q  <= rx_chk_i.beat.eop_pos;
    a_ok_q      <= rx_chk_i.beat.eop_ok;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      a_keep_q[slot] <= !rx_chk_i.eop_drop[slot]
                     && ((eop_queue[slot] != RXQ_CPL) || cpl_pass_i[slot]);
    end
    a_ur_q   <= rx_chk_i.eop_ur;
    a_hdr_q  <= rx_chk_i.beat.eop_hdr;
    a_data_q <= rx_chk_i.beat.data;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      a_queue_q[slot]     <= sop_queue[slot];
      a_eop_queue_q[slot] <= eop_queue[slot];
    end
  end

  // Headers of the beat at stage A, also read by the stray completion log
  assign hdr_o = a_hdr_q;

  // Lengths and granule counts
  //
  // These are formed from the stage A registers rather than ahead of them.
  // The inputs arrive late in the cycle, and the round-up adder after the
  // start DW select put the granule counts past the clock in layout.
  logic [RX_SLOTS-1:0][LEN_EFF_W-1:0] start_len;
  logic [RX_SLOTS-1:0][   GCNT_W-1:0] start_gran;
  logic [RX_SLOTS-1:0][   GCNT_W-1:0] end_gran;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      start_len[slot]  = (a_length_q[slot] == '0) ? LEN_EFF_W'(1 << LEN_W)
                                                  : LEN_EFF_W'(a_length_q[slot]);
      start_gran[slot] = length_granules(a_has_data_q[slot], a_length_q[slot]);
      end_gran[slot]   = tlp_granules(a_hdr_q[slot]);
    end
  end

  // ===========================================================================
  // Stage B: pairing
  // ===========================================================================

  // Segment 0 is the TLP open at the beat start, segment m + 1 the start in
  // slot m. End slot k closes segment k with an open TLP, else k + 1.
  logic                                       open_q;
  ring_e                                      open_ring_q;
  logic signed [ OFFSET_W-1:0]                open_offset_q;
  logic        [LEN_EFF_W-1:0]                open_len_q;
  logic        [   GCNT_W-1:0]                open_gran_q;
  logic        [  C_PTR_W-1:0]                open_base_q;
  logic                                       open_dead_q;
  logic        [  P_PTR_W-1:0]                alloc_p_q;
  logic        [  C_PTR_W-1:0]                alloc_c_q;

  logic        [  COUNT_W-1:0]                sop_count;
  logic        [  COUNT_W-1:0]                eop_count;
  logic                                       open_d;
  logic                                       last_start_open;
  logic        [   SLOT_W-1:0]                last_start;
  logic        [    POS_W-1:0]                last_pos;
  logic                                       last_hdr4;
  logic        [     SEGS-1:0]                seg_live;
  logic        [     SEGS-1:0]                seg_ended;
  logic        [     SEGS-1:0][    POS_W-1:0] seg_end_pos;
  logic        [     SEGS-1:0]                seg_keep;
  logic        [     SEGS-1:0]                seg_dead;
  ring_e       [     SEGS-1:0]                seg_ring;
  logic        [     SEGS-1:0][   GCNT_W-1:0] seg_gran;
  logic        [     SEGS-1:0][LEN_EFF_W-1:0] seg_len;

  always_comb begin
    sop_count = '0;
    eop_count = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      sop_count += COUNT_W'(a_sop_q[slot]);
      eop_count += COUNT_W'(a_eop_q[slot]);
    end
  end

  assign last_start      = SLOT_W'(sop_count - COUNT_W'(1));
  assign last_start_open = (sop_count != '0) && (eop_count <= sop_count - COUNT_W'(!open_q));
  assign open_d          = (COUNT_W'(open_q) + sop_count) > eop_count;

  function automatic ring_e queue_ring(input rx_queue_e queue);
    unique case (queue)
      RXQ_P:   return RING_P;
      RXQ_CPL: return RING_CPL;
      default: return RING_NONE;
    endcase
  endfunction

  always_comb begin
    seg_live    = '0;
    seg_ended   = '0;
    seg_end_pos = '1;
    seg_keep    = '0;
    seg_dead    = '0;
    seg_ring    = '{default: RING_NONE};
    seg_gran    = '0;
    seg_len     = '0;

    seg_live[0] = open_q;
    seg_ring[0] = open_ring_q;
    seg_gran[0] = open_gran_q;
    seg_len[0]  = open_len_q;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      seg_live[slot+1] = a_sop_q[slot];
      seg_ring[slot+1] = queue_ring(a_queue_q[slot]);
      seg_gran[slot+1] = start_gran[slot];
      seg_len[slot+1]  = start_len[slot];
    end

    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic [SEG_W-1:0] seg;
      seg = SEG_W'(slot) + SEG_W'(!open_q);
      if (a_eop_q[slot]) begin
        seg_ended[seg] = 1'b1;
        seg_end_pos[seg] = a_eop_pos_q[slot];
        seg_keep[seg]    = a_ok_q[slot] && a_keep_q[slot] && (a_eop_queue_q[slot] != RXQ_NONE);
      end
    end

    // An open TLP placed behind a rewind ends unkept and takes no space
    seg_dead[0] = seg_keep[0] && open_dead_q;
    seg_keep[0] = seg_keep[0] && !open_dead_q;
  end

  // ===========================================================================
  // Stage B: allocation
  // ===========================================================================

  // A TLP takes its place from the end of every kept TLP before it. The ones
  // ahead have all ended by its start, so no space is left between TLPs. Each
  // place is one sum of masked lengths, which maps to an adder tree.
  //
  // Containment is left out to keep it off these sums. A TLP that would have
  // been kept still takes its place and is written if it fits, but it is never
  // committed, and the clear at the end of containment resets every pointer.
  logic [   SEGS-1:0]              taken_p;
  logic [   SEGS-1:0]              taken_c;
  logic [   SEGS-1:0][C_PTR_W-1:0] seg_base;
  logic [P_PTR_W-1:0]              alloc_p_d;
  logic [C_PTR_W-1:0]              alloc_c_d;

  always_comb begin
    for (int unsigned seg = 0; seg < SEGS; seg++) begin
      logic taken;
      taken        = seg_ended[seg] && seg_keep[seg] && seg_live[seg];
      taken_p[seg] = taken && (seg_ring[seg] == RING_P);
      taken_c[seg] = taken && (seg_ring[seg] == RING_CPL);
    end

    seg_base    = '0;
    seg_base[0] = open_base_q;
    for (int unsigned seg = 1; seg < SEGS; seg++) begin
      logic [P_PTR_W-1:0] sum_p;
      logic [C_PTR_W-1:0] sum_c;
      sum_p = alloc_p_q;
      sum_c = alloc_c_q;
      for (int unsigned ahead = 0; ahead < seg; ahead++) begin
        sum_p = sum_p + (taken_p[ahead] ? P_PTR_W'(seg_gran[ahead]) : '0);
        sum_c = sum_c + (taken_c[ahead] ? C_PTR_W'(seg_gran[ahead]) : '0);
      end
      seg_base[seg] = (seg_ring[seg] == RING_CPL) ? sum_c : C_PTR_W'(sum_p);
    end

    alloc_p_d = alloc_p_q;
    alloc_c_d = alloc_c_q;
    for (int unsigned seg = 0; seg < SEGS; seg++) begin
      alloc_p_d = alloc_p_d + (taken_p[seg] ? P_PTR_W'(seg_gran[seg]) : '0);
      alloc_c_d = alloc_c_d + (taken_c[seg] ? C_PTR_W'(seg_gran[seg]) : '0);
    end
  end

  // ===========================================================================
  // Stage B: payload runs
  // ===========================================================================

  seg_t        [    SEGS-1:0] seg_d;
  logic signed [OFFSET_W-1:0] open_offset_d;

  always_comb begin
    for (int unsigned seg = 0; seg < SEGS; seg++) begin
      logic signed [OFFSET_W-1:0] offset;
      logic signed [OFFSET_W-1:0] lo;
      logic signed [OFFSET_W-1:0] hi;
      logic signed [OFFSET_W-1:0] hi_len;
      if (seg == 0) begin
        offset = open_offset_q;
      end else begin
        offset = -OFFSET_W'(a_sop_pos_q[seg-1]) - (a_hdr4_q[seg-1] ? OFFSET_W'(4) : OFFSET_W'(3));
      end
      lo     = (offset < 0) ? -offset : '0;
      hi     = seg_ended[seg] ? OFFSET_W'(seg_end_pos[seg]) : OFFSET_W'(BEAT_DWS - 1);
      hi_len = OFFSET_W'(seg_len[seg]) - OFFSET_W'(1) - offset;
      if (hi_len < hi) begin
        hi = hi_len;
      end
      // A TLP that ends here unkept writes nothing, because the next TLP
      // takes the same place and may be written in this beat too.
      seg_d[seg].valid    = seg_live[seg] && (seg_ring[seg] != RING_NONE) && (seg_gran[seg] != '0)
                          && !(seg_ended[seg] && !seg_keep[seg])
                          && (lo <= OFFSET_W'(BEAT_DWS - 1)) && (lo <= hi);
      seg_d[seg].ring = seg_ring[seg];
      seg_d[seg].lo = POS_W'(lo);
      seg_d[seg].hi = POS_W'(hi);
      seg_d[seg].dst = {seg_base[seg][C_PTR_W-2:0], 2'b00} + DWA_W'(lo + offset);
      seg_d[seg].start = (seg > 0);
      seg_d[seg].base = seg_base[seg];
      seg_d[seg].tail = seg_base[seg] + C_PTR_W'(seg_gran[seg]);
      seg_d[seg].granules = seg_gran[seg];
    end
  end

  // Last start of the beat, by constant indices
  always_comb begin
    last_pos  = '0;
    last_hdr4 = 1'b0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      if (last_start == SLOT_W'(slot)) begin
        last_pos  = a_sop_pos_q[slot];
        last_hdr4 = a_hdr4_q[slot];
      end
    end
  end

  // Offset of the TLP left open, saturated well past any legal length
  always_comb begin
    open_offset_d = open_offset_q;
    if (last_start_open) begin
      open_offset_d = OFFSET_W'(BEAT_DWS) - OFFSET_W'(last_pos)
                    - (last_hdr4 ? OFFSET_W'(4) : OFFSET_W'(3));
    end else if (open_q && (open_offset_q < $signed(OFFSET_W'(OFFSET_MAX)))) begin
      open_offset_d = open_offset_q + OFFSET_W'(BEAT_DWS);
    end
  end

  // Rewind
  //
  // The commit stage refuses a kept TLP one cycle after its place was taken
  // here, and then sets the ring's pointer back to the end of the last TLP
  // it committed. This beat was placed behind the refused TLP, so the commit
  // refuses its TLPs of that ring in the next cycle, and the TLP left open
  // behind it is marked dead and ends unkept.
  logic  open_next;
  ring_e open_ring_next;
  logic  open_dead_d;

  always_comb begin
    open_next      = a_valid_q ? open_d : open_q;
    open_ring_next = open_ring_q;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      if (a_valid_q && last_start_open && (last_start == SLOT_W'(slot))) begin
        open_ring_next = seg_ring[slot+1];
      end
    end

    open_dead_d = open_dead_q && !(a_valid_q && (last_start_open || !open_d));
    if (open_next && ((rewind_p_i && (open_ring_next == RING_P))
                      || (rewind_c_i && (open_ring_next == RING_CPL)))) begin
      open_dead_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_ring_q   <= RING_NONE;
      open_offset_q <= '0;
      open_len_q    <= '0;
      open_gran_q   <= '0;
      open_base_q   <= '0;
      open_dead_q   <= 1'b0;
      alloc_p_q     <= '0;
      alloc_c_q     <= '0;
    end else if (clear_i) begin
      open_q        <= 1'b0;
      open_ring_q   <= RING_NONE;
      open_offset_q <= '0;
      open_len_q    <= '0;
      open_gran_q   <= '0;
      open_base_q   <= '0;
      open_dead_q   <= 1'b0;
      alloc_p_q     <= '0;
      alloc_c_q     <= '0;
    end else begin
      open_dead_q <= open_dead_d;
      alloc_p_q   <= rewind_p_i ? rewind_p_ptr_i : alloc_p_d;
      alloc_c_q   <= rewind_c_i ? rewind_c_ptr_i : alloc_c_d;
      if (a_valid_q) begin
        open_q        <= open_d;
        open_offset_q <= open_offset_d;
        for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
          if (last_start_open && (last_start == SLOT_W'(slot))) begin
            open_ring_q <= seg_ring[slot+1];
            open_len_q  <= seg_len[slot+1];
            open_gran_q <= seg_gran[slot+1];
            open_base_q <= seg_base[slot+1];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage B: credits received
  // ===========================================================================

  // Each ending TLP that the data link accepted counts against its type. The
  // running sum of its own type up to and including it is formed here as
  // one sum of masked terms per slot, so the commit stage only compares.
  logic        [RX_SLOTS-1:0]                counted;
  logic        [RX_SLOTS-1:0]                counted_np;
  logic        [RX_SLOTS-1:0][   PUSH_W-1:0] cum_hdr;
  logic        [RX_SLOTS-1:0][FC_DATA_W-1:0] cum_data;
  rcv_credit_t                               rcv_d;

  // Containment only masks the totals. The running sums are read only for a
  // TLP that counts, and none does while it is active.
  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      counted[slot] = a_valid_q && a_eop_q[slot] && a_ok_q[slot]
                    && (a_eop_queue_q[slot] inside {RXQ_P, RXQ_NP});
      counted_np[slot] = (a_eop_queue_q[slot] == RXQ_NP);
    end

    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      cum_hdr[slot]  = '0;
      cum_data[slot] = '0;
      for (int unsigned ahead = 0; ahead <= slot; ahead++) begin
        logic same;
        same           = counted[ahead] && (counted_np[ahead] == counted_np[slot]);
        cum_hdr[slot]  = cum_hdr[slot] + PUSH_W'(same);
        cum_data[slot] = cum_data[slot] + (same ? FC_DATA_W'(end_gran[ahead]) : '0);
      end
    end

    rcv_d = '0;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        logic same;
        same             = counted[slot] && (counted_np[slot] == kind[0]);
        rcv_d.hdr[kind]  = rcv_d.hdr[kind] + PUSH_W'(same);
        rcv_d.data[kind] = rcv_d.data[kind] + (same ? FC_DATA_W'(end_gran[slot]) : '0);
      end
    end
    if (block_i) begin
      rcv_d = '0;
    end
  end

  // ===========================================================================
  // Stage B: queue positions
  // ===========================================================================

  // Place of each kept TLP among the kept TLPs of its queue ahead of it in the
  // beat, and the posted TLPs ahead of it for its stamp. The commit stage
  // takes only a prefix of the kept TLPs, so these hold for all it takes.
  logic [RX_SLOTS-1:0]             kept;
  logic [RX_SLOTS-1:0]             kept_job;
  logic [RX_SLOTS-1:0][PUSH_W-1:0] pos;
  logic [RX_SLOTS-1:0][PUSH_W-1:0] job_pos;
  logic [RX_SLOTS-1:0][PUSH_W-1:0] posted_before;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      kept[slot] = a_eop_q[slot] && a_ok_q[slot] && a_keep_q[slot] && !block_i
                 && (a_eop_queue_q[slot] != RXQ_NONE) && !((slot == 0) && open_q && open_dead_q);
      kept_job[slot] = kept[slot] && (a_eop_queue_q[slot] == RXQ_P) && (end_gran[slot] != '0);
    end

    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      pos[slot]           = '0;
      job_pos[slot]       = '0;
      posted_before[slot] = '0;
      for (int unsigned ahead = 0; ahead < slot; ahead++) begin
        pos[slot] = pos[slot]
                  + PUSH_W'(kept[ahead] && (a_eop_queue_q[ahead] == a_eop_queue_q[slot]));
        job_pos[slot] = job_pos[slot] + PUSH_W'(kept_job[ahead]);
        posted_before[slot] = posted_before[slot]
                            + PUSH_W'(kept[ahead] && (a_eop_queue_q[ahead] == RXQ_P));
      end
    end
  end

  // ===========================================================================
  // Stage B register
  // ===========================================================================

  logic                       b_valid_q;
  logic        [    SEGS-1:0] b_seg_valid_q;
  logic        [RX_SLOTS-1:0] b_end_valid_q;
  seg_t        [    SEGS-1:0] b_seg_data_q;
  tlp_end_t    [RX_SLOTS-1:0] b_end_data_q;
  logic        [  BEAT_W-1:0] b_data_q;
  seg_t        [    SEGS-1:0] b_seg_q;
  tlp_end_t    [RX_SLOTS-1:0] b_end_q;
  logic                       b_open_start_q;
  logic        [   SEG_W-1:0] b_open_seg_q;
  rcv_credit_t                b_rcv_q;
  tlp_end_t    [RX_SLOTS-1:0] end_d;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic [SEG_W-1:0] seg;
      seg                       = SEG_W'(slot) + SEG_W'(!open_q);
      end_d[slot].valid         = a_eop_q[slot];
      end_d[slot].ok            = a_ok_q[slot] && !block_i;
      end_d[slot].keep          = seg_keep[seg] && !block_i;
      end_d[slot].stopped       = seg_dead[seg] && !block_i;
      end_d[slot].ur            = a_ur_q[slot];
      end_d[slot].dest          = a_eop_queue_q[slot];
      end_d[slot].carried       = (slot == 0) && open_q;
      end_d[slot].ring          = seg_ring[seg];
      end_d[slot].base          = seg_base[seg];
      end_d[slot].tail          = seg_d[seg].tail;
      end_d[slot].granules      = end_gran[slot];
      end_d[slot].cum_hdr       = cum_hdr[slot];
      end_d[slot].cum_data      = cum_data[slot];
      end_d[slot].pos           = pos[slot];
      end_d[slot].job_pos       = job_pos[slot];
      end_d[slot].posted_before = posted_before[slot];
      end_d[slot].hdr           = a_hdr_q[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q      <= 1'b0;
      b_open_start_q <= 1'b0;
      b_rcv_q        <= '0;
      for (int unsigned seg = 0; seg < SEGS; seg++) begin
        b_seg_valid_q[seg] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        b_end_valid_q[slot] <= 1'b0;
      end
    end else if (clear_i) begin
      b_valid_q      <= 1'b0;
      b_open_start_q <= 1'b0;
      b_rcv_q        <= '0;
      for (int unsigned seg = 0; seg < SEGS; seg++) begin
        b_seg_valid_q[seg] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        b_end_valid_q[slot] <= 1'b0;
      end
    end else begin
      b_valid_q      <= a_valid_q;
      b_open_start_q <= a_valid_q && last_start_open;
      b_rcv_q        <= rcv_d;
      for (int unsigned seg = 0; seg < SEGS; seg++) begin
        b_seg_valid_q[seg] <= a_valid_q && seg_d[seg].valid;
      end
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        b_end_valid_q[slot] <= a_valid_q && end_d[slot].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    b_data_q     <= a_data_q;
    b_open_seg_q <= SEG_W'(last_start) + SEG_W'(1);
    b_seg_data_q <= seg_d;
    b_end_data_q <= end_d;
  end

  always_comb begin
    b_seg_q = b_seg_data_q;
    b_end_q = b_end_data_q;
    for (int unsigned seg = 0; seg < SEGS; seg++) begin
      b_seg_q[seg].valid = b_seg_valid_q[seg];
    end
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      b_end_q[slot].valid = b_end_valid_q[slot];
    end
  end

  assign valid_o      = b_valid_q;
  assign data_o       = b_data_q;
  assign seg_o        = b_seg_q;
  assign end_o        = b_end_q;
  assign open_start_o = b_open_start_q;
  assign open_seg_o   = b_open_seg_q;
  assign rcv_o        = b_rcv_q;

  `FRP_ASSERT(a_front_ends_paired, a_valid_q |-> (eop_count <= sop_count + COUNT_W'(open_q)))
  `FRP_ASSERT(a_front_open_ring_known, open_q |-> !$isunknown(open_ring_q))
  `FRP_ASSERT(a_front_dead_open, open_dead_q |-> open_q)
  for (genvar slot = 0; slot < RX_SLOTS; slot++) begin : g_gran_check
    `FRP_ASSERT(a_front_start_gran, (start_gran[slot] != '0) == a_has_data_q[slot])
  end

endmodule
