// =============================================================================
// frp_dl_rx_locate.sv : receive input register and packet locate stage
// =============================================================================

`include "frp_assert.svh"

module frp_dl_rx_locate
  import frp_pkg::*;
  import frp_dl_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input vc_cfg_t vc_cfg_i,

    input logic                         lphy_rx_valid_i,
    input logic [BEAT_W-1:0]            lphy_rx_data_i,
    input logic [ SLOTS-1:0]            lphy_rx_sop_i,
    input logic [ SLOTS-1:0][POS_W-1:0] lphy_rx_sop_pos_i,
    input logic [ SLOTS-1:0]            lphy_rx_sop_dllp_i,
    input logic [ SLOTS-1:0]            lphy_rx_eop_i,
    input logic [ SLOTS-1:0][POS_W-1:0] lphy_rx_eop_pos_i,
    input logic [ SLOTS-1:0]            lphy_rx_eop_err_i,

    output loc_beat_t loc_o,
    output logic      vc1_rx_o
);

  localparam int unsigned CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                         in_valid_q;
  logic [BEAT_W-1:0]            in_data_q;
  logic [ SLOTS-1:0]            in_sop_q;
  logic [ SLOTS-1:0][POS_W-1:0] in_sop_pos_q;
  logic [ SLOTS-1:0]            in_sop_dllp_q;
  logic [ SLOTS-1:0]            in_eop_q;
  logic [ SLOTS-1:0][POS_W-1:0] in_eop_pos_q;
  logic [ SLOTS-1:0]            in_eop_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_sop_q   <= '0;
      in_eop_q   <= '0;
    end else begin
      in_valid_q <= lphy_rx_valid_i;
      in_sop_q   <= lphy_rx_valid_i ? lphy_rx_sop_i : '0;
      in_eop_q   <= lphy_rx_valid_i ? lphy_rx_eop_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q     <= lphy_rx_data_i;
    in_sop_pos_q  <= lphy_rx_sop_pos_i;
    in_sop_dllp_q <= lphy_rx_sop_dllp_i;
    in_eop_pos_q  <= lphy_rx_eop_pos_i;
    in_eop_err_q  <= lphy_rx_eop_err_i;
  end

  // ===========================================================================
  // Packet carried across the beat boundary
  // ===========================================================================

  logic                           open_q;
  logic                           open_dllp_q;
  logic [   SEQ_W-1:0]            open_seq_q;
  dw_t                            last_dw_q;

  dw_t  [BEAT_DWS-1:0]            dws;
  logic [   SLOTS-1:0][SEQ_W-1:0] start_seq;
  logic [   CNT_W-1:0]            starts;
  logic [   CNT_W-1:0]            ends;
  logic                           carried;
  logic                           abandoned;
  logic                           orphan;
  logic                           paired;
  logic                           open_out;
  logic [   POS_W-1:0]            open_lo;

  assign dws = in_data_q;

  always_comb begin
    starts = '0;
    ends   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      starts = starts + CNT_W'(in_sop_q[s]);
      ends = ends + CNT_W'(in_eop_q[s]);
      start_seq[s] = frp_seq_of_dw(dws[in_sop_pos_q[s]]);
    end
  end

  // A carried packet whose end never came is abandoned when the beat opens
  // with a start. The LPHY flags framing faults on ends, so this only follows
  // a LinkUp loss in mid-packet.
  assign abandoned = open_q && in_sop_q[0] && (!in_eop_q[0] || (in_sop_pos_q[0] < in_eop_pos_q[0]));
  assign carried = open_q && !abandoned;

  // An end ahead of every start with nothing carried lost its start to reset
  // or to a containment clear. It is dropped here without an error, because
  // framing belongs to the LPHY and the packet type is unknown.
  assign orphan = !carried && in_eop_q[0] && (!in_sop_q[0] || (in_eop_pos_q[0] < in_sop_pos_q[0]));
  assign paired = carried || orphan;
  assign open_out = (CNT_W'(starts) + CNT_W'(paired)) > ends;
  assign open_lo = (starts == '0) ? '0 : in_sop_pos_q[SLOT_W'(starts-1'b1)];

  // ===========================================================================
  // Pair ends with starts
  // ===========================================================================

  loc_beat_t loc_d;

  always_comb begin
    loc_d = '0;
    loc_d.marks.valid = in_valid_q;
    loc_d.marks.data = in_data_q;
    loc_d.marks.carried_end = carried && in_eop_q[0];
    loc_d.marks.open_carried = carried && (starts == '0) && (ends == '0);
    loc_d.marks.open_tlp     = open_out && ((starts == '0) ? !open_dllp_q : !in_sop_dllp_q[SLOT_W'(starts-1'b1)]);
    loc_d.marks.abandon_tlp = abandoned && !open_dllp_q;

    for (int s = 0; s < SLOTS; s++) begin
      loc_d.marks.start_tlp[s] = in_sop_q[s] && !in_sop_dllp_q[s];
      loc_d.marks.start_pos[s] = in_sop_pos_q[s];
    end

    for (int e = 0; e < SLOTS; e++) begin
      logic [ POS_W-1:0] lo;
      logic [SLOT_W-1:0] slot;
      slot = SLOT_W'(e) - SLOT_W'(paired);
      lo = '0;
      loc_d.marks.end_valid[e] = in_eop_q[e] && !((e == 0) && orphan);
      loc_d.marks.end_pos[e] = in_eop_pos_q[e];
      loc_d.marks.end_err[e] = in_eop_err_q[e];
      if ((e == 0) && paired) begin
        loc_d.marks.end_dllp[e] = open_dllp_q;
        loc_d.marks.end_seq[e]  = open_seq_q;
      end else begin
        lo                      = in_sop_pos_q[slot];
        loc_d.marks.end_dllp[e] = in_sop_dllp_q[slot];
        loc_d.marks.end_seq[e]  = start_seq[slot];
      end

      // DLLP body is the DW before its CRC DW, possibly the last of the beat before
      loc_d.marks.dllp_head[e] = (in_eop_pos_q[e] == '0) ? last_dw_q : dws[in_eop_pos_q[e]-1'b1];
      loc_d.marks.dllp_crc[e]  = dws[in_eop_pos_q[e]][CRC16_W-1:0];

      for (int i = 0; i < BEAT_DWS; i++) begin
        loc_d.own[e][i] = loc_d.marks.end_valid[e] && (POS_W'(i) >= lo)
                        && (POS_W'(i) <= in_eop_pos_q[e]);
      end
    end

    for (int i = 0; i < BEAT_DWS; i++) begin
      loc_d.own[OPEN][i] = open_out && (POS_W'(i) >= open_lo);
      for (int s = 0; s < SLOTS; s++) begin
        if (in_sop_q[s] && !in_sop_dllp_q[s] && (in_sop_pos_q[s] == POS_W'(i))) begin
          loc_d.seq_dw[i] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Stage register and carry state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      open_dllp_q <= 1'b0;
      open_seq_q  <= '0;
    end else if (clear_i) begin
      open_q      <= 1'b0;
      open_dllp_q <= 1'b0;
      open_seq_q  <= '0;
    end else if (in_valid_q) begin
      open_q <= open_out;
      if (starts != '0) begin
        open_dllp_q <= in_sop_dllp_q[SLOT_W'(starts-1'b1)];
        open_seq_q  <= start_seq[SLOT_W'(starts-1'b1)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      last_dw_q <= dws[BEAT_DWS-1];
    end
  end

  // Only valid is reset, every other field is qualified by it
  logic      loc_valid_q;
  loc_beat_t loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_valid_q <= 1'b0;
    end else begin
      loc_valid_q <= in_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    loc_q <= loc_d;
  end

  always_comb begin
    loc_o             = loc_q;
    loc_o.marks.valid = loc_valid_q;
  end

  // ===========================================================================
  // VC1 TLPs
  // ===========================================================================

  // The TC of a TLP is in the header DW after its sequence DW, which is DW 0
  // of the next beat for a start in the last DW
  logic [SLOTS-1:0] start_vc1;
  logic             hdr_next_q;
  logic             next_vc1;
  logic             vc1_open_q;
  logic             vc1_open_d;
  logic             vc1_tlp;

  function automatic logic tc_is_vc1(input dw_t dw);
    tlp_hdr_t hdr;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the TC is read
    hdr_dw0_t dw0;
    /* verilator lint_on UNUSEDSIGNAL */
    hdr = {{(HDR_W - DW_W) {1'b0}}, dw};
    dw0 = frp_hdr_dw0(hdr);
    return frp_tc_vc(vc_cfg_i, dw0.tc) == VC1;
  endfunction

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      start_vc1[s] = in_sop_q[s] && !in_sop_dllp_q[s] && (in_sop_pos_q[s] != POS_W'(BEAT_DWS - 1))
                  && tc_is_vc1(dws[in_sop_pos_q[s]+1'b1]);
    end
    next_vc1 = in_valid_q && hdr_next_q && tc_is_vc1(dws[0]);

    vc1_open_d = vc1_open_q;
    if (in_valid_q) begin
      vc1_open_d = open_out && ((starts == '0) ? (vc1_open_q || next_vc1)
                                              : start_vc1[SLOT_W'(starts-1'b1)]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_next_q <= 1'b0;
      vc1_open_q <= 1'b0;
    end else if (clear_i) begin
      hdr_next_q <= 1'b0;
      vc1_open_q <= 1'b0;
    end else begin
      vc1_open_q <= vc1_open_d;
      if (in_valid_q) begin
        hdr_next_q <= open_out && (starts != '0) && !in_sop_dllp_q[SLOT_W'(starts-1'b1)]
                   && (in_sop_pos_q[SLOT_W'(starts-1'b1)] == POS_W'(BEAT_DWS - 1));
      end
    end
  end

  assign vc1_tlp = (in_valid_q && (start_vc1 != '0)) || next_vc1 || vc1_open_q;

  // A VC1 TLP is reported until the receive buffers hold it. Its last beat
  // shows in their queue counts and credits 10 cycles after it is in the
  // input register, and later by one cycle for each cycle without a beat
  // while a packet is open, because stage 5 holds a beat with a TLP open
  // until the next beat.
  localparam int unsigned VC1_TRAIL = 9;

  logic [$clog2(VC1_TRAIL+1)-1:0] vc1_trail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_trail_q <= '0;
    end else if (vc1_tlp) begin
      vc1_trail_q <= ($clog2(VC1_TRAIL + 1))'(VC1_TRAIL);
    end else if ((vc1_trail_q != '0) && !(open_q && !in_valid_q)) begin
      vc1_trail_q <= vc1_trail_q - 1'b1;
    end
  end

  assign vc1_rx_o = vc1_tlp || (vc1_trail_q != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar s = 1; s < SLOTS; s++) begin : g_sorted
    `FRP_ASSERT(a_sop_packed,
                in_sop_q[s] |-> in_sop_q[s-1] && (in_sop_pos_q[s] > in_sop_pos_q[s-1]))
    `FRP_ASSERT(a_eop_packed,
                in_eop_q[s] |-> in_eop_q[s-1] && (in_eop_pos_q[s] > in_eop_pos_q[s-1]))
  end

  `FRP_ASSERT(a_ends_paired, in_valid_q |-> (ends <= CNT_W'(starts) + CNT_W'(paired)))
  `FRP_ASSERT(a_one_open, in_valid_q |-> (CNT_W'(starts) + CNT_W'(paired) <= ends + 1'b1))
  `FRP_ASSERT_KNOWN(a_in_valid_known, in_valid_q)

endmodule
