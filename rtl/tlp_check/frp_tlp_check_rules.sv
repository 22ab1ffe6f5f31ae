// =============================================================================
// frp_tlp_check_rules.sv : header rules for one ending TLP
// =============================================================================

`include "frp_assert.svh"

module frp_tlp_check_rules
  import frp_pkg::*;
  import frp_tlp_check_pkg::*;
#(
    parameter int unsigned CNT_W = 11
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  mps_e                  mps_i,
    input  vc_cfg_t               vc_i,
    input  tlp_hdr_t              hdr_i,
    input  logic      [CNT_W-1:0] dws_i,
    output rx_queue_e             queue_o,
    output logic                  ecrc_o,
    output logic                  malformed_o,
    output logic                  unsupported_o,
    output logic                  poisoned_o,
    output logic                  silent_o
);

  localparam int unsigned LEN_EFF_W = LEN_W + 1;
  localparam int unsigned PAGE_DWS = 1024;

  // ===========================================================================
  // Fields
  // ===========================================================================

  // Header views are taken whole, and only some of their fields are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_dw0_t                     dw0;
  hdr_req_dw1_t                 dw1;
  logic         [     DW_W-1:0] addr_low;
  /* verilator lint_on UNUSEDSIGNAL */
  tlp_class_e                   kind_class;
  logic         [          7:0] msg_code;
  logic         [          2:0] route;
  logic                         has_data;
  logic         [LEN_EFF_W-1:0] len_eff;
  logic         [    CNT_W-1:0] dws_expected;
  logic         [  LEN_EFF_W:0] page_end;

  assign dw0 = frp_hdr_dw0(hdr_i);
  assign dw1 = hdr_req_dw1_t'(frp_bswap(hdr_i[1]));
  assign addr_low = frp_bswap(dw0.fmt[0] ? hdr_i[3] : hdr_i[2]);
  assign kind_class = tlp_class(dw0.fmt, dw0.kind);
  assign msg_code = {dw1.last_be, dw1.first_be};
  assign route = dw0.kind[2:0];
  assign has_data = frp_fmt_has_data(dw0.fmt);
  assign len_eff = (dw0.length == '0) ? LEN_EFF_W'(PAGE_DWS) : LEN_EFF_W'(dw0.length);

  assign dws_expected = CNT_W'(frp_fmt_4dw(
      dw0.fmt
  ) ? 4 : 3) + (has_data ? CNT_W'(len_eff) : '0) + CNT_W'(dw0.td);

  assign page_end = (LEN_EFF_W + 1)'(addr_low[11:2]) + (LEN_EFF_W + 1)'(len_eff);

  // ===========================================================================
  // Malformed
  // ===========================================================================

  logic                 undefined;
  logic                 length_bad;
  logic [LEN_EFF_W-1:0] mps_dws;
  logic                 mps_bad;
  logic                 tc_bad;
  logic                 page_cross;
  logic                 be_bad;
  logic                 io_cfg_bad;
  logic                 has_be;

  assign has_be = kind_class inside {CLASS_MEM, CLASS_MEM_LK, CLASS_IO, CLASS_CFG};
  assign undefined = (kind_class == CLASS_NONE);
  assign length_bad = (dws_i != dws_expected);
  assign mps_dws = LEN_EFF_W'(32) << mps_i;
  assign mps_bad = has_data && (len_eff > mps_dws);
  // A message may only use TC0, whatever the map holds
  assign tc_bad = !frp_tc_mapped(vc_i, dw0.tc) || ((kind_class == CLASS_MSG) && (dw0.tc != 3'd0));
  assign page_cross = (kind_class inside {CLASS_MEM, CLASS_MEM_LK})
                    && (page_end > (LEN_EFF_W + 1)'(PAGE_DWS));

  always_comb begin
    be_bad = 1'b0;
    if (has_be) begin
      if (len_eff == LEN_EFF_W'(1)) begin
        be_bad = (dw1.last_be != 4'h0);
      end else begin
        be_bad = (dw1.first_be == 4'h0) || (dw1.last_be == 4'h0);
      end
    end
  end

  assign io_cfg_bad = (kind_class inside {CLASS_IO, CLASS_CFG})
                    && ((len_eff != LEN_EFF_W'(1)) || (dw0.attr != 2'b00) || dw0.attr_ido);

  assign malformed_o = undefined || length_bad || mps_bad || tc_bad || page_cross || be_bad
                     || io_cfg_bad;

  // ===========================================================================
  // Unsupported and silently dropped
  // ===========================================================================

  logic msg_route_ok;
  logic msg_code_ok;
  logic msg_vendor_1;

  assign msg_route_ok = route inside {ROUTE_RC, ROUTE_BCAST, ROUTE_LOCAL, ROUTE_GATHER};
  assign msg_vendor_1 = (msg_code == MSG_VENDOR_1);

  // Messages a root port takes from below, without data only
  always_comb begin
    unique case (msg_code)
      MSG_LTR, MSG_PM_PME, MSG_PME_TO_ACK,
      MSG_ASSERT_INTA, MSG_ASSERT_INTB, MSG_ASSERT_INTC, MSG_ASSERT_INTD,
      MSG_DEASSERT_INTA, MSG_DEASSERT_INTB, MSG_DEASSERT_INTC, MSG_DEASSERT_INTD,
      MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL:
      msg_code_ok = !has_data;
      default: msg_code_ok = 1'b0;
    endcase
  end

  always_comb begin
    unsupported_o = 1'b0;
    silent_o      = 1'b0;
    unique case (kind_class)
      CLASS_MEM_LK, CLASS_IO, CLASS_CFG, CLASS_ATOMIC, CLASS_DMWR: unsupported_o = 1'b1;
      CLASS_MSG: begin
        if (!msg_route_ok) begin
          unsupported_o = 1'b1;
        end else if (msg_vendor_1) begin
          silent_o = 1'b1;
        end else begin
          unsupported_o = !msg_code_ok;
        end
      end
      default: begin
        unsupported_o = 1'b0;
        silent_o      = 1'b0;
      end
    endcase
  end

  // ===========================================================================
  // Poisoned and ECRC
  // ===========================================================================

  assign poisoned_o = dw0.ep && has_data && (kind_class inside {CLASS_MEM, CLASS_MSG});
  assign ecrc_o     = dw0.td;
  assign queue_o    = tlp_queue(dw0.fmt, dw0.kind);

  `FRP_ASSERT_KNOWN(a_rules_hdr_known, valid_i ? hdr_i[0] : '0)
  `FRP_ASSERT(a_rules_queue_none_malformed, valid_i && (queue_o == RXQ_NONE) |-> malformed_o)

  // Length against the MPS setting
  `FRP_ASSERT(a_rules_mps_legal, valid_i |-> (mps_i != mps_e'(2'd3)))
  `FRP_ASSERT(a_rules_over_128, valid_i && has_data && (mps_i == MPS_128)
              && (len_eff > LEN_EFF_W'(128 / 4)) |-> malformed_o)
  `FRP_ASSERT(a_rules_over_256, valid_i && has_data && (mps_i == MPS_256)
              && (len_eff > LEN_EFF_W'(256 / 4)) |-> malformed_o)
  `FRP_ASSERT(a_rules_over_512, valid_i && has_data && (len_eff > LEN_EFF_W'(512 / 4)) |-> malformed_o)
  `FRP_ASSERT(a_rules_within_mps_kept,
              valid_i && !(undefined || length_bad || tc_bad || page_cross || be_bad || io_cfg_bad)
              && (!has_data || (len_eff <= (LEN_EFF_W'(128 / 4) << mps_i))) |-> !malformed_o)
  `FRP_COVER(cov_rules_over_setting_below_512, valid_i && has_data && mps_bad
             && (len_eff <= LEN_EFF_W'(512 / 4)))

endmodule
