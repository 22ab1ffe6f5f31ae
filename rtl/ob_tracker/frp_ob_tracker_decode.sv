// =============================================================================
// frp_ob_tracker_decode.sv : AXI address register and window decode
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_decode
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
    input logic     [TICK_W-1:0] tick_i,
    input vc_state_e             vc1_state_i,

    // AXI address channel
    input  logic [  AXI_ID_W-1:0] a_id_i,
    input  logic [AXI_ADDR_W-1:0] a_addr_i,
    input  tc_t                   a_user_i,
    input  logic [           7:0] a_len_i,
    input  logic [           2:0] a_size_i,
    input  logic [           1:0] a_burst_i,
    input  logic                  a_valid_i,
    output logic                  a_ready_o,
    input  logic                  a_admit_i,
    output win_e                  a_win_o,

    // decoded burst
    output logic                       valid_o,
    input  logic                       done_i,
    output logic      [  AXI_ID_W-1:0] id_o,
    output logic      [AXI_ADDR_W-1:0] addr_o,
    output logic      [AXI_ADDR_W-1:0] end_o,
    output logic      [           7:0] len_o,
    output logic      [           2:0] size_o,
    output logic      [    TICK_W-1:0] tick_o,
    output win_e                       win_o,
    output tc_t                        tc_o,
    output vc_e                        vc_o,
    output logic                       vc_err_o,
    output logic                       link_o,
    output axi_resp_e                  resp_o,
    output logic                       alive_o,
    output logic                       busy_o,
    output logic                       vc1_o
);

  // ===========================================================================
  // Windows
  // ===========================================================================

  // The last byte of the ECAM window is formed in a register, so ECAM_BUSES
  // and the window end reach the decode one cycle after the other fields.
  // A window that runs past 2^64 ends at the top address. With no buses the
  // first byte is set above the last, because a last byte below a base of 0
  // cannot be held in 64 bits. All three windows then take the same
  // inclusive compare, and no carry reaches the compare paths.
  localparam int unsigned BUS_SHIFT = 20;
  localparam int unsigned TOP_SHIFT = BUS_SHIFT + 8;
  localparam int unsigned TOP_W = AXI_ADDR_W - TOP_SHIFT;

  logic                  ecam_on_q;
  logic [AXI_ADDR_W-1:0] ecam_last_q;
  logic                  ecam_borrow;
  logic [           7:0] ecam_buses_less;
  logic [           8:0] ecam_bus_sum;
  logic [           8:0] ecam_bus_less;
  logic [           8:0] ecam_bus;
  logic [AXI_ADDR_W-1:0] ecam_top_step;
  logic                  ecam_top_ones;
  logic [     TOP_W-1:0] ecam_top;
  logic                  ecam_over;
  logic [ BUS_SHIFT-1:0] ecam_low;
  logic [AXI_ADDR_W-1:0] ecam_first;

  // Last byte as base + (buses - 1) MiB + (1 MiB - 1), with the borrow of
  // the low bits taken from the bus count. The bus field is summed for
  // either borrow and the bits above it are stepped beside it, so the borrow
  // and the carry out of the bus field only select.
  assign ecam_borrow     = (cfg_i.ecam_base[BUS_SHIFT-1:0] == '0);
  assign ecam_buses_less = cfg_i.ecam_buses - 1'b1;
  assign ecam_bus_sum    = cfg_i.ecam_base[TOP_SHIFT-1:BUS_SHIFT] + cfg_i.ecam_buses;
  assign ecam_bus_less   = cfg_i.ecam_base[TOP_SHIFT-1:BUS_SHIFT] + ecam_buses_less;
  assign ecam_bus        = ecam_borrow ? ecam_bus_less : ecam_bus_sum;
  assign ecam_top_step   = frp_ob_increment(AXI_ADDR_W'(cfg_i.ecam_base[AXI_ADDR_W-1:TOP_SHIFT]));
  assign ecam_top_ones   = &cfg_i.ecam_base[AXI_ADDR_W-1:TOP_SHIFT];
  assign ecam_top        = ecam_bus[8] ? ecam_top_step[TOP_W-1:0]
                                       : cfg_i.ecam_base[AXI_ADDR_W-1:TOP_SHIFT];
  assign ecam_over       = ecam_bus[8] && ecam_top_ones;
  assign ecam_low        = cfg_i.ecam_base[BUS_SHIFT-1:0] - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecam_on_q   <= 1'b0;
      ecam_last_q <= '0;
    end else if (cfg_i.ecam_buses == '0) begin
      ecam_on_q   <= 1'b0;
      ecam_last_q <= '0;
    end else begin
      ecam_on_q   <= 1'b1;
      ecam_last_q <= ecam_over ? '1 : {ecam_top, ecam_bus[7:0], ecam_low};
    end
  end

  assign ecam_first = ecam_on_q ? cfg_i.ecam_base : '1;

  // Window bounds in compare order: mem_base, mem_limit, io_base, io_limit,
  // ECAM first and last byte
  localparam int unsigned BOUNDS = 6;
  localparam int unsigned HIGH_W = AXI_ADDR_W - SPAN_W;

  logic [BOUNDS-1:0][AXI_ADDR_W-1:0] bounds;

  assign bounds = {
    ecam_last_q,
    ecam_first,
    cfg_i.io_limit,
    cfg_i.io_base,
    cfg_i.mem_limit,
    cfg_i.mem_base
  };

  // Upper bits of an address against the upper bits of every bound
  function automatic logic [2*BOUNDS-1:0] high_compare(input logic [HIGH_W-1:0] high,
                                                       input logic [BOUNDS-1:0][AXI_ADDR_W-1:0] b);
    logic [BOUNDS-1:0] above;
    logic [BOUNDS-1:0] same;
    for (int n = 0; n < BOUNDS; n++) begin
      same[n] = (high == b[n][AXI_ADDR_W-1:SPAN_W]);
      above[n] = frp_ob_at_least(AXI_ADDR_W'(high), AXI_ADDR_W'(b[n][AXI_ADDR_W-1:SPAN_W])) &&
          !same[n];
    end
    return {above, same};
  endfunction

  // ===========================================================================
  // Byte compares
  // ===========================================================================

  // The AXI address is compared with every bound one byte at a time, and
  // the byte results are registered in every cycle. The next cycle joins
  // them into the start window and the upper compare of the last byte, so
  // only a byte compare follows the late address inputs.
  localparam int unsigned PART_W = 8;
  localparam int unsigned PARTS = AXI_ADDR_W / PART_W;
  localparam int unsigned LOW_PARTS = SPAN_W / PART_W;

  typedef logic [PARTS-1:0] parts_t;

  // Greater and equal of one byte, as a tree like frp_ob_at_least
  function automatic logic [1:0] part_order(input logic [PART_W-1:0] a, input logic [PART_W-1:0] b);
    logic [PART_W-1:0] greater;
    logic [PART_W-1:0] equal;
    greater = a & ~b;
    equal   = ~(a ^ b);
    for (int unsigned width = PART_W; width > 1; width = width >> 1) begin
      for (int unsigned pair = 0; pair < width / 2; pair++) begin
        greater[pair] = greater[2*pair+1] | (equal[2*pair+1] & greater[2*pair]);
        equal[pair]   = equal[2*pair+1] & equal[2*pair];
      end
    end
    return {greater[0], equal[0]};
  endfunction

  // Byte results joined from the top byte down
  function automatic logic [1:0] join_parts(input parts_t greater_in, input parts_t equal_in);
    parts_t greater;
    parts_t equal;
    greater = greater_in;
    equal   = equal_in;
    for (int unsigned width = PARTS; width > 1; width = width >> 1) begin
      for (int unsigned pair = 0; pair < width / 2; pair++) begin
        greater[pair] = greater[2*pair+1] | (equal[2*pair+1] & greater[2*pair]);
        equal[pair]   = equal[2*pair+1] & equal[2*pair];
      end
    end
    return {greater[0], equal[0]};
  endfunction

  logic [BOUNDS-1:0][PARTS-1:0] part_gt_q;
  logic [BOUNDS-1:0][PARTS-1:0] part_eq_q;

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < BOUNDS; n++) begin
      for (int k = 0; k < PARTS; k++) begin
        {part_gt_q[n][k], part_eq_q[n][k]} <= part_order(a_addr_i[k*PART_W+:PART_W],
                                                         bounds[n][k*PART_W+:PART_W]);
      end
    end
  end

  // Start address of the cycle before against every bound, whole and in
  // its upper 48 bits
  logic   [BOUNDS-1:0] start_gt;
  logic   [BOUNDS-1:0] start_eq;
  logic   [BOUNDS-1:0] start_above;
  logic   [BOUNDS-1:0] start_same;
  win_e                start_win;
  parts_t              high_parts;

  assign high_parts = ~parts_t'((1 << LOW_PARTS) - 1);

  always_comb begin
    for (int n = 0; n < BOUNDS; n++) begin
      {start_gt[n], start_eq[n]} = join_parts(part_gt_q[n], part_eq_q[n]);
      {start_above[n], start_same[n]} = join_parts(part_gt_q[n] & high_parts,
                                                   part_eq_q[n] | ~high_parts);
    end
    if ((start_gt[0] || start_eq[0]) && !start_gt[1]) begin
      start_win = WIN_MEM;
    end else if ((start_gt[2] || start_eq[2]) && !start_gt[3]) begin
      start_win = WIN_IO;
    end else if ((start_gt[4] || start_eq[4]) && !start_gt[5]) begin
      start_win = WIN_CFG;
    end else begin
      start_win = WIN_NONE;
    end
  end

  // ===========================================================================
  // Address register
  // ===========================================================================

  logic                         valid_q;
  logic                         alive_q;
  logic [         AXI_ID_W-1:0] id_q;
  logic [       AXI_ADDR_W-1:0] addr_q;
  logic [           SPAN_W-1:0] low_q;
  logic [AXI_ADDR_W-SPAN_W-1:0] high_q;
  logic                         end_ok_q;
  logic                         step_q;
  logic [         2*BOUNDS-1:0] high_cmp_q;
  logic [           SPAN_W-1:0] span_base_q;
  logic [             SPAN_W:0] span_len_q;
  logic [           PAGE_W-1:0] low_wide;
  logic [             SPAN_W:0] low_sum;
  logic [           SPAN_W-1:0] low;
  logic                         end_ok;
  logic                         step;
  logic [                  7:0] len_q;
  logic [                  2:0] size_q;
  logic                         incr_q;
  logic [           TICK_W-1:0] tick_q;
  win_e                         win_q;
  logic                         take;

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

  // No address is taken in the cycle of the containment clear, which would
  // drop it, and one being taken counts as busy so that containment cannot
  // see the tracker drained and clear in the next cycle. During containment
  // the tracker holds both channels while it waits to be seen drained.
  assign a_ready_o = live_q && !clear_i && !hold_i && (!valid_q || done_i) && a_admit_i;
  assign take      = a_valid_i && a_ready_o;

  // Window of the address offered in the cycle before, for the admission
  // check of the read side
  assign a_win_o = start_win;

  // The TC and its VC are looked up as the address is taken. A memory
  // burst whose TC is unmapped, or whose VC is not negotiated, gets DECERR.
  tc_t  user_q;
  vc_e  user_vc_q;
  logic user_ok_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      user_q    <= a_user_i;
      user_vc_q <= frp_tc_vc(cfg_i.vc, a_user_i);
      user_ok_q <= frp_tc_mapped(cfg_i.vc, a_user_i)
                && ((frp_tc_vc(cfg_i.vc, a_user_i) == VC0) || (vc1_state_i == VC_READY));
    end
  end

  // A burst stays alive only while DL_Up stays high from its acceptance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      alive_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      alive_q <= 1'b0;
    end else if (take) begin
      valid_q <= 1'b1;
      alive_q <= dl_up_i;
    end else begin
      if (done_i) begin
        valid_q <= 1'b0;
      end
      alive_q <= alive_q && dl_up_i;
    end
  end

  // The byte compares of a taken address are joined in the cycle after,
  // which uses the joined results at once and keeps them for later cycles
  logic fresh_q;
  win_e win;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      win_q <= start_win;
    end
  end

  assign win = fresh_q ? start_win : win_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      id_q   <= a_id_i;
      addr_q <= a_addr_i;
      len_q  <= a_len_i;
      size_q <= a_size_i;
      incr_q <= (a_burst_i == AXI_INCR);
      tick_q <= tick_i;
    end
  end

  // Last byte of the burst. Its low bits are summed in the cycle after the
  // address is offered, from the address with its size mask set and from
  // len shifted by size, both registered in every cycle. The upper bits are
  // those of the start address, so the decode cycle compares 16 bits only.
  // A carry out of the low sum means the burst crosses a 64 KiB boundary,
  // which AXI does not allow. The decode then waits two cycles, one to step
  // the upper bits and one to compare them again.
  always_ff @(posedge clk_i) begin
    span_base_q <= a_addr_i[SPAN_W-1:0] | SPAN_W'((SPAN_W'(1) << a_size_i) - 1'b1);
    span_len_q  <= (SPAN_W + 1)'(a_len_i) << a_size_i;
  end

  assign low_wide = frp_ob_page_add(PAGE_W'(span_base_q), PAGE_W'(span_len_q));
  assign low_sum  = low_wide[SPAN_W:0];
  assign low     = fresh_q ? low_sum[SPAN_W-1:0] : low_q;
  assign step    = fresh_q ? low_sum[SPAN_W] : step_q;
  assign end_ok  = fresh_q ? !low_sum[SPAN_W] : end_ok_q;

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      low_q <= low_sum[SPAN_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_ok_q <= 1'b1;
      step_q   <= 1'b0;
    end else if (clear_i) begin
      end_ok_q <= 1'b1;
      step_q   <= 1'b0;
    end else begin
      end_ok_q <= !step;
      step_q   <= 1'b0;
    end
  end

  // The step is a prefix increment, because a plain one of this width maps
  // to a ripple chain
  logic [AXI_ADDR_W-1:0] high_step;

  assign high_step = frp_ob_increment(AXI_ADDR_W'(high_q));

  // The held or stepped value is kept as a net, because synthesis
  // otherwise folds the late take select into the increment
  (* keep *) logic [HIGH_W-1:0] high_hold;

  assign high_hold = step ? high_step[HIGH_W-1:0] : high_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      high_q <= a_addr_i[AXI_ADDR_W-1:SPAN_W];
    end else begin
      high_q <= high_hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      high_cmp_q <= {start_above, start_same};
    end else if (!step_q && !end_ok_q) begin
      high_cmp_q <= high_compare(high_q, bounds);
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic              up;
  logic              win_ok;
  logic              is_mem;
  logic [BOUNDS-1:0] above;
  logic [BOUNDS-1:0] same;
  logic [BOUNDS-1:0] low_ge;
  logic [BOUNDS-1:0] low_le;
  logic [BOUNDS-1:0] end_ge;
  logic [BOUNDS-1:0] end_le;
  win_e              win_end;

  assign {above, same} = fresh_q ? {start_above, start_same} : high_cmp_q;

  // Last byte against every bound, from the registered upper compare
  always_comb begin
    for (int n = 0; n < BOUNDS; n++) begin
      low_ge[n] = frp_ob_at_least(AXI_ADDR_W'(low), AXI_ADDR_W'(bounds[n][SPAN_W-1:0]));
      low_le[n] = frp_ob_at_least(AXI_ADDR_W'(bounds[n][SPAN_W-1:0]), AXI_ADDR_W'(low));
      end_ge[n] = above[n] || (same[n] && low_ge[n]);
      end_le[n] = (!above[n] && !same[n]) || (same[n] && low_le[n]);
    end
    if (end_ge[0] && end_le[1]) begin
      win_end = WIN_MEM;
    end else if (end_ge[2] && end_le[3]) begin
      win_end = WIN_IO;
    end else if (end_ge[4] && end_le[5]) begin
      win_end = WIN_CFG;
    end else begin
      win_end = WIN_NONE;
    end
  end

  assign up      = dl_up_i && alive_q && !contain_i;
  assign end_o   = {high_q, low};
  assign valid_o = valid_q && end_ok;
  assign id_o    = id_q;
  assign addr_o  = addr_q;
  assign len_o   = len_q;
  assign size_o  = size_q;
  assign tick_o  = tick_q;
  assign win_o   = win;
  assign is_mem   = (win == WIN_MEM);
  assign win_ok   = (win != WIN_NONE) && (win == win_end);
  assign tc_o     = is_mem ? user_q : '0;
  assign vc_o     = is_mem ? user_vc_q : VC0;
  assign vc_err_o = up && incr_q && win_ok && is_mem && !user_ok_q;
  assign link_o   = up && incr_q && win_ok && (!is_mem || user_ok_q);
  assign resp_o   = (!up || !incr_q) ? AXI_SLVERR : AXI_DECERR;
  assign alive_o = dl_up_i && alive_q;
  assign busy_o  = valid_q || take;

  // A burst that crosses 64 KiB waits with valid_o low, so the VC1 flag
  // follows the register rather than valid_o
  assign vc1_o = (valid_q && (vc_o == VC1)) || (take && (frp_tc_vc(cfg_i.vc, a_user_i) == VC1));

  logic cfg_unused;

  // Only the lower bounds take end_ge and start_eq, and only the upper
  // bounds take end_le
  assign cfg_unused = ^{cfg_i, end_ge[5], end_ge[3], end_ge[1], end_le[4], end_le[2], end_le[0],
                        start_eq[5], start_eq[3], start_eq[1], ecam_top_step[AXI_ADDR_W-1:TOP_W],
                        high_step[AXI_ADDR_W-1:HIGH_W], low_wide[PAGE_W-1:SPAN_W+1]};

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_addr_hs, a_valid_i, a_ready_o, {a_id_i, a_addr_i, a_len_i, a_size_i,
                                                          a_burst_i, a_user_i})
  `FRP_ASSERT_KNOWN(a_addr_valid_known, a_valid_i)
  `FRP_ASSERT(a_done_valid, done_i |-> valid_o)
`ifdef FRP_ASSERT_ON
  // Start window, upper compare and low sum of the last byte as whole
  // compares and sums of the address of the cycle before. The reference
  // takes the ECAM window by its end, one past the last byte and 65 bits
  // wide.
  windows_t            windows_ref;
  logic [AXI_ADDR_W:0] ecam_end_ref_q;
  win_e                win_ref_q;
  logic [2*BOUNDS-1:0] high_ref_q;
  logic [    SPAN_W:0] low_ref_q;

  always_ff @(posedge clk_i) begin
    ecam_end_ref_q <= frp_ob_ecam_end(cfg_i.ecam_base, cfg_i.ecam_buses);
  end

  assign windows_ref.mem_base  = cfg_i.mem_base;
  assign windows_ref.mem_limit = cfg_i.mem_limit;
  assign windows_ref.io_base   = cfg_i.io_base;
  assign windows_ref.io_limit  = cfg_i.io_limit;
  assign windows_ref.ecam_base = cfg_i.ecam_base;
  assign windows_ref.ecam_end  = ecam_end_ref_q;

  always_ff @(posedge clk_i) begin
    win_ref_q  <= frp_ob_window(windows_ref, a_addr_i);
    high_ref_q <= high_compare(a_addr_i[AXI_ADDR_W-1:SPAN_W], bounds);
    low_ref_q  <= frp_ob_burst_low(a_addr_i[SPAN_W-1:0], a_len_i, a_size_i);
  end

  `FRP_ASSERT(a_start_win, fresh_q |-> (start_win == win_ref_q))
  `FRP_ASSERT(a_start_high, fresh_q |-> ({start_above, start_same} == high_ref_q))
  `FRP_ASSERT(a_start_low, fresh_q |-> (low_sum == low_ref_q))
`endif

  `FRP_COVER(cov_burst_not_incr, valid_o && done_i && !incr_q)
  `FRP_COVER(cov_link_down_at_once, valid_o && done_i && incr_q && !dl_up_i)
  `FRP_COVER(cov_tc_unmapped, valid_o && done_i && vc_err_o)
  `FRP_COVER(cov_tc_vc1, valid_o && done_i && link_o && (vc_o == VC1))

endmodule
