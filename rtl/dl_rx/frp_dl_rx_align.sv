// =============================================================================
// frp_dl_rx_align.sv : receive TLP markers moved to their data DWs
// =============================================================================

`include "frp_assert.svh"

module frp_dl_rx_align
  import frp_pkg::*;
  import frp_dl_rx_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  seq_beat_t    seq_i,
    output rx_tlp_beat_t rx_tlp_o
);

  // Output slot count follows the stream record, so a wider record needs no
  // change here.
  localparam int unsigned OUT_SLOTS = $size(rx_tlp_o.sop);
  localparam int unsigned CANDS = SLOTS + 1;
  localparam int unsigned CAND_W = $clog2(CANDS + 1);
  localparam int unsigned WIN_DWS = BEAT_DWS + HDR_DWS - 1;
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(BEAT_DWS - 1);

  // ===========================================================================
  // Held beat
  // ===========================================================================

  // A beat waits here for the next one while a TLP is open at its end,
  // because that TLP may end on DW 0 of the next beat, putting its last data
  // DW and its header tail in this one.
  logic      held_valid_q;
  // The record's own valid is unread, held_valid_q is the reset copy
  /* verilator lint_off UNUSEDSIGNAL */
  seq_beat_t held_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      emit;

  assign emit = held_valid_q && (seq_i.valid || !held_q.open_tlp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (clear_i) begin
      held_valid_q <= 1'b0;
    end else if (seq_i.valid) begin
      held_valid_q <= 1'b1;
    end else if (emit) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_i.valid) begin
      held_q <= seq_i;
    end
  end

  // ===========================================================================
  // Marker candidates in position order
  // ===========================================================================

  logic                        sop_carry_q;
  logic                        held_last_start;
  logic                        abandon;
  logic [CANDS-1:0]            sop_cand;
  logic [CANDS-1:0][POS_W-1:0] sop_cand_pos;
  logic [CANDS-1:0]            eop_cand;
  logic [CANDS-1:0][POS_W-1:0] eop_cand_pos;
  logic [CANDS-1:0]            eop_cand_ok;

  // A TLP left open by the held beat and abandoned by the next one is closed
  // on DW 31 with its accept low, so the checker and buffers stay paired. If
  // only its sequence DW was in the held beat, its start is never emitted.
  assign abandon = seq_i.valid && seq_i.abandon_tlp;

  always_comb begin
    held_last_start = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (held_q.start_tlp[s] && (held_q.start_pos[s] == LAST_POS)) begin
        held_last_start = 1'b1;
      end
    end
  end

  always_comb begin
    sop_cand[0]     = sop_carry_q;
    sop_cand_pos[0] = '0;
    for (int s = 0; s < SLOTS; s++) begin
      sop_cand[s+1]     = held_q.start_tlp[s] && (held_q.start_pos[s] != LAST_POS);
      sop_cand_pos[s+1] = held_q.start_pos[s] + 1'b1;
    end

    for (int e = 0; e < SLOTS; e++) begin
      eop_cand[e]     = held_q.end_tlp[e] && (held_q.end_pos[e] != '0);
      eop_cand_pos[e] = held_q.end_pos[e] - 1'b1;
      eop_cand_ok[e]  = held_q.end_ok[e];
    end
    eop_cand[SLOTS]     = seq_i.valid && seq_i.end_tlp[0] && (seq_i.end_pos[0] == '0);
    eop_cand_pos[SLOTS] = LAST_POS;
    eop_cand_ok[SLOTS]  = seq_i.end_ok[0];
    if (abandon) begin
      eop_cand[SLOTS]    = !held_last_start;
      eop_cand_ok[SLOTS] = 1'b0;
    end
  end

  // ===========================================================================
  // Pack valid markers from slot 0
  // ===========================================================================

  logic [OUT_SLOTS-1:0]            sop_out;
  logic [OUT_SLOTS-1:0][POS_W-1:0] sop_out_pos;
  logic [OUT_SLOTS-1:0]            eop_out;
  logic [OUT_SLOTS-1:0][POS_W-1:0] eop_out_pos;
  logic [OUT_SLOTS-1:0]            eop_out_ok;
  logic [   CAND_W-1:0]            sop_count;
  logic [   CAND_W-1:0]            eop_count;

  always_comb begin
    logic [CAND_W-1:0] rank;
    sop_out     = '0;
    sop_out_pos = '0;
    eop_out     = '0;
    eop_out_pos = '0;
    eop_out_ok  = '0;

    rank        = '0;
    for (int c = 0; c < CANDS; c++) begin
      for (int o = 0; o < OUT_SLOTS; o++) begin
        if (sop_cand[c] && (rank == CAND_W'(o))) begin
          sop_out[o]     = 1'b1;
          sop_out_pos[o] = sop_cand_pos[c];
        end
      end
      rank = rank + CAND_W'(sop_cand[c]);
    end
    sop_count = rank;

    rank = '0;
    for (int c = 0; c < CANDS; c++) begin
      for (int o = 0; o < OUT_SLOTS; o++) begin
        if (eop_cand[c] && (rank == CAND_W'(o))) begin
          eop_out[o]     = 1'b1;
          eop_out_pos[o] = eop_cand_pos[c];
          eop_out_ok[o]  = eop_cand_ok[c];
        end
      end
      rank = rank + CAND_W'(eop_cand[c]);
    end
    eop_count = rank;
  end

  // ===========================================================================
  // Headers
  // ===========================================================================

  dw_t      [  WIN_DWS-1:0] window;
  tlp_hdr_t [OUT_SLOTS-1:0] sop_hdr;
  logic                     open_q;
  tlp_hdr_t                 open_hdr_q;
  tlp_hdr_t [OUT_SLOTS-1:0] eop_hdr;

  assign window = {seq_i.data[(HDR_DWS-1)*DW_W-1:0], held_q.data};

  // A 3-DW header leaves DW 3 zero
  always_comb begin
    for (int o = 0; o < OUT_SLOTS; o++) begin
      for (int k = 0; k < HDR_DWS; k++) begin
        sop_hdr[o][k] = window[6'(sop_out_pos[o])+6'(k)];
      end
      if (!frp_fmt_4dw(frp_hdr_dw0(sop_hdr[o]).fmt)) begin
        sop_hdr[o][HDR_DWS-1] = '0;
      end
    end

    for (int o = 0; o < OUT_SLOTS; o++) begin
      if (open_q) begin
        eop_hdr[o] = (o == 0) ? open_hdr_q : sop_hdr[(o+OUT_SLOTS-1)%OUT_SLOTS];
      end else begin
        eop_hdr[o] = sop_hdr[o];
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic         out_valid_q;
  // The record's own valid is unread, out_valid_q is the reset copy
  /* verilator lint_off UNUSEDSIGNAL */
  rx_tlp_beat_t out_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         open_d;

  assign open_d = (CAND_W'(sop_count) + CAND_W'(open_q)) > eop_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      sop_carry_q <= 1'b0;
      open_q      <= 1'b0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
      sop_carry_q <= 1'b0;
      open_q      <= 1'b0;
    end else begin
      out_valid_q <= emit;
      if (emit) begin
        sop_carry_q <= held_last_start && !abandon;
        open_q      <= open_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_q.valid   <= 1'b1;
      out_q.data    <= held_q.data;
      out_q.sop     <= sop_out;
      out_q.sop_pos <= sop_out_pos;
      out_q.eop     <= eop_out;
      out_q.eop_pos <= eop_out_pos;
      out_q.eop_ok  <= eop_out_ok;
      out_q.eop_hdr <= eop_hdr;
      for (int o = 0; o < OUT_SLOTS; o++) begin
        if ((sop_count == CAND_W'(o + 1))
            || ((o == OUT_SLOTS - 1) && (sop_count > CAND_W'(OUT_SLOTS)))) begin
          open_hdr_q <= sop_hdr[o];
        end
      end
    end
  end

  always_comb begin
    rx_tlp_o       = out_q;
    rx_tlp_o.valid = out_valid_q;
    if (!out_valid_q) begin
      rx_tlp_o.sop = '0;
      rx_tlp_o.eop = '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_out_sop_fit, emit |-> (sop_count <= CAND_W'(OUT_SLOTS)))
  `FRP_ASSERT(a_out_eop_fit, emit |-> (eop_count <= CAND_W'(OUT_SLOTS)))
  `FRP_ASSERT(a_eop_after_sop, emit |-> (eop_count <= CAND_W'(sop_count) + CAND_W'(open_q)))
  `FRP_ASSERT(a_one_open_tlp, emit |-> (CAND_W'(sop_count) + CAND_W'(open_q) <= eop_count + 1'b1))
  `FRP_ASSERT(a_abandon_held_open, emit && abandon |-> held_q.open_tlp)
  `FRP_ASSERT_KNOWN(a_out_valid_known, out_valid_q)

endmodule
