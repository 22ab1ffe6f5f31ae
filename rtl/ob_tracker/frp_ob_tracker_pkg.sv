// =============================================================================
// frp_ob_tracker_pkg.sv : outbound tracker types and header helpers
// =============================================================================

package frp_ob_tracker_pkg;

  import frp_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CHUNKS = 1024;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned BYTES_W = 13;
  localparam int unsigned DWCNT_W = 11;
  localparam int unsigned RESV_W = 9;
  localparam int unsigned CREDIT_W = 14;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned POSTED_W = 16;
  localparam int unsigned LANE_W = $clog2(BEAT_DWS);
  localparam int unsigned LINE_W = $clog2(BEAT_BYTES);
  localparam int unsigned OWED_W = 10;
  localparam int unsigned RBURSTS = 512;
  localparam int unsigned WBURSTS = 64;
  localparam int unsigned MPS_DWS = MPS_BYTES / 4;
  localparam int unsigned GRAN_DWS = GRANULE_BYTES / 4;

  // ===========================================================================
  // AXI encodings
  // ===========================================================================

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    AXI_FIXED = 2'b00,
    AXI_INCR  = 2'b01,
    AXI_WRAP  = 2'b10
  } axi_burst_e;

  // ===========================================================================
  // Windows and request kinds
  // ===========================================================================

  typedef enum logic [1:0] {
    WIN_NONE = 2'd0,
    WIN_MEM  = 2'd1,
    WIN_IO   = 2'd2,
    WIN_CFG  = 2'd3
  } win_e;

  typedef enum logic [1:0] {
    KIND_MEM_RD = 2'd0,
    KIND_DW_RD  = 2'd1,
    KIND_DW_WR  = 2'd2
  } req_kind_e;

  // Tracker entry fields written at issue
  typedef struct packed {
    req_kind_e          kind;
    logic               is_cfg;
    logic [BYTES_W-1:0] bytes;
    logic [6:0]         lower_addr;
    logic [RESV_W-1:0]  resv;
    logic [TICK_W-1:0]  tick;
    logic [DWCNT_W-1:0] dw_count;
  } alloc_t;

  // Read burst as the R side sees it
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [2:0]          size;
    logic [LINE_W-1:0]   addr;
    logic [7:0]          len;
    logic [8:0]          lines;
    logic                link;
    axi_resp_e           resp;
  } rd_burst_t;

  // Write burst as the B side sees it
  typedef enum logic [1:0] {
    WDONE_IMM    = 2'd0,
    WDONE_POSTED = 2'd1,
    WDONE_NP     = 2'd2
  } wdone_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    wdone_e              kind;
    axi_resp_e           resp;
    logic [POSTED_W-1:0] posted;
  } wr_burst_t;

  // Payload piece of one W beat
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [LANE_W-1:0] lane;
    logic [LANE_W:0]   count;
    logic              last;
  } segment_t;

  // Issue-order list of tracker entries
  typedef struct packed {
    logic [TAG_IDX_W-1:0] index;
    logic                 last;
    logic                 cut;
  } entry_ref_t;

  // Completion ring chunk
  typedef struct packed {
    logic [RING_PTR_W-2:0] granule;
    logic [DWCNT_W-1:0]    dw_count;
  } chunk_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] mem_base;
    logic [AXI_ADDR_W-1:0] mem_limit;
    logic [AXI_ADDR_W-1:0] io_base;
    logic [AXI_ADDR_W-1:0] io_limit;
    logic [AXI_ADDR_W-1:0] ecam_base;
    logic [AXI_ADDR_W-1:0] ecam_end;
  } windows_t;

  function automatic win_e frp_ob_window(input windows_t win, input logic [AXI_ADDR_W-1:0] addr);
    if ((addr >= win.mem_base) && (addr <= win.mem_limit)) begin
      return WIN_MEM;
    end else if ((addr >= win.io_base) && (addr <= win.io_limit)) begin
      return WIN_IO;
    end else if ((addr >= win.ecam_base) && (addr < win.ecam_end)) begin
      return WIN_CFG;
    end
    return WIN_NONE;
  endfunction

  function automatic logic [DW_W-1:0] frp_ob_dw0(input tlp_fmt_e fmt, input tlp_type_e kind,
                                                 input logic [1:0] gen,
                                                 input logic [LEN_W-1:0] length);
    hdr_dw0_t dw0;
    dw0        = '0;
    dw0.fmt    = fmt;
    dw0.kind   = kind;
    dw0.tag9   = gen[1];
    dw0.tag8   = gen[0];
    dw0.length = length;
    return frp_bswap(dw0);
  endfunction

  function automatic logic [DW_W-1:0] frp_ob_dw1(input logic [15:0] requester_id,
                                                 input logic [7:0] tag, input logic [3:0] last_be,
                                                 input logic [3:0] first_be);
    hdr_req_dw1_t dw1;
    dw1.requester_id = requester_id;
    dw1.tag          = tag;
    dw1.last_be      = last_be;
    dw1.first_be     = first_be;
    return frp_bswap(dw1);
  endfunction

  // First and last DW byte enables of a byte range [first, last]
  function automatic logic [3:0] frp_ob_first_be(input logic [1:0] first);
    return 4'b1111 << first;
  endfunction

  function automatic logic [3:0] frp_ob_last_be(input logic [1:0] last);
    return 4'b1111 >> (2'd3 - last);
  endfunction

endpackage
