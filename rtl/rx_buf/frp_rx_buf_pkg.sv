// =============================================================================
// frp_rx_buf_pkg.sv : receive buffer sizes and stage records
// =============================================================================

package frp_rx_buf_pkg;

  import frp_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SEGS = RX_SLOTS + 1;
  localparam int unsigned SEG_W = $clog2(SEGS);
  localparam int unsigned PUSH_W = $clog2(RX_SLOTS + 1);
  localparam int unsigned GCNT_W = 9;
  localparam int unsigned P_PTR_W = $clog2(PQ_BYTES / GRANULE_BYTES) + 1;
  localparam int unsigned C_PTR_W = RING_PTR_W;
  localparam int unsigned DWA_W = C_PTR_W + 1;
  localparam int unsigned OFFSET_W = 12;

  // A non-posted stamp this far behind the posted count is older than every
  // posted TLP not yet retired. The inbound bridge leaves at most a quarter
  // of the stamp range issued and not retired, and the posted queue and the
  // bridge stages hold PQ_HDRS + 2 more.
  localparam int unsigned STAMP_AGE = 2 ** (STAMP_W - 2) + 2 ** (STAMP_W - 4);

  // Completion queue marks, one each CPL_MARK_GAP posted TLPs. The oldest
  // mark has reached STAMP_AGE whenever CPL_MARKS are open and a new one is
  // due, so CPL_MARKS never overflow.
  localparam int unsigned CPL_MARK_GAP = 2 ** (STAMP_W - 3);
  localparam int unsigned CPL_MARKS = (STAMP_AGE + CPL_MARK_GAP - 1) / CPL_MARK_GAP;

  typedef enum logic [1:0] {
    RING_NONE,
    RING_P,
    RING_CPL
  } ring_e;

  // ===========================================================================
  // Stage records
  // ===========================================================================

  // Payload run of one TLP inside the beat
  typedef struct packed {
    logic               valid;
    ring_e              ring;
    logic [POS_W-1:0]   lo;
    logic [POS_W-1:0]   hi;
    logic [DWA_W-1:0]   dst;
    logic               start;
    logic [C_PTR_W-1:0] base;
    logic [C_PTR_W-1:0] tail;
    logic [GCNT_W-1:0]  granules;
  } seg_t;

  // TLP ending in the beat
  typedef struct packed {
    logic                 valid;
    logic                 ok;
    logic                 keep;
    logic                 stopped;
    logic                 ur;
    rx_queue_e            dest;
    logic                 carried;
    ring_e                ring;
    logic [C_PTR_W-1:0]   base;
    logic [C_PTR_W-1:0]   tail;
    logic [GCNT_W-1:0]    granules;
    logic [PUSH_W-1:0]    cum_hdr;
    logic [FC_DATA_W-1:0] cum_data;
    logic [PUSH_W-1:0]    pos;
    logic [PUSH_W-1:0]    job_pos;
    logic [PUSH_W-1:0]    posted_before;
    tlp_hdr_t             hdr;
  } tlp_end_t;

  // Credits received in one beat, per type (P, NP)
  typedef struct packed {
    logic [1:0][PUSH_W-1:0]    hdr;
    logic [1:0][FC_DATA_W-1:0] data;
  } rcv_credit_t;

  // Posted payload job
  typedef struct packed {
    logic [P_PTR_W-1:0] base;
    logic [GCNT_W-1:0]  granules;
  } job_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // 16-byte granules of a payload of the given Length field
  function automatic logic [GCNT_W-1:0] length_granules(input logic has_data,
                                                        input logic [LEN_W-1:0] length);
    logic [LEN_W:0] len;
    len = (length == '0) ? (LEN_W + 1)'(1 << LEN_W) : (LEN_W + 1)'(length);
    return has_data ? GCNT_W'((len + (LEN_W + 1)'(3)) >> 2) : '0;
  endfunction

  // 16-byte granules of a TLP's payload, which are also its data credits
  function automatic logic [GCNT_W-1:0] tlp_granules(input tlp_hdr_t hdr);
    /* verilator lint_off UNUSEDSIGNAL */
    // Only Fmt and Length count here
    hdr_dw0_t dw0;
    /* verilator lint_on UNUSEDSIGNAL */
    dw0 = frp_hdr_dw0(hdr);
    return length_granules(frp_fmt_has_data(dw0.fmt), dw0.length);
  endfunction

  // End of takes packed from place 0, one-hot, bit n for n takes
  function automatic logic [RX_SLOTS:0] packed_end(input logic [RX_SLOTS-1:0] take);
    logic [RX_SLOTS:0] ends;
    for (int unsigned step = 0; step <= RX_SLOTS; step++) begin
      logic below;
      logic above;
      below      = (step == 0) || take[step-1];
      above      = (step < RX_SLOTS) && take[step];
      ends[step] = below && !above;
    end
    return ends;
  endfunction

endpackage
