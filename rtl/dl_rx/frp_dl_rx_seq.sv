// =============================================================================
// frp_dl_rx_seq.sv : sequence check, Ack and Nak scheduling, DLLP decode
// =============================================================================

`include "frp_assert.svh"

module frp_dl_rx_seq
  import frp_pkg::*;
  import frp_dl_rx_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              ctm_active_i,
    input logic       [15:0] ack_latency_i,
    input logic              vc1_en_i,
    input dl_state_e         dl_state_i,
    input crc2_beat_t        crc_i,

    output seq_beat_t seq_o,

    output dl_fc_t      [VCS-1:0][FC_TYPES-1:0] rx_fc_o,
    output dl_fc_slot_t [  SLOTS-1:0]           rx_fc_slots_o,
    output dl_acknak_t                          rx_acknak_o,
    output dl_acknak_t  [  SLOTS-1:0]           rx_acknak_slots_o,
    output logic                                rx_tlp_seen_o,
    output dl_acknak_t                          acknak_req_o,
    input  logic                                acknak_sent_i,
    output logic        [ERR_CNT_W-1:0]         vc_discard_o,
    output err_cnt_t                            err_o
);

  localparam logic [SEQ_W-1:0] DUP_WINDOW = SEQ_W'(2048);
  localparam int unsigned TIMER_W = 16;

  // ===========================================================================
  // Per end classification
  // ===========================================================================

  logic             active;
  logic [SLOTS-1:0] tlp_end;
  logic [SLOTS-1:0] tlp_good;
  logic [SLOTS-1:0] tlp_nullified;
  logic [SLOTS-1:0] tlp_bad;
  logic [SLOTS-1:0] dllp_end;
  logic [SLOTS-1:0] dllp_good;

  assign active = (dl_state_i == DL_ACTIVE) && !ctm_active_i;

  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      tlp_end[e]       = crc_i.marks.valid && crc_i.marks.end_valid[e] && !crc_i.marks.end_dllp[e];
      tlp_good[e]      = tlp_end[e] && crc_i.lcrc_ok[e] && !crc_i.marks.end_err[e];
      tlp_nullified[e] = tlp_end[e] && crc_i.lcrc_inv[e] && crc_i.marks.end_err[e];
      tlp_bad[e]       = tlp_end[e] && !tlp_good[e] && !tlp_nullified[e];
      dllp_end[e]      = crc_i.marks.valid && crc_i.marks.end_valid[e] && crc_i.marks.end_dllp[e];
      dllp_good[e]     = dllp_end[e] && crc_i.dllp_ok[e] && !crc_i.marks.end_err[e];
    end
  end

  // ===========================================================================
  // Sequence check
  // ===========================================================================

  logic [SEQ_W-1:0]            next_seq_q;
  logic                        nak_sched_q;
  logic [SLOTS-1:0][SLOTS-1:0] match;
  logic [SLOTS-1:0][SLOTS-1:0] behind;
  logic [SLOTS-1:0]            accept;
  logic [SLOTS-1:0]            duplicate;
  logic [SLOTS-1:0]            nak_event;
  logic                        nak_new;
  logic                        nak_sched_d;
  logic [SLOTS:0]              accepted;
  logic [SLOTS:0][SEQ_W-1:0]   seq_plus;
  logic [SEQ_W-1:0]            next_seq_d;

  // NEXT_RCV_SEQ plus each possible count of accepts. The new NEXT_RCV_SEQ
  // is selected from these as well, so no adder follows the lane chain.
  always_comb begin
    for (int count = 0; count <= SLOTS; count++) begin
      seq_plus[count] = next_seq_q + SEQ_W'(count);
    end
  end

  // Compare every lane against NEXT_RCV_SEQ plus each possible count of
  // earlier accepts, so the lane chain below is only a select.
  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      for (int j = 0; j < SLOTS; j++) begin
        logic [SEQ_W-1:0] distance;
        distance     = seq_plus[j] - crc_i.marks.end_seq[e];
        match[e][j]  = (distance == '0);
        behind[e][j] = (distance != '0) && (distance <= DUP_WINDOW);
      end
    end
  end

  // Lanes in position order. A bad or out of sequence TLP asks for a Nak
  // only while none is scheduled, and the next accepted TLP clears that.
  // The chain runs whatever the state. Outside DL_Active or in containment
  // the flush below discards its state updates and the outputs are gated,
  // which keeps ctm_i off the long path into NEXT_RCV_SEQ. The count of
  // accepts is kept one-hot, so each lane and the final select are AND-OR
  // terms rather than a counter and its decode.
  always_comb begin
    logic sched;
    logic matched;
    logic behind_here;
    accepted  = (SLOTS + 1)'(1);
    sched     = nak_sched_q;
    nak_new   = 1'b0;
    accept    = '0;
    duplicate = '0;
    nak_event = '0;
    for (int e = 0; e < SLOTS; e++) begin
      matched     = 1'b0;
      behind_here = 1'b0;
      for (int j = 0; j < SLOTS; j++) begin
        matched     = matched || (accepted[j] && match[e][j]);
        behind_here = behind_here || (accepted[j] && behind[e][j]);
      end
      if (tlp_good[e]) begin
        if (matched) begin
          accept[e] = 1'b1;
        end else if (behind_here) begin
          duplicate[e] = 1'b1;
        end else begin
          nak_event[e] = 1'b1;
        end
      end
      if (tlp_bad[e]) begin
        nak_event[e] = 1'b1;
      end
      if (accept[e]) begin
        accepted = accepted << 1;
        sched    = 1'b0;
      end
      if (nak_event[e]) begin
        nak_new = nak_new || !sched;
        sched   = 1'b1;
      end
    end
    nak_sched_d = sched;
  end

  always_comb begin
    next_seq_d = '0;
    for (int count = 0; count <= SLOTS; count++) begin
      next_seq_d = next_seq_d | (seq_plus[count] & {SEQ_W{accepted[count]}});
    end
  end

  // ===========================================================================
  // Ack and Nak requests
  // ===========================================================================

  logic               ack_pending_q;
  logic [TIMER_W-1:0] ack_timer_q;
  logic               owe_ack_q;
  logic               owe_nak_q;
  logic               timer_expired;
  logic               flush;

  assign flush         = clear_i || !active;
  assign timer_expired = ack_pending_q && (ack_timer_q == '0) && !acknak_sent_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q    <= '0;
      nak_sched_q   <= 1'b0;
      ack_pending_q <= 1'b0;
      ack_timer_q   <= '0;
      owe_ack_q     <= 1'b0;
      owe_nak_q     <= 1'b0;
    end else if (flush) begin
      next_seq_q    <= '0;
      nak_sched_q   <= 1'b0;
      ack_pending_q <= 1'b0;
      ack_timer_q   <= '0;
      owe_ack_q     <= 1'b0;
      owe_nak_q     <= 1'b0;
    end else begin
      next_seq_q  <= next_seq_d;
      nak_sched_q <= nak_sched_d;
      owe_ack_q   <= (owe_ack_q && !acknak_sent_i) || timer_expired || (|duplicate);
      owe_nak_q   <= (owe_nak_q && !acknak_sent_i) || nak_new;

      // The latency timer starts at the first accepted TLP that no Ack or
      // Nak has covered yet. A sent Ack or Nak covers all accepted so far.
      if (|accept) begin
        ack_pending_q <= 1'b1;
        if (!ack_pending_q || acknak_sent_i) begin
          ack_timer_q <= ack_latency_i;
        end else if (ack_timer_q != '0) begin
          ack_timer_q <= ack_timer_q - 1'b1;
        end
      end else if (acknak_sent_i) begin
        ack_pending_q <= 1'b0;
        ack_timer_q   <= '0;
      end else if (ack_timer_q != '0) begin
        ack_timer_q <= ack_timer_q - 1'b1;
      end
    end
  end

  assign acknak_req_o.valid = owe_ack_q || owe_nak_q;
  assign acknak_req_o.nak   = owe_nak_q;
  assign acknak_req_o.seq   = next_seq_q - 1'b1;

  // ===========================================================================
  // DLLP decode
  // ===========================================================================

  dl_fc_t      [VCS-1:0][FC_TYPES-1:0] fc_d;
  dl_fc_slot_t [  SLOTS-1:0]           fc_slot_d;
  logic        [  SLOTS-1:0]           discard_d;
  dl_acknak_t                          acknak_d;
  dl_acknak_t  [  SLOTS-1:0]           acknak_slot_d;

  // Every Ack, Nak and flow control DLLP is reported in its end slot, so
  // each one is checked and counted. The per-type report keeps the last.
  always_comb begin
    fc_d          = '0;
    fc_slot_d     = '0;
    discard_d     = '0;
    acknak_d      = '0;
    acknak_slot_d = '0;
    for (int e = 0; e < SLOTS; e++) begin
      // Scale fields stay unread, scaled flow control is not implemented
      /* verilator lint_off UNUSEDSIGNAL */
      dllp_fc_dw_t body;
      /* verilator lint_on UNUSEDSIGNAL */
      logic        is_fc;
      logic        vc_known;
      vc_e         vc;
      body = dllp_fc_dw_t'(frp_bswap(crc_i.marks.dllp_head[e]));
      // Flow control DLLPs: kind in [7:6], type in [5:4], VC ID in [2:0]
      is_fc = (body.type_byte[7:6] != 2'b00) && (body.type_byte[3] == 1'b0)
            && (body.type_byte[5:4] != 2'b11);
      vc = vc_e'(body.type_byte[0]);
      vc_known = (body.type_byte[2:1] == 2'b00) && (!body.type_byte[0] || vc1_en_i);
      if (dllp_good[e]) begin
        if ((body.type_byte == DLLP_ACK) || (body.type_byte == DLLP_NAK)) begin
          acknak_d.valid         = 1'b1;
          acknak_d.seq           = body.data_fc;
          acknak_d.nak           = acknak_d.nak || (body.type_byte == DLLP_NAK);
          acknak_slot_d[e].valid = 1'b1;
          acknak_slot_d[e].seq   = body.data_fc;
          acknak_slot_d[e].nak   = (body.type_byte == DLLP_NAK);
        end
        if (is_fc && vc_known) begin
          fc_d[vc][body.type_byte[5:4]].valid = 1'b1;
          fc_d[vc][body.type_byte[5:4]].kind  = body.type_byte[7:6];
          fc_d[vc][body.type_byte[5:4]].hdr   = body.hdr_fc;
          fc_d[vc][body.type_byte[5:4]].data  = body.data_fc;
          fc_slot_d[e].valid                  = 1'b1;
          fc_slot_d[e].vc                     = vc;
          fc_slot_d[e].kind                   = body.type_byte[7:6];
          fc_slot_d[e].fc_type                = body.type_byte[5:4];
          fc_slot_d[e].hdr                    = body.hdr_fc;
          fc_slot_d[e].data                   = body.data_fc;
        end
        discard_d[e] = is_fc && !vc_known;
      end
    end
  end

  // ===========================================================================
  // Registered reports
  // ===========================================================================

  dl_fc_t      [  VCS-1:0][FC_TYPES-1:0] fc_q;
  dl_fc_slot_t [SLOTS-1:0]               fc_slot_q;
  dl_acknak_t                            acknak_q;
  dl_acknak_t  [SLOTS-1:0]               acknak_slot_q;
  logic                                  tlp_seen_q;
  logic        [SLOTS-1:0]               bad_tlp_q;
  logic        [SLOTS-1:0]               dup_tlp_q;
  logic        [SLOTS-1:0]               nullified_q;
  logic        [SLOTS-1:0]               bad_dllp_q;
  logic        [SLOTS-1:0]               discard_q;
  err_cnt_t                              err_q;
  logic        [ERR_CNT_W-1:0]           vc_discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_q          <= '0;
      fc_slot_q     <= '0;
      acknak_q      <= '0;
      acknak_slot_q <= '0;
      tlp_seen_q    <= 1'b0;
      bad_tlp_q     <= '0;
      dup_tlp_q     <= '0;
      nullified_q   <= '0;
      bad_dllp_q    <= '0;
      discard_q     <= '0;
    end else if (clear_i) begin
      fc_q          <= '0;
      fc_slot_q     <= '0;
      acknak_q      <= '0;
      acknak_slot_q <= '0;
      tlp_seen_q    <= 1'b0;
      bad_tlp_q     <= '0;
      dup_tlp_q     <= '0;
      nullified_q   <= '0;
      bad_dllp_q    <= '0;
      discard_q     <= '0;
    end else begin
      fc_q          <= fc_d;
      fc_slot_q     <= fc_slot_d;
      acknak_q      <= acknak_d;
      acknak_slot_q <= acknak_slot_d;
      tlp_seen_q    <= |tlp_good;
      bad_tlp_q     <= active ? nak_event : '0;
      dup_tlp_q     <= active ? duplicate : '0;
      nullified_q   <= active ? tlp_nullified : '0;
      bad_dllp_q    <= dllp_end & ~dllp_good;
      discard_q     <= discard_d;
    end
  end

  // The ends of a beat are counted one cycle after they are classified, to
  // keep the adders off the sequence check. A clear does not reach this
  // stage, so errors classified just before it still count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= '0;
      vc_discard_q <= '0;
    end else begin
      vc_discard_q         <= frp_err_count(RX_SLOTS'(discard_q));
      err_q                <= '0;
      err_q[ERR_BAD_TLP]   <= frp_err_count(RX_SLOTS'(bad_tlp_q));
      err_q[ERR_DUP_TLP]   <= frp_err_count(RX_SLOTS'(dup_tlp_q));
      err_q[ERR_NULLIFIED] <= frp_err_count(RX_SLOTS'(nullified_q));
      err_q[ERR_BAD_DLLP]  <= frp_err_count(RX_SLOTS'(bad_dllp_q));
    end
  end

  assign rx_fc_o           = fc_q;
  assign rx_fc_slots_o     = fc_slot_q;
  assign rx_acknak_o       = acknak_q;
  assign rx_acknak_slots_o = acknak_slot_q;
  assign rx_tlp_seen_o     = tlp_seen_q;
  assign vc_discard_o      = vc_discard_q;
  assign err_o             = err_q;

  // ===========================================================================
  // Beat towards alignment
  // ===========================================================================

  always_comb begin
    seq_o             = '0;
    seq_o.valid       = crc_i.marks.valid;
    seq_o.data        = crc_i.marks.data;
    seq_o.start_tlp   = crc_i.marks.valid ? crc_i.marks.start_tlp : '0;
    seq_o.start_pos   = crc_i.marks.start_pos;
    seq_o.end_tlp     = tlp_end;
    seq_o.end_pos     = crc_i.marks.end_pos;
    seq_o.end_ok      = active ? accept : '0;
    seq_o.open_tlp    = crc_i.marks.valid && crc_i.marks.open_tlp;
    seq_o.abandon_tlp = crc_i.marks.valid && crc_i.marks.abandon_tlp;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_accept_only_active, |seq_o.end_ok |-> (dl_state_i == DL_ACTIVE) && !ctm_active_i)
  `FRP_ASSERT(a_accept_good, (accept & ~tlp_good) == '0)
  `FRP_ASSERT(a_next_seq_sum, next_seq_d == next_seq_q + SEQ_W'($countones(accept)))
  `FRP_ASSERT(a_accepted_onehot, $onehot(accepted))
  `FRP_ASSERT(
      a_req_drops_after_sent,
      acknak_sent_i && !timer_expired && !(|duplicate) && !nak_new && !flush |=> !acknak_req_o.valid)
  `FRP_ASSERT(a_sent_only_requested, acknak_sent_i |-> acknak_req_o.valid || $past(flush))
  `FRP_ASSERT(a_nak_once, nak_new |-> !nak_sched_q || (|accept))
  `FRP_ASSERT_KNOWN(a_req_known, acknak_req_o)
  `FRP_ASSERT_KNOWN(a_err_known, err_q)

`ifdef FRP_ASSERT_ON
  // VC IDs of flow control DLLPs
  logic [SLOTS-1:0] passed_d;
  logic [SLOTS-1:0] passed_vc1_d;

  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      passed_d[e]     = fc_slot_d[e].valid;
      passed_vc1_d[e] = fc_slot_d[e].valid && (fc_slot_d[e].vc == VC1);
    end
  end

  `FRP_ASSERT(a_vc1_only_enabled, (passed_vc1_d != '0) |-> vc1_en_i)
  `FRP_ASSERT(a_discard_not_passed, (discard_d & passed_d) == '0)
  `FRP_ASSERT(a_discard_good_only, (discard_d & ~dllp_good) == '0)
`endif
  `FRP_ASSERT_KNOWN(a_discard_known, vc_discard_q)

endmodule
