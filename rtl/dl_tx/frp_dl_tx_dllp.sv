// =============================================================================
// frp_dl_tx_dllp.sv : DLLP build and priority
// =============================================================================

`include "frp_assert.svh"

module frp_dl_tx_dllp
  import frp_pkg::*;
  import frp_dl_tx_crc_pkg::*;
#(
    parameter int unsigned ADV_PH  = frp_pkg::ADV_PH,
    parameter int unsigned ADV_PD  = frp_pkg::ADV_PD,
    parameter int unsigned ADV_NPH = frp_pkg::ADV_NPH,
    parameter int unsigned ADV_NPD = frp_pkg::ADV_NPD,
    // VC1 advertisement, named as in the package like the VC0 one
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned ADV1_PH  = frp_pkg::ADV1_PH,
    parameter int unsigned ADV1_PD  = frp_pkg::ADV1_PD,
    parameter int unsigned ADV1_NPH = frp_pkg::ADV1_NPH,
    parameter int unsigned ADV1_NPD = frp_pkg::ADV1_NPD
    /* verilator lint_on VARHIDDEN */
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input dl_state_e dl_state_i,

    input  dl_acknak_t                         acknak_req_i,
    output logic                               acknak_sent_o,
    input  logic                               initfc_req_i,
    input  logic                               initfc_phase2_i,
    input  vc_e                                initfc_vc_i,
    output logic                               initfc_sent_o,
    input  logic       [VCS-1:0][FC_TYPES-1:0] updfc_req_i,
    input  fc_credit_t [VCS-1:0][FC_TYPES-1:0] updfc_credit_i,
    output logic       [VCS-1:0][FC_TYPES-1:0] updfc_sent_o,

    output logic              dllp_valid_o,
    output logic [2*DW_W-1:0] dllp_o,
    input  logic              dllp_take_i
);

  localparam int unsigned DLLP_W = 2 * DW_W;
  localparam int unsigned TYPE_W = $clog2(FC_TYPES);

  // Both DWs of a DLLP from its spec-order first DW
  function automatic logic [DLLP_W-1:0] dllp_build(input logic [DW_W-1:0] spec_dw);
    logic [DW_W-1:0] wire_dw;
    logic [    15:0] crc;
    wire_dw = frp_bswap(spec_dw);
    for (int row = 0; row < 16; row++) begin
      crc[row] = DLLP_CRC_BASE[row] ^ (^(wire_dw & DLLP_CRC_MASKS[row]));
    end
    return {16'h0000, ~crc, wire_dw};
  endfunction

  function automatic logic [DW_W-1:0] fc_spec_dw(input logic [1:0] kind, input logic [1:0] fc_type,
                                                 input vc_e vc, input fc_credit_t credit);
    dllp_fc_dw_t fc_dw;
    fc_dw.type_byte  = {kind, fc_type, 3'b000, vc};
    fc_dw.hdr_scale  = 2'b00;
    fc_dw.hdr_fc     = credit.hdr;
    fc_dw.data_scale = 2'b00;
    fc_dw.data_fc    = credit.data;
    return DW_W'(fc_dw);
  endfunction

  // ===========================================================================
  // Ack and Nak slot
  // ===========================================================================

  logic              ack_valid_q;
  logic [DLLP_W-1:0] ack_q;
  logic              ack_build;
  logic [  DW_W-1:0] ack_spec;

  // Nothing is built in a flush cycle. The flush drops the slot at the same
  // edge, and a sent report would tell the source the DLLP had gone out.
  assign ack_build     = !ack_valid_q && acknak_req_i.valid && (dl_state_i == DL_ACTIVE) && !clear_i;
  assign acknak_sent_o = ack_build;
  assign ack_spec      = {acknak_req_i.nak ? DLLP_NAK : DLLP_ACK, 12'h000, acknak_req_i.seq};

  // ===========================================================================
  // Flow control slot
  // ===========================================================================

  logic                                fc_valid_q;
  logic       [DLLP_W-1:0]             fc_q;
  logic                                fc_set_end_q;
  logic       [TYPE_W-1:0]             init_index_q;
  logic       [   VCS-1:0][TYPE_W-1:0] upd_next_q;
  vc_e                                 turn_q;
  logic                                in_init;
  logic       [   VCS-1:0]             init_on;
  logic       [   VCS-1:0]             fc_want;
  vc_e                                 fc_vc;
  logic                                init_build;
  logic                                upd_build;
  logic       [   VCS-1:0][TYPE_W-1:0] upd_type;
  logic       [   VCS-1:0]             upd_found;
  fc_credit_t                          init_credit;
  fc_credit_t                          upd_credit;
  logic       [  DW_W-1:0]             fc_spec;

  logic                                fc_free;
  logic                                fc_taken;

  // An UpdateFC refills the slot in the cycle its DLLP is taken, so the
  // packer can take one every cycle. An InitFC waits a cycle, because the
  // set request only falls in the cycle after the set's last DLLP is taken.
  assign fc_free = !fc_valid_q || fc_taken;
  assign in_init = (dl_state_i == DL_INIT1) || (dl_state_i == DL_INIT2);

  // VC0 sets its credits in DL_Init and VC1 in DL_Active
  assign init_on[VC0] = initfc_req_i && (initfc_vc_i == VC0) && in_init;
  assign init_on[VC1] = initfc_req_i && (initfc_vc_i == VC1) && (dl_state_i == DL_ACTIVE);

  // Round robin over the UpdateFC types of each VC so that none waits
  // behind another
  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      upd_type[vc]  = upd_next_q[vc];
      upd_found[vc] = 1'b0;
      for (int offset = FC_TYPES - 1; offset >= 0; offset--) begin
        logic [TYPE_W:0] candidate;
        candidate = {1'b0, upd_next_q[vc]} + (TYPE_W + 1)'(offset);
        if (candidate >= (TYPE_W + 1)'(FC_TYPES)) begin
          candidate = candidate - (TYPE_W + 1)'(FC_TYPES);
        end
        for (int kind = 0; kind < FC_TYPES; kind++) begin
          if ((candidate == (TYPE_W + 1)'(kind)) && updfc_req_i[vc][kind]) begin
            upd_type[vc]  = TYPE_W'(kind);
            upd_found[vc] = 1'b1;
          end
        end
      end
      fc_want[vc] = init_on[vc] || (upd_found[vc] && (dl_state_i == DL_ACTIVE));
    end
  end

  // The VCs take turns at the slot. A VC whose turn it is holds the slot for
  // its InitFC even while the slot cannot take it yet, so that UpdateFCs of
  // the other VC refilling the slot every cycle cannot keep it out. With
  // VC1 idle VC0 always has the slot.
  assign fc_vc      = (fc_want[VC1] && ((turn_q == VC1) || !fc_want[VC0])) ? VC1 : VC0;
  assign init_build = !fc_valid_q && init_on[fc_vc] && !clear_i;
  assign upd_build  = fc_free && !init_on[fc_vc] && upd_found[fc_vc] && (dl_state_i == DL_ACTIVE)
                   && !clear_i;

  always_comb begin
    updfc_sent_o = '0;
    upd_credit   = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      for (int kind = 0; kind < FC_TYPES; kind++) begin
        if ((fc_vc == vc_e'(vc)) && (upd_type[vc] == TYPE_W'(kind))) begin
          updfc_sent_o[vc][kind] = upd_build;
          upd_credit             = updfc_credit_i[vc][kind];
        end
      end
    end
  end

  // This side's advertisement, completions infinite
  always_comb begin
    init_credit = '0;
    case (init_index_q)
      TYPE_W'(FC_P): begin
        init_credit.hdr  = FC_HDR_W'((fc_vc == VC1) ? ADV1_PH : ADV_PH);
        init_credit.data = FC_DATA_W'((fc_vc == VC1) ? ADV1_PD : ADV_PD);
      end
      TYPE_W'(FC_NP): begin
        init_credit.hdr  = FC_HDR_W'((fc_vc == VC1) ? ADV1_NPH : ADV_NPH);
        init_credit.data = FC_DATA_W'((fc_vc == VC1) ? ADV1_NPD : ADV_NPD);
      end
      default: init_credit = '0;
    endcase
  end

  always_comb begin
    if (init_build) begin
      fc_spec = fc_spec_dw(initfc_phase2_i ? FC_KIND_INIT2 : FC_KIND_INIT1, init_index_q, fc_vc,
                           init_credit);
    end else begin
      fc_spec = fc_spec_dw(FC_KIND_UPDATE, upd_type[fc_vc], fc_vc, upd_credit);
    end
  end

  // ===========================================================================
  // Offer to the packer
  // ===========================================================================

  // Ack and Nak go first. A flow control DLLP passed over once goes ahead of
  // the next Ack, which bounds the UpdateFC wait under a stream of Acks.
  logic fc_aged_q;
  logic offer_fc;

  assign offer_fc      = fc_valid_q && (!ack_valid_q || fc_aged_q);
  assign fc_taken      = dllp_take_i && offer_fc;
  assign dllp_valid_o  = ack_valid_q || fc_valid_q;
  assign dllp_o        = offer_fc ? fc_q : ack_q;
  assign initfc_sent_o = dllp_take_i && offer_fc && fc_set_end_q;

  // ===========================================================================
  // Slot registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q  <= 1'b0;
      fc_valid_q   <= 1'b0;
      fc_set_end_q <= 1'b0;
      fc_aged_q    <= 1'b0;
      init_index_q <= '0;
      upd_next_q   <= '0;
      turn_q       <= VC0;
    end else if (clear_i) begin
      ack_valid_q  <= 1'b0;
      fc_valid_q   <= 1'b0;
      fc_set_end_q <= 1'b0;
      fc_aged_q    <= 1'b0;
      init_index_q <= '0;
      upd_next_q   <= '0;
      turn_q       <= VC0;
    end else begin
      if (ack_build) begin
        ack_valid_q <= 1'b1;
      end else if (dllp_take_i && !offer_fc) begin
        ack_valid_q <= 1'b0;
      end

      if (init_build || upd_build) begin
        fc_valid_q   <= 1'b1;
        fc_set_end_q <= init_build && (init_index_q == TYPE_W'(FC_CPL));
      end else if (fc_taken) begin
        fc_valid_q   <= 1'b0;
        fc_set_end_q <= 1'b0;
      end

      if (dllp_take_i) begin
        fc_aged_q <= !offer_fc && fc_valid_q;
      end

      if (init_on == '0) begin
        init_index_q <= '0;
      end else if (init_build) begin
        init_index_q <= (init_index_q == TYPE_W'(FC_CPL)) ? '0 : init_index_q + 1'b1;
      end

      if (upd_build) begin
        upd_next_q[fc_vc] <= (upd_type[fc_vc] == TYPE_W'(FC_CPL)) ? '0 : upd_type[fc_vc] + 1'b1;
      end

      if (init_build || upd_build) begin
        turn_q <= (fc_vc == VC0) ? VC1 : VC0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_build) begin
      ack_q <= dllp_build(ack_spec);
    end
    if (init_build || upd_build) begin
      fc_q <= dllp_build(fc_spec);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_take_offered, dllp_take_i |-> dllp_valid_o)
  `FRP_ASSERT(a_one_updfc, $onehot0(updfc_sent_o))
  `FRP_ASSERT(a_one_initfc_vc, $onehot0(init_on))
  `FRP_ASSERT(a_vc1_fc_active, (init_build || upd_build) && (fc_vc == VC1) |-> (dl_state_i == DL_ACTIVE))
  `FRP_ASSERT(a_turn_kept, (init_build || upd_build) && (fc_want == '1) |-> (fc_vc == turn_q))
  `FRP_ASSERT(a_turn_passed, (init_build || upd_build) |=> (turn_q != $past(fc_vc)))
  `FRP_COVER(cov_vc1_initfc, init_build && (fc_vc == VC1))
  `FRP_COVER(cov_vc1_updfc, upd_build && (fc_vc == VC1))
  `FRP_COVER(cov_both_vcs_want, fc_free && (fc_want == '1))
  `FRP_COVER(cov_vc1_init_holds_slot, fc_taken && init_on[VC1] && (fc_vc == VC1) && upd_found[VC0])
  `FRP_ASSERT(a_set_end_valid, fc_set_end_q |-> fc_valid_q)
  `FRP_ASSERT(a_flush_sends_nothing, clear_i |-> !acknak_sent_o && (updfc_sent_o == '0))
  `FRP_COVER(cov_flush_with_updfc_due, clear_i && (fc_want != '0))
  `FRP_ASSERT(a_acknak_active, ack_build |-> (dl_state_i == DL_ACTIVE))
  `FRP_ASSERT_KNOWN(a_dllp_valid_known, dllp_valid_o)
  `FRP_ASSERT_KNOWN(a_sent_known, {acknak_sent_o, initfc_sent_o, updfc_sent_o})

endmodule
