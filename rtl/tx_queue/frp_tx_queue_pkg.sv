// =============================================================================
// frp_tx_queue_pkg.sv : transmit queue sizes and entry types
// =============================================================================

package frp_tx_queue_pkg;

  import frp_pkg::*;

  // ===========================================================================
  // Queue sizes
  // ===========================================================================

  localparam int unsigned P_HDRS = 128;
  localparam int unsigned NP_HDRS = TAGS;
  localparam int unsigned CPL_HDRS = 128;
  localparam int unsigned P_ROWS = 128;
  localparam int unsigned CPL_ROWS = 128;
  localparam int unsigned PREFETCH = 3;

  // Rows of each payload store kept for VC0, the rest are VC1's
  localparam int unsigned P_ROWS_VC0 = 64;
  localparam int unsigned CPL_ROWS_VC0 = 64;
  localparam int unsigned HDR_LIST_W = 9;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned MAX_DWS = 1024;
  localparam int unsigned TLP_LEN_W = $clog2(MAX_DWS + 1);
  localparam int unsigned TOTAL_W = $clog2(MAX_DWS + HDR_DWS + 1);
  localparam int unsigned BEATS_W = $clog2((MAX_DWS + HDR_DWS + BEAT_DWS - 1) / BEAT_DWS + 1);
  localparam int unsigned ROWS_W = $clog2(MAX_DWS / BEAT_DWS + 1);
  localparam int unsigned DCRED_W = $clog2(MAX_DWS / 4 + 1);
  localparam int unsigned STARVE_W = 24;
  localparam int unsigned TICK_W = 10;

  // ===========================================================================
  // Queue entry
  // ===========================================================================

  // Header queue entry. The sizes the arbiter and formatter need are worked
  // out on entry so the pick stage only compares.
  typedef struct packed {
    tx_req_t            req;
    logic [STAMP_W-1:0] stamp;
    logic               hdr_4dw;
    logic               row_data;
    logic               np_data;
    logic [BEATS_W-1:0] beats;
    logic [ROWS_W-1:0]  rows;
    logic [POS_W-1:0]   eop_pos;
    logic [DCRED_W-1:0] data_credits;
    logic               own_id;
    logic               attr_ro;
    logic               attr_ido;
  } txq_entry_t;

  // Beat in the output FIFO with what np_done needs
  typedef struct packed {
    tx_tlp_beat_t         beat;
    vc_e                  vc;
    logic                 np_sop;
    logic [TAG_IDX_W-1:0] index;
  } txq_out_t;

  // ===========================================================================
  // Entry decode
  // ===========================================================================

  // IDO compares the Completer ID of a completion, or the Requester ID of a
  // request, with the Requester IDs of the posted TLPs ahead of it.
  function automatic txq_entry_t frp_txq_entry(input fc_type_e kind, input tx_req_t req,
                                               input logic [STAMP_W-1:0] stamp,
                                               input logic [15:0] root_id);
    /* verilator lint_off UNUSEDSIGNAL */  // header views are decoded in part
    hdr_dw0_t                     dw0;
    hdr_req_dw1_t                 req_dw1;
    hdr_cpl_dw1_t                 cpl_dw1;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                         hdr_4dw;
    logic                         has_data;
    logic         [         15:0] order_id;
    logic         [TLP_LEN_W-1:0] length;
    logic         [  TOTAL_W-1:0] total;
    logic         [  TOTAL_W-1:0] beats_round;
    logic         [TLP_LEN_W-1:0] rows_round;
    logic         [TLP_LEN_W-1:0] credit_round;
    txq_entry_t                   entry;

    dw0      = frp_hdr_dw0(req.hdr);
    req_dw1  = hdr_req_dw1_t'(frp_bswap(req.hdr[1]));
    cpl_dw1  = hdr_cpl_dw1_t'(frp_bswap(req.hdr[1]));
    hdr_4dw  = frp_fmt_4dw(dw0.fmt);
    has_data = frp_fmt_has_data(dw0.fmt);
    order_id = (kind == FC_CPL) ? cpl_dw1.completer_id : req_dw1.requester_id;

    length   = '0;
    if (has_data) begin
      length = (dw0.length == '0) ? TLP_LEN_W'(MAX_DWS) : TLP_LEN_W'(dw0.length);
    end
    total              = TOTAL_W'(length) + (hdr_4dw ? TOTAL_W'(4) : TOTAL_W'(3));
    beats_round        = total + TOTAL_W'(BEAT_DWS - 1);
    rows_round         = length + TLP_LEN_W'(BEAT_DWS - 1);
    credit_round       = length + TLP_LEN_W'(3);

    entry              = '0;
    entry.req          = req;
    entry.stamp        = stamp;
    entry.hdr_4dw      = hdr_4dw;
    entry.row_data     = has_data && (kind != FC_NP);
    entry.np_data      = has_data && (kind == FC_NP);
    entry.beats        = BEATS_W'(beats_round >> POS_W);
    entry.rows         = (kind == FC_NP) ? '0 : ROWS_W'(rows_round >> POS_W);
    entry.eop_pos      = POS_W'(total - TOTAL_W'(1));
    entry.data_credits = DCRED_W'(credit_round >> 2);
    entry.own_id       = (order_id == root_id);
    entry.attr_ro      = dw0.attr[ATTR_RO];
    entry.attr_ido     = dw0.attr_ido;
    return entry;
  endfunction

endpackage
