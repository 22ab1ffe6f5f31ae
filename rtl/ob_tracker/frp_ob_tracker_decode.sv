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
    input logic     [TICK_W-1:0] tick_i,

    // AXI address channel
    input  logic [  AXI_ID_W-1:0] a_id_i,
    input  logic [AXI_ADDR_W-1:0] a_addr_i,
    input  logic [           7:0] a_len_i,
    input  logic [           2:0] a_size_i,
    input  logic [           1:0] a_burst_i,
    input  logic                  a_valid_i,
    output logic                  a_ready_o,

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
    output logic                       link_o,
    output axi_resp_e                  resp_o,
    output logic                       alive_o,
    output logic                       busy_o
);

  // ===========================================================================
  // Windows
  // ===========================================================================

  windows_t windows;

  assign windows.mem_base = cfg_i.mem_base;
  assign windows.mem_limit = cfg_i.mem_limit;
  assign windows.io_base = cfg_i.io_base;
  assign windows.io_limit = cfg_i.io_limit;
  assign windows.ecam_base = cfg_i.ecam_base;
  assign windows.ecam_end = cfg_i.ecam_base + {{(AXI_ADDR_W - 28) {1'b0}}, cfg_i.ecam_buses, 20'h0};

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
  logic [             SPAN_W:0] low_next;
  logic [                  7:0] len_q;
  logic [                  2:0] size_q;
  logic                         incr_q;
  logic [           TICK_W-1:0] tick_q;
  win_e                         win_q;
  logic                         take;

  assign low_next = frp_ob_burst_low(a_addr_i[SPAN_W-1:0], a_len_i, a_size_i);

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

  assign a_ready_o = live_q && (!valid_q || done_i);
  assign take      = a_valid_i && a_ready_o;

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

  // The start window is decoded from the AXI inputs
  always_ff @(posedge clk_i) begin
    if (take) begin
      id_q   <= a_id_i;
      addr_q <= a_addr_i;
      win_q  <= frp_ob_window(windows, a_addr_i);
      low_q  <= low_next[SPAN_W-1:0];
      len_q  <= a_len_i;
      size_q <= a_size_i;
      incr_q <= (a_burst_i == AXI_INCR);
      tick_q <= tick_i;
    end
  end

  // Last byte of the burst. Only its low bits are summed from the AXI
  // inputs. A carry out of them means the burst crosses a 64 KiB boundary,
  // which AXI does not allow, and the decode then waits one cycle while the
  // upper bits are stepped from registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_ok_q <= 1'b1;
    end else if (clear_i) begin
      end_ok_q <= 1'b1;
    end else if (take) begin
      end_ok_q <= !low_next[SPAN_W];
    end else begin
      end_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      high_q <= a_addr_i[AXI_ADDR_W-1:SPAN_W];
    end else if (!end_ok_q) begin
      high_q <= high_q + 1'b1;
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic up;

  assign up      = dl_up_i && alive_q && !contain_i;
  assign end_o   = {high_q, low_q};
  assign valid_o = valid_q && end_ok_q;
  assign id_o    = id_q;
  assign addr_o  = addr_q;
  assign len_o   = len_q;
  assign size_o  = size_q;
  assign tick_o  = tick_q;
  assign win_o   = win_q;
  assign link_o  = up && incr_q && (win_q != WIN_NONE) && (win_q == frp_ob_window(windows, end_o));
  assign resp_o  = (!up || !incr_q) ? AXI_SLVERR : AXI_DECERR;
  assign alive_o = dl_up_i && alive_q;
  assign busy_o  = valid_q;

  logic cfg_unused;

  assign cfg_unused = ^cfg_i;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_addr_hs, a_valid_i, a_ready_o, {a_id_i, a_addr_i, a_len_i, a_size_i,
                                                          a_burst_i})
  `FRP_ASSERT_KNOWN(a_addr_valid_known, a_valid_i)
  `FRP_ASSERT(a_done_valid, done_i |-> valid_o)

  `FRP_COVER(cov_burst_not_incr, valid_o && done_i && !incr_q)
  `FRP_COVER(cov_link_down_at_once, valid_o && done_i && incr_q && !dl_up_i)

endmodule
