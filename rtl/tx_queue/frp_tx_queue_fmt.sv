// =============================================================================
// frp_tx_queue_fmt.sv : TLP formatter onto the aligned transmit stream
// =============================================================================

`include "frp_assert.svh"

module frp_tx_queue_fmt
  import frp_pkg::*;
  import frp_tx_queue_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          flush_i,
    // selected TLP
    input  logic                          load_i,
    input  fc_type_e                      load_kind_i,
    input  vc_e                           load_vc_i,
    /* verilator lint_off UNUSEDSIGNAL */  // stamp and ordering fields serve the arbiter only
    input  txq_entry_t                    load_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          free_o,
    output vc_e                           vc_o,
    // payload rows
    input  logic                          pd_valid_i,
    input  payload_beat_t                 pd_i,
    output logic                          pd_pop_o,
    input  logic                          cd_valid_i,
    input  payload_beat_t                 cd_i,
    output logic                          cd_pop_o,
    // aligned stream
    output logic                          tx_tlp_valid_o,
    input  logic                          tx_tlp_ready_i,
    output tx_tlp_beat_t                  tx_tlp_o,
    output vc_e                           tx_tlp_vc_o,
    // non-posted leaving or dropped at the output
    output logic                          done_valid_o,
    output logic          [TAG_IDX_W-1:0] done_index_o,
    output logic                          done_discard_o,
    output logic                          dropped_o,
    output logic                          idle_o,
    output logic                          vc1_busy_o
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_W = $bits(txq_out_t);

  // ===========================================================================
  // Selected TLP
  // ===========================================================================

  logic                                    sel_valid_q;
  fc_type_e                                sel_kind_q;
  vc_e                                     sel_vc_q;
  tlp_hdr_t                                sel_hdr_q;
  logic                                    sel_4dw_q;
  logic                                    sel_np_data_q;
  logic          [     DW_W-1:0]           sel_data_dw_q;
  logic          [TAG_IDX_W-1:0]           sel_index_q;
  logic          [  BEATS_W-1:0]           sel_beats_q;
  logic          [   ROWS_W-1:0]           sel_rows_q;
  logic          [    POS_W-1:0]           sel_eop_pos_q;
  logic                                    sel_first_q;
  logic          [  HDR_DWS-1:0][DW_W-1:0] carry_q;

  logic                                    out_in_ready;
  logic                                    row_needed;
  logic                                    row_valid;
  payload_beat_t                           row;
  logic                                    go;
  logic                                    last;
  logic                                    finish;

  assign row_needed = (sel_rows_q != '0);
  assign row_valid  = (sel_kind_q == FC_P) ? pd_valid_i : cd_valid_i;
  assign row        = (sel_kind_q == FC_P) ? pd_i : cd_i;

  // While flushing a missing row is not waited for, because the beat is
  // dropped anyway and the payload queues are being emptied.
  assign go         = sel_valid_q && out_in_ready && (!row_needed || row_valid || flush_i);
  assign last       = (sel_beats_q == BEATS_W'(1));
  assign finish     = go && last;
  assign free_o     = !sel_valid_q || finish;

  assign pd_pop_o   = go && row_needed && row_valid && (sel_kind_q == FC_P);
  assign cd_pop_o   = go && row_needed && row_valid && (sel_kind_q == FC_CPL);

  // ===========================================================================
  // Beat assembly
  // ===========================================================================

  // The stream is the header followed by the payload, so each beat is the
  // current row shifted up by the header size with the DWs before it in front.
  logic     [     BEAT_W-1:0]           row_data;
  logic     [    HDR_DWS-1:0][DW_W-1:0] front;
  logic     [BEAT_W+DW_W-1:0]           window;
  txq_out_t                             out_in;

  always_comb begin
    row_data = '0;
    if (row_needed && row_valid) begin
      row_data = row.data;
    end else if (sel_np_data_q) begin
      row_data[DW_W-1:0] = sel_data_dw_q;
    end
  end

  always_comb begin
    if (!sel_first_q) begin
      front = carry_q;
    end else if (sel_4dw_q) begin
      front = sel_hdr_q;
    end else begin
      front = {sel_hdr_q[2], sel_hdr_q[1], sel_hdr_q[0], {DW_W{1'b0}}};
    end
  end

  // Row DWs 29 to 31 reach the stream through the carry only
  assign window = {row_data[BEAT_W-HDR_W+DW_W-1:0], front};

  always_comb begin
    out_in              = '0;
    out_in.beat.data    = sel_4dw_q ? window[BEAT_W-1:0] : window[BEAT_W+DW_W-1:DW_W];
    out_in.beat.sop     = sel_first_q;
    out_in.beat.eop     = last;
    out_in.beat.eop_pos = last ? sel_eop_pos_q : POS_W'(BEAT_DWS - 1);
    out_in.vc           = sel_vc_q;
    out_in.np_sop       = sel_first_q && (sel_kind_q == FC_NP);
    out_in.index        = sel_index_q;
  end

  // ===========================================================================
  // Selected TLP registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q   <= 1'b0;
      sel_kind_q    <= FC_P;
      sel_vc_q      <= VC0;
      sel_beats_q   <= '0;
      sel_rows_q    <= '0;
      sel_first_q   <= 1'b0;
      sel_4dw_q     <= 1'b0;
      sel_np_data_q <= 1'b0;
    end else if (clear_i) begin
      sel_valid_q   <= 1'b0;
      sel_kind_q    <= FC_P;
      sel_vc_q      <= VC0;
      sel_beats_q   <= '0;
      sel_rows_q    <= '0;
      sel_first_q   <= 1'b0;
      sel_4dw_q     <= 1'b0;
      sel_np_data_q <= 1'b0;
    end else if (load_i) begin
      sel_valid_q   <= 1'b1;
      sel_kind_q    <= load_kind_i;
      sel_vc_q      <= load_vc_i;
      sel_beats_q   <= load_entry_i.beats;
      sel_rows_q    <= load_entry_i.rows;
      sel_first_q   <= 1'b1;
      sel_4dw_q     <= load_entry_i.hdr_4dw;
      sel_np_data_q <= load_entry_i.np_data;
    end else if (go) begin
      sel_valid_q <= !last;
      sel_beats_q <= sel_beats_q - BEATS_W'(1);
      sel_rows_q  <= row_needed ? sel_rows_q - ROWS_W'(1) : sel_rows_q;
      sel_first_q <= 1'b0;
    end
  end

  // Header, sizes and carried DWs hold data only
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sel_hdr_q     <= load_entry_i.req.hdr;
      sel_data_dw_q <= load_entry_i.req.np_data;
      sel_index_q   <= load_entry_i.req.index;
      sel_eop_pos_q <= load_entry_i.eop_pos;
    end
    if (go) begin
      carry_q <= row_data[BEAT_W-1-:HDR_W];
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  logic           out_valid;
  logic           out_ready;
  txq_out_t       out_head;
  logic           out_pop;
  logic     [1:0] out_count;

  // Flushing pops the FIFO without the transmit data link, so containment
  // never waits on a stream that is no longer taken.
  assign out_ready = flush_i || tx_tlp_ready_i;
  assign out_pop   = out_valid && out_ready;

  frp_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (go),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign tx_tlp_valid_o = out_valid && !flush_i;
  assign tx_tlp_o       = out_head.beat;
  assign tx_tlp_vc_o    = out_head.vc;

  assign done_valid_o   = out_pop && out_head.np_sop;
  assign done_index_o   = out_head.index;
  assign done_discard_o = flush_i;

  // A TLP whose end is flushed here never reaches the data link
  assign dropped_o      = out_pop && flush_i && out_head.beat.eop;

  assign idle_o         = !sel_valid_q && (out_count == '0);
  assign vc_o           = sel_vc_q;

  // VC1 beats in the output FIFO
  logic [1:0] vc1_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_beats_q <= '0;
    end else if (clear_i) begin
      vc1_beats_q <= '0;
    end else begin
      vc1_beats_q <= vc1_beats_q + 2'(go && (sel_vc_q == VC1)) - 2'(out_pop && (out_head.vc == VC1));
    end
  end

  assign vc1_busy_o     = (sel_valid_q && (sel_vc_q == VC1)) || (vc1_beats_q != '0);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_txq_fmt_load_free, load_i |-> free_o)
  `FRP_ASSERT(a_txq_fmt_load_beats, load_i |-> (load_entry_i.beats != '0))
  `FRP_ASSERT(
      a_txq_fmt_tx_hold,
      (tx_tlp_valid_o && !tx_tlp_ready_i && !flush_i) |=> (flush_i || (tx_tlp_valid_o && $stable
      (tx_tlp_o))))
  `FRP_ASSERT(a_txq_fmt_row_last,
              (pd_pop_o || cd_pop_o) && !flush_i |-> (row.last == (sel_rows_q == ROWS_W'(1))))
  `FRP_ASSERT(a_txq_fmt_rows_fit, sel_valid_q |-> (sel_rows_q <= ROWS_W'(sel_beats_q)))
  `FRP_ASSERT_KNOWN(a_txq_fmt_valid_known, tx_tlp_valid_o)
  `FRP_ASSERT(a_txq_fmt_vc1_beats, vc1_beats_q <= out_count)
  `FRP_ASSERT(a_txq_fmt_tlp_one_vc,
              (tx_tlp_valid_o && tx_tlp_ready_i && !tx_tlp_o.eop) |=> (!tx_tlp_valid_o || flush_i
              || $stable(tx_tlp_vc_o)))
  `FRP_ASSERT(a_txq_fmt_beat_known, tx_tlp_valid_o |-> !$isunknown(tx_tlp_o))

endmodule
