// =============================================================================
// frp_ob_tracker_pkg.sv : outbound tracker types and header helpers
// =============================================================================

package frp_ob_tracker_pkg;

  import frp_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // One chunk slot per ring granule, because every chunk holds at least one
  // granule. The granule credit then also bounds the chunks in the ring.
  localparam int unsigned CHUNKS = RING_GRANULES;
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
  localparam int unsigned GRAN_DWS = GRANULE_BYTES / 4;
  // Low address bits that hold the span of any burst (256 beats of 128 bytes)
  localparam int unsigned SPAN_W = 16;
  localparam int unsigned AXI_BURST_BEATS = 256;
  // Largest completion ring need of a read inside one 4 KiB page: a memory
  // read of 256 granules that starts off a granule boundary, and an I/O or
  // configuration read of 1,024 DWs, 256 of them on a granule boundary
  localparam int unsigned PAGE_MEM_GRANULES = 257;
  localparam int unsigned PAGE_DW_GRANULES = 1792;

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
    vc_e                vc;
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
    vc_e                 vc;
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
    vc_e                 vc;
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

  // Write burst waiting in the command queue
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [2:0]            size;
    logic [TICK_W-1:0]     tick;
    logic                  link;
    axi_resp_e             imm_resp;
    win_e                  win;
    tc_t                   tc;
    vc_e                   vc;
    mps_e                  mps;
  } wr_cmd_t;

  // Beat window of the current write beat
  typedef struct packed {
    logic [BEAT_DWS-1:0] lanes;
    logic [BEAT_DWS-1:0] at_hi;
    logic [BEAT_DWS-1:0] lo;
    logic [LANE_W-1:0]   lo_index;
    logic                mps_after;
  } beat_win_t;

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

  // Windows for the whole compares of the checks. The ECAM end lies one
  // past the last byte and can reach 2^64 or beyond.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] mem_base;
    logic [AXI_ADDR_W-1:0] mem_limit;
    logic [AXI_ADDR_W-1:0] io_base;
    logic [AXI_ADDR_W-1:0] io_limit;
    logic [AXI_ADDR_W-1:0] ecam_base;
    logic [AXI_ADDR_W:0]   ecam_end;
  } windows_t;

  // a >= b as a tree over the bits, for the same reason as the page adder
  function automatic logic frp_ob_at_least(input logic [AXI_ADDR_W-1:0] a,
                                           input logic [AXI_ADDR_W-1:0] b);
    logic [AXI_ADDR_W-1:0] greater;
    logic [AXI_ADDR_W-1:0] equal;
    greater = a & ~b;
    equal   = ~(a ^ b);
    for (int unsigned width = AXI_ADDR_W; width > 1; width = width >> 1) begin
      for (int unsigned pair = 0; pair < width / 2; pair++) begin
        greater[pair] = greater[2*pair+1] | (equal[2*pair+1] & greater[2*pair]);
        equal[pair]   = equal[2*pair+1] & equal[2*pair];
      end
    end
    return greater[0] | equal[0];
  endfunction

  function automatic win_e frp_ob_window(input windows_t win, input logic [AXI_ADDR_W-1:0] addr);
    if (frp_ob_at_least(addr, win.mem_base) && frp_ob_at_least(win.mem_limit, addr)) begin
      return WIN_MEM;
    end else if (frp_ob_at_least(addr, win.io_base) && frp_ob_at_least(win.io_limit, addr)) begin
      return WIN_IO;
    end else if (frp_ob_at_least(addr, win.ecam_base) && ({1'b0, addr} < win.ecam_end)) begin
      return WIN_CFG;
    end
    return WIN_NONE;
  endfunction

  // End of the ECAM window for the checks. A bus count of 0 gives no window
  // at any base.
  function automatic logic [AXI_ADDR_W:0] frp_ob_ecam_end(input logic [AXI_ADDR_W-1:0] base,
                                                          input logic [7:0] buses);
    if (buses == '0) begin
      return '0;
    end
    return {1'b0, base} + {1'b0, {(AXI_ADDR_W - 28) {1'b0}}, buses, 20'h0};
  endfunction

  function automatic logic [DW_W-1:0] frp_ob_dw0(input tlp_fmt_e fmt, input tlp_type_e kind,
                                                 input logic [1:0] gen,
                                                 input logic [LEN_W-1:0] length,
                                                 input tc_t tc = '0);
    hdr_dw0_t dw0;
    dw0        = '0;
    dw0.fmt    = fmt;
    dw0.kind   = kind;
    dw0.tc     = tc;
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

  // Sum of two page numbers as a parallel-prefix adder. Synthesis maps a
  // plain add of this width to a ripple adder, which leaves no time for the
  // header build behind the memory offset add.
  localparam int unsigned PAGE_W = AXI_ADDR_W - 12;

  function automatic logic [PAGE_W-1:0] frp_ob_page_add(input logic [PAGE_W-1:0] a,
                                                        input logic [PAGE_W-1:0] b);
    logic [PAGE_W-1:0] generate_q;
    logic [PAGE_W-1:0] propagate_q;
    logic [PAGE_W-1:0] generate_d;
    logic [PAGE_W-1:0] propagate_d;
    generate_q  = a & b;
    propagate_q = a ^ b;
    for (int unsigned span = 1; span < PAGE_W; span = span << 1) begin
      generate_d  = generate_q;
      propagate_d = propagate_q;
      for (int unsigned bit_index = span; bit_index < PAGE_W; bit_index++) begin
        generate_d[bit_index] = generate_q[bit_index]
                              | (propagate_q[bit_index] & generate_q[bit_index-span]);
        propagate_d[bit_index] = propagate_q[bit_index] & propagate_q[bit_index-span];
      end
      generate_q  = generate_d;
      propagate_q = propagate_d;
    end
    return (a ^ b) ^ {generate_q[PAGE_W-2:0], 1'b0};
  endfunction

  // a - b on the page adder with a carry in, because {a, 1} plus {~b, 1} is
  // twice a - b
  function automatic logic [31:0] frp_ob_offset(input logic [31:0] a, input logic [31:0] b);
    /* verilator lint_off UNUSEDSIGNAL */  // the carry-in bit and the zero top
    logic [PAGE_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = frp_ob_page_add(PAGE_W'({a, 1'b1}), PAGE_W'({~b, 1'b1}));
    return sum[32:1];
  endfunction

  // x + 1 with the carries formed as prefix ANDs
  function automatic logic [AXI_ADDR_W-1:0] frp_ob_increment(input logic [AXI_ADDR_W-1:0] x);
    logic [AXI_ADDR_W-1:0] ones_q;
    logic [AXI_ADDR_W-1:0] ones_d;
    ones_q = x;
    for (int unsigned span = 1; span < AXI_ADDR_W; span = span << 1) begin
      ones_d = ones_q;
      for (int unsigned bit_index = span; bit_index < AXI_ADDR_W; bit_index++) begin
        ones_d[bit_index] = ones_q[bit_index] & ones_q[bit_index-span];
      end
      ones_q = ones_d;
    end
    return x ^ {ones_q[AXI_ADDR_W-2:0], 1'b1};
  endfunction

  // Low bits of the last byte of an INCR burst, (address | size mask) +
  // (len << size), with the carry into the upper bits on top
  function automatic logic [SPAN_W:0] frp_ob_burst_low(
      input logic [SPAN_W-1:0] addr, input logic [7:0] len, input logic [2:0] size);
    return {1'b0, addr | SPAN_W'((SPAN_W'(1) << size) - 1'b1)} + ((SPAN_W + 1)'(len) << size);
  endfunction

endpackage
