// =============================================================================
// frp_msg.sv : INTx, error and PME messages
// =============================================================================

`include "frp_assert.svh"

module frp_msg
  import frp_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // port list is fixed by the top; no field is used here
    input  frp_cfg_t       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // containment acts through DL_Up; only clear is used
    input  ctm_t           ctm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           dl_up_i,
    input  logic           msg_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only Fmt, Type and the message code are decoded
    input  tlp_hdr_t       msg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           pme_clear_i,
    output logic     [3:0] intx_o,
    output logic           pme_o,
    output err_vec_t       err_o
);

  localparam int unsigned INTX_PINS = 4;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [          1:0] kind_prefix;
  logic [          7:0] code;
  logic                 is_msg;
  logic                 intx_assert;
  logic                 intx_deassert;
  logic [INTX_PINS-1:0] intx_pin;
  logic                 err_cor;
  logic                 err_nonfatal;
  logic                 err_fatal;
  logic                 pm_pme;

  // Type[4:3] sits in bits 4:3 of header byte 0
  assign kind_prefix   = msg_i[0][4:3];
  assign code          = msg_i[1][31:24];
  assign is_msg        = msg_valid_i && (kind_prefix == TYPE_MSG_PREFIX);

  assign intx_assert   = is_msg && (code[7:2] == MSG_ASSERT_INTA[7:2]);
  assign intx_deassert = is_msg && (code[7:2] == MSG_DEASSERT_INTA[7:2]);
  assign intx_pin      = INTX_PINS'(1) << code[1:0];

  assign err_cor       = is_msg && (code == MSG_ERR_COR);
  assign err_nonfatal  = is_msg && (code == MSG_ERR_NONFATAL);
  assign err_fatal     = is_msg && (code == MSG_ERR_FATAL);
  assign pm_pme        = is_msg && (code == MSG_PM_PME);

  // ===========================================================================
  // INTx levels
  // ===========================================================================

  logic [INTX_PINS-1:0] intx_d;
  logic [INTX_PINS-1:0] intx_q;

  // The levels are held clear while DL_Up is low, so a message that the
  // bridge passes after the link went down cannot leave a pin asserted.
  always_comb begin
    intx_d = intx_q;
    if (intx_assert) begin
      intx_d = intx_q | intx_pin;
    end
    if (intx_deassert) begin
      intx_d = intx_q & ~intx_pin;
    end
    if (!dl_up_i || ctm_i.clear) begin
      intx_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intx_q <= '0;
    end else begin
      intx_q <= intx_d;
    end
  end

  assign intx_o = intx_q;

  // ===========================================================================
  // PME status
  // ===========================================================================

  logic pme_d;
  logic pme_q;

  // A PME arriving in the cycle of a clear sets the status again, so the
  // event is not lost.
  always_comb begin
    pme_d = pme_q;
    if (pme_clear_i) begin
      pme_d = 1'b0;
    end
    if (pm_pme) begin
      pme_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pme_q <= 1'b0;
    end else begin
      pme_q <= pme_d;
    end
  end

  assign pme_o = pme_q;

  // ===========================================================================
  // Error message pulses
  // ===========================================================================

  err_vec_t err_d;
  err_vec_t err_q;

  always_comb begin
    err_d                   = '0;
    err_d[ERR_MSG_COR]      = err_cor;
    err_d[ERR_MSG_NONFATAL] = err_nonfatal;
    err_d[ERR_MSG_FATAL]    = err_fatal;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_KNOWN(a_msg_valid_known, msg_valid_i)
  `FRP_ASSERT(a_msg_hdr_known, msg_valid_i |-> !$isunknown(msg_i[1:0]))
  `FRP_ASSERT(a_msg_intx_down, !dl_up_i |=> (intx_o == '0))
  `FRP_ASSERT(a_msg_intx_cause, (intx_o != $past(intx_o)) |-> $past
                                (intx_assert || intx_deassert || !dl_up_i || ctm_i.clear))
  `FRP_ASSERT(a_msg_pme_held, ($past(pme_o) && !$past(pme_clear_i)) |-> pme_o)
  `FRP_ASSERT(
      a_msg_err_only_own,
      (err_o & ~((ERRS'(1) << ERR_MSG_COR) | (ERRS'(1) << ERR_MSG_NONFATAL) | (ERRS'(1) << ERR_MSG_FATAL))) == '0)
  `FRP_ASSERT(a_msg_one_kind, $onehot0({intx_assert, intx_deassert, err_cor, err_nonfatal,
                                        err_fatal, pm_pme}))

endmodule
