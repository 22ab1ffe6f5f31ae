// =============================================================================
// frp_ib_bridge_pkg.sv : inbound bridge descriptors and helpers
// =============================================================================

package frp_ib_bridge_pkg;

  import frp_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LANE_W = $clog2(BEAT_DWS);
  localparam int unsigned DWLEN_W = LEN_W + 1;
  localparam int unsigned BEATS_W = 6;
  localparam int unsigned BYTES_W = BCNT_W + 1;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned MPS_DWS = MPS_BYTES / 4;
  localparam int unsigned MPS_DW_W = $clog2(MPS_DWS);

  // Posted TLPs that may be issued behind the oldest write still owed a B.
  // A quarter of the stamp range leaves room for the posted TLPs queued ahead
  // of a read, so the stamp compare of the read path never wraps.
  localparam int unsigned P_BEHIND_MAX = 2 ** (STAMP_W - 2);

  // AXI attributes of every bridge transaction
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [3:0] AXI_CACHE = 4'b0010;
  localparam logic [2:0] AXI_PROT = 3'b010;

  // ===========================================================================
  // Write data descriptor
  // ===========================================================================

  // One per posted TLP with a payload, in AW order across both VCs. vc names
  // the posted data queue that holds the payload. A discarded payload is read
  // from that queue and dropped.
  typedef struct packed {
    vc_e                vc;
    logic               discard;
    logic [LANE_W-1:0]  lane;
    logic [DWLEN_W-1:0] last_dw;
    logic [3:0]         first_be;
    logic [3:0]         last_be;
    logic               single;
    logic [BEATS_W-1:0] in_beats;
    logic [BEATS_W-1:0] out_beats;
  } wr_desc_t;

  // ===========================================================================
  // Non-posted descriptor
  // ===========================================================================

  // One per non-posted request, in arrival order. A read owes `beats` R beats.
  // Its completions carry at most the payload limit `mps` each. The first
  // runs to the next limit-aligned address, carries first_dws DWs and is
  // built from first_in R beats into first_out beats.
  typedef struct packed {
    logic               read;
    logic               lock;
    logic [15:0]        requester_id;
    logic [TAG_W-1:0]   tag;
    logic [2:0]         tc;
    logic [1:0]         attr;
    logic               ido;
    logic [DWLEN_W-1:0] length;
    logic [LANE_W-1:0]  lane;
    logic [BYTES_W-1:0] byte_count;
    logic [6:0]         lower_addr;
    logic [1:0]         lead_bytes;
    logic [BEATS_W-1:0] beats;
    logic [MPS_DW_W:0]  first_dws;
    logic [2:0]         first_in;
    logic [2:0]         first_out;
    mps_e               mps;
  } np_desc_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Address of a request header in datapath order, DW aligned
  /* verilator lint_off UNUSEDSIGNAL */  // DW1 holds no address bits
  function automatic logic [AXI_ADDR_W-1:0] hdr_addr(input tlp_hdr_t hdr);
    /* verilator lint_on UNUSEDSIGNAL */
    if (frp_fmt_4dw(hdr[0][7:5])) begin
      return {frp_bswap(hdr[2]), frp_bswap(hdr[3])} & ~64'h3;
    end
    return {32'b0, frp_bswap(hdr[2])} & ~64'h3;
  endfunction

  // Completion payload limit in DWs. The unused code reads as the smallest.
  function automatic logic [MPS_DW_W:0] limit_dws(input mps_e mps);
    unique case (mps)
      MPS_256: return (MPS_DW_W + 1)'(64);
      MPS_512: return (MPS_DW_W + 1)'(128);
      default: return (MPS_DW_W + 1)'(32);
    endcase
  endfunction

  // Length field in DWs, 0 meaning 1024
  function automatic logic [DWLEN_W-1:0] hdr_length(input logic [LEN_W-1:0] length);
    return (length == '0) ? DWLEN_W'(1024) : DWLEN_W'(length);
  endfunction

  // Disabled bytes below the first enabled byte of the first DW
  function automatic logic [1:0] lead_zeros(input logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    if (be[3]) return 2'd3;
    return 2'd0;
  endfunction

  // Disabled bytes above the last enabled byte of a DW
  function automatic logic [1:0] trail_zeros(input logic [3:0] be);
    if (be[3]) return 2'd0;
    if (be[2]) return 2'd1;
    if (be[1]) return 2'd2;
    if (be[0]) return 2'd3;
    return 2'd0;
  endfunction

  // Completion header in datapath order
  /* verilator lint_off UNUSEDSIGNAL */  // the plan fields of desc are not header fields
  function automatic tlp_hdr_t cpl_header(
      input np_desc_t desc, input logic [15:0] completer_id, input cpl_status_e status,
      input logic with_data, input logic [MPS_DW_W:0] dws, input logic [BCNT_W-1:0] byte_count,
      input logic [6:0] lower_addr);
    /* verilator lint_on UNUSEDSIGNAL */
    hdr_dw0_t     dw0;
    hdr_cpl_dw1_t dw1;
    hdr_cpl_dw2_t dw2;
    dw0              = '0;
    dw0.fmt          = with_data ? FMT_3DW_DATA : FMT_3DW;
    dw0.kind         = desc.lock ? TYPE_CPL_LK : TYPE_CPL;
    dw0.tag9         = desc.tag[9];
    dw0.tc           = desc.tc;
    dw0.tag8         = desc.tag[8];
    dw0.attr_ido     = desc.ido;
    dw0.attr         = desc.attr;
    dw0.length       = with_data ? LEN_W'(dws) : '0;
    dw1.completer_id = completer_id;
    dw1.status       = status;
    dw1.bcm          = 1'b0;
    dw1.byte_count   = byte_count;
    dw2.requester_id = desc.requester_id;
    dw2.tag          = desc.tag[7:0];
    dw2.reserved     = 1'b0;
    dw2.lower_addr   = lower_addr;
    return {32'b0, frp_bswap(dw2), frp_bswap(dw1), frp_bswap(dw0)};
  endfunction

  // Address compare a >= b as a tree of 4-bit groups. Written out, because a
  // plain compare of 52 or 64 bits was mapped to a ripple chain of some 30
  // cells.
  localparam int unsigned ADDR_GROUPS = AXI_ADDR_W / 4;

  function automatic logic addr_ge(input logic [AXI_ADDR_W-1:0] a, input logic [AXI_ADDR_W-1:0] b);
    logic [ADDR_GROUPS-1:0] gt;
    logic [ADDR_GROUPS-1:0] eq;
    for (int g = 0; g < ADDR_GROUPS; g++) begin
      gt[g] = a[4*g+:4] > b[4*g+:4];
      eq[g] = a[4*g+:4] == b[4*g+:4];
    end
    for (int step = 1; step < ADDR_GROUPS; step = 2 * step) begin
      for (int g = 0; g + step < ADDR_GROUPS; g = g + 2 * step) begin
        gt[g] = gt[g+step] || (eq[g+step] && gt[g]);
        eq[g] = eq[g+step] && eq[g];
      end
    end
    return gt[0] || eq[0];
  endfunction

  // Every touched page must sit in one window that allows the direction
  function automatic logic fw_window_hit(input fw_window_t window, input logic write,
                                         input logic [AXI_ADDR_W-1:PAGE_SHIFT] first_page,
                                         input logic [AXI_ADDR_W-1:PAGE_SHIFT] last_page);
    return window.enable && (write ? window.write_en : window.read_en)
        && addr_ge(AXI_ADDR_W'(first_page), AXI_ADDR_W'(window.base))
        && addr_ge(AXI_ADDR_W'(window.limit), AXI_ADDR_W'(last_page));
  endfunction

  function automatic logic fw_hit(input fw_window_t [FW_WINDOWS-1:0] windows, input logic write,
                                  input logic [AXI_ADDR_W-1:PAGE_SHIFT] first_page,
                                  input logic [AXI_ADDR_W-1:PAGE_SHIFT] last_page);
    logic hit;
    hit = 1'b0;
    for (int n = 0; n < FW_WINDOWS; n++) begin
      hit = hit || fw_window_hit(windows[n], write, first_page, last_page);
    end
    return hit;
  endfunction

endpackage
