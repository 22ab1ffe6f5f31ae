// =============================================================================
// frp_pkg.sv : root port sizes, encodings and interfaces
// =============================================================================

package frp_pkg;

  // ===========================================================================
  // Datapath and link sizes
  // ===========================================================================

  localparam int unsigned DW_W = 32;
  localparam int unsigned BEAT_DWS = 32;
  localparam int unsigned BEAT_W = BEAT_DWS * DW_W;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned POS_W = $clog2(BEAT_DWS);
  localparam int unsigned SLOTS = 4;
  localparam int unsigned RX_SLOTS = SLOTS + 1;
  localparam int unsigned SEQ_W = 12;
  localparam int unsigned HDR_DWS = 4;
  localparam int unsigned HDR_W = HDR_DWS * DW_W;
  localparam int unsigned LEN_W = 10;
  localparam int unsigned BCNT_W = 12;

  // ===========================================================================
  // Block sizes
  // ===========================================================================

  localparam int unsigned REPLAY_BYTES = 32768;
  localparam int unsigned REPLAY_TLPS = 1024;
  localparam int unsigned TAGS = 256;
  localparam int unsigned TAG_IDX_W = $clog2(TAGS);
  localparam int unsigned TAG_W = 10;
  localparam int unsigned PQ_HDRS = 64;
  localparam int unsigned PQ_BYTES = 16384;
  localparam int unsigned NPQ_HDRS = 64;
  localparam int unsigned CPLQ_HDRS = 512;
  localparam int unsigned CPL_RING_BYTES = 32768;
  localparam int unsigned GRANULE_BYTES = 16;
  localparam int unsigned RING_GRANULES = CPL_RING_BYTES / GRANULE_BYTES;
  localparam int unsigned RING_PTR_W = $clog2(RING_GRANULES) + 1;
  localparam int unsigned FW_WINDOWS = 16;
  localparam int unsigned M_RD_OUT = 128;
  localparam int unsigned M_WR_OUT = 128;
  localparam int unsigned MPS_BYTES = 512;
  localparam int unsigned RCB_BYTES = 64;
  localparam int unsigned R_BEATS_MAX = 448;
  localparam int unsigned STAMP_W = 12;

  // ===========================================================================
  // Virtual channels and traffic classes
  // ===========================================================================

  localparam int unsigned VCS = 2;
  localparam int unsigned TCS = 8;
  localparam int unsigned VC_WEIGHT_W = 6;
  localparam int unsigned SHARE_W = 9;

  typedef enum logic {
    VC0 = 1'b0,
    VC1 = 1'b1
  } vc_e;

  typedef logic [2:0] tc_t;
  typedef logic [TCS-1:0] tc_map_t;

  // VC1 receive sizes
  localparam int unsigned PQ1_HDRS = 32;
  localparam int unsigned PQ1_BYTES = 8192;
  localparam int unsigned NPQ1_HDRS = 32;
  localparam int unsigned CPL_RING1_BYTES = 8192;

  // Reset shares of tracker entries and owed R beats kept for VC1
  localparam int unsigned VC1_SHARE_ENTRIES = 32;
  localparam int unsigned VC1_SHARE_BEATS = 64;

  // Flow control state of VC1, beside the DLCMSM of VC0
  typedef enum logic [1:0] {
    VC_OFF   = 2'd0,
    VC_INIT1 = 2'd1,
    VC_INIT2 = 2'd2,
    VC_READY = 2'd3
  } vc_state_e;

  // ===========================================================================
  // Advertised credits
  // ===========================================================================

  localparam int unsigned FC_HDR_W = 8;
  localparam int unsigned FC_DATA_W = 12;
  localparam int unsigned ADV_PH = 64;
  localparam int unsigned ADV_PD = 1024;
  localparam int unsigned ADV_NPH = 64;
  localparam int unsigned ADV_NPD = 64;
  localparam int unsigned ADV1_PH = 32;
  localparam int unsigned ADV1_PD = 512;
  localparam int unsigned ADV1_NPH = 32;
  localparam int unsigned ADV1_NPD = 32;

  // ===========================================================================
  // Bus widths
  // ===========================================================================

  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = BEAT_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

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
  // TLP encodings
  // ===========================================================================

  typedef enum logic [2:0] {
    FMT_3DW      = 3'b000,
    FMT_4DW      = 3'b001,
    FMT_3DW_DATA = 3'b010,
    FMT_4DW_DATA = 3'b011,
    FMT_PREFIX   = 3'b100
  } tlp_fmt_e;

  typedef enum logic [4:0] {
    TYPE_MEM      = 5'b00000,
    TYPE_MEM_LK   = 5'b00001,
    TYPE_IO       = 5'b00010,
    TYPE_CFG0     = 5'b00100,
    TYPE_CFG1     = 5'b00101,
    TYPE_CPL      = 5'b01010,
    TYPE_CPL_LK   = 5'b01011,
    TYPE_FETCHADD = 5'b01100,
    TYPE_SWAP     = 5'b01101,
    TYPE_CAS      = 5'b01110,
    TYPE_MSG_RC   = 5'b10000,
    TYPE_MSG_ADDR = 5'b10001,
    TYPE_MSG_ID   = 5'b10010,
    TYPE_MSG_BC   = 5'b10011,
    TYPE_MSG_LOC  = 5'b10100,
    TYPE_MSG_GATH = 5'b10101,
    TYPE_MSG_RSV6 = 5'b10110,
    TYPE_MSG_RSV7 = 5'b10111
  } tlp_type_e;

  // Type[4:3] of a message and the routing subfield
  localparam logic [1:0] TYPE_MSG_PREFIX = 2'b10;

  // PME_TO_Ack is 0001_1011b in the Base Specification. Some packet libraries
  // list it as 0x1A, which a device never sends.
  typedef enum logic [7:0] {
    MSG_UNLOCK        = 8'h00,
    MSG_LTR           = 8'h10,
    MSG_PM_AS_NAK     = 8'h14,
    MSG_PM_PME        = 8'h18,
    MSG_PME_TO        = 8'h19,
    MSG_PME_TO_ACK    = 8'h1B,
    MSG_ASSERT_INTA   = 8'h20,
    MSG_ASSERT_INTB   = 8'h21,
    MSG_ASSERT_INTC   = 8'h22,
    MSG_ASSERT_INTD   = 8'h23,
    MSG_DEASSERT_INTA = 8'h24,
    MSG_DEASSERT_INTB = 8'h25,
    MSG_DEASSERT_INTC = 8'h26,
    MSG_DEASSERT_INTD = 8'h27,
    MSG_ERR_COR       = 8'h30,
    MSG_ERR_NONFATAL  = 8'h31,
    MSG_ERR_FATAL     = 8'h33,
    MSG_SET_SPL       = 8'h50,
    MSG_VENDOR_0      = 8'h7E,
    MSG_VENDOR_1      = 8'h7F
  } msg_code_e;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } cpl_status_e;

  // Attr bits in the order {IDO, RO, NS}
  localparam int unsigned ATTR_NS = 0;
  localparam int unsigned ATTR_RO = 1;
  localparam int unsigned ATTR_IDO = 2;

  // ===========================================================================
  // Header views in specification bit order
  // ===========================================================================

  // A DW on the datapath holds transmission byte 0 in bits [7:0]. The views
  // below are of frp_bswap(dw), so bit 31 is bit 7 of byte 0 as the header
  // diagrams number it.

  typedef struct packed {
    tlp_fmt_e   fmt;
    logic [4:0] kind;
    logic       tag9;
    logic [2:0] tc;
    logic       tag8;
    logic       attr_ido;
    logic       ln;
    logic       th;
    logic       td;
    logic       ep;
    logic [1:0] attr;
    logic [1:0] at;
    logic [9:0] length;
  } hdr_dw0_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
  } hdr_req_dw1_t;

  typedef struct packed {
    logic [15:0] completer_id;
    cpl_status_e status;
    logic        bcm;
    logic [11:0] byte_count;
  } hdr_cpl_dw1_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic        reserved;
    logic [6:0]  lower_addr;
  } hdr_cpl_dw2_t;

  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] dev;
    logic [2:0] func;
    logic [3:0] reserved;
    logic [3:0] ext_reg;
    logic [5:0] reg_num;
    logic [1:0] reserved_lo;
  } hdr_cfg_dw2_t;

  // Header of up to four DWs as it sits on the datapath, DW 0 in [31:0]
  typedef logic [HDR_DWS-1:0][DW_W-1:0] tlp_hdr_t;

  // ===========================================================================
  // DLLP encodings
  // ===========================================================================

  typedef enum logic [7:0] {
    DLLP_ACK          = 8'h00,
    DLLP_MR_INIT      = 8'h01,
    DLLP_DL_FEATURE   = 8'h02,
    DLLP_NAK          = 8'h10,
    DLLP_PM_ENTER_L1  = 8'h20,
    DLLP_PM_ENTER_L23 = 8'h21,
    DLLP_PM_AS_REQ_L1 = 8'h23,
    DLLP_PM_REQ_ACK   = 8'h24,
    DLLP_VENDOR       = 8'h30,
    DLLP_NOP          = 8'h31,
    DLLP_INITFC1_P    = 8'h40,
    DLLP_INITFC1_NP   = 8'h50,
    DLLP_INITFC1_CPL  = 8'h60,
    DLLP_INITFC2_P    = 8'hC0,
    DLLP_INITFC2_NP   = 8'hD0,
    DLLP_INITFC2_CPL  = 8'hE0,
    DLLP_UPDFC_P      = 8'h80,
    DLLP_UPDFC_NP     = 8'h90,
    DLLP_UPDFC_CPL    = 8'hA0
  } dllp_type_e;

  // Type byte of a flow control DLLP: {kind[7:6], fc_type[5:4], 1'b0, vc[2:0]}
  localparam logic [7:0] DLLP_FC_TYPE_MASK = 8'hF8;
  localparam logic [7:0] DLLP_FC_VC_MASK = 8'h07;

  // CRC16 of a DLLP: reflected 0xD008, seed 0xFFFF, sent inverted, low byte first
  localparam logic [15:0] DLLP_CRC_POLY = 16'hD008;
  localparam logic [15:0] DLLP_CRC_SEED = 16'hFFFF;
  // LCRC: reflected CRC-32 (0xEDB88320, seed 0xFFFFFFFF, inverted), low byte first
  localparam logic [31:0] LCRC_POLY = 32'hEDB88320;
  localparam logic [31:0] LCRC_SEED = 32'hFFFFFFFF;

  typedef enum logic [1:0] {
    FC_P   = 2'd0,
    FC_NP  = 2'd1,
    FC_CPL = 2'd2
  } fc_type_e;

  localparam int unsigned FC_TYPES = 3;

  typedef enum logic [1:0] {
    FC_KIND_UPDATE = 2'b10,
    FC_KIND_INIT1  = 2'b01,
    FC_KIND_INIT2  = 2'b11
  } fc_kind_e;

  // Spec-order view of DLLP byte 1..3 for flow control
  typedef struct packed {
    logic [7:0]           type_byte;
    logic [1:0]           hdr_scale;
    logic [FC_HDR_W-1:0]  hdr_fc;
    logic [1:0]           data_scale;
    logic [FC_DATA_W-1:0] data_fc;
  } dllp_fc_dw_t;

  // ===========================================================================
  // Data link state
  // ===========================================================================

  typedef enum logic [1:0] {
    DL_INACTIVE = 2'd0,
    DL_INIT1    = 2'd1,
    DL_INIT2    = 2'd2,
    DL_ACTIVE   = 2'd3
  } dl_state_e;

  // ===========================================================================
  // Internal interfaces
  // ===========================================================================

  // Receive TLP stream out of the data link. Markers are sorted by position,
  // valid ones packed from slot 0. sop marks the first header DW (the sequence
  // DW is stripped), eop the last DW before the LCRC, on the beat holding it.
  // Moving the markers off the sequence and LCRC DWs can put a fifth start or
  // end into one beat, so the stream has RX_SLOTS of each.
  typedef struct packed {
    logic                           valid;
    logic [BEAT_W-1:0]              data;
    logic [RX_SLOTS-1:0]            sop;
    logic [RX_SLOTS-1:0][POS_W-1:0] sop_pos;
    logic [RX_SLOTS-1:0]            eop;
    logic [RX_SLOTS-1:0][POS_W-1:0] eop_pos;
    logic [RX_SLOTS-1:0]            eop_ok;
    logic [RX_SLOTS-1:0][HDR_W-1:0] eop_hdr;
  } rx_tlp_beat_t;

  typedef enum logic [1:0] {
    RXQ_P    = 2'd0,
    RXQ_NP   = 2'd1,
    RXQ_CPL  = 2'd2,
    RXQ_NONE = 2'd3
  } rx_queue_e;

  // Receive TLP stream out of the checker, one cycle behind its input
  // sop_vc and eop_vc give the VC that the TC/VC map assigns; a TLP whose
  // TC is unmapped is dropped (eop_drop) and its VC is VC0.
  typedef struct packed {
    rx_tlp_beat_t             beat;
    logic [RX_SLOTS-1:0][1:0] sop_queue;
    logic [RX_SLOTS-1:0][1:0] eop_queue;
    logic [RX_SLOTS-1:0]      eop_drop;
    logic [RX_SLOTS-1:0]      eop_ur;
    vc_e  [RX_SLOTS-1:0]      sop_vc;
    vc_e  [RX_SLOTS-1:0]      eop_vc;
  } rx_chk_beat_t;

  // Posted and non-posted queue entry towards the inbound bridge
  typedef struct packed {
    tlp_hdr_t           hdr;
    logic               ur;
    logic [STAMP_W-1:0] stamp;
  } rx_req_t;

  // Completion header queue entry towards the tracker. The queue is shared by
  // both VCs. granule is in the ring of the VC the completion arrived on, and
  // stamp counts the posted TLPs of that VC.
  typedef struct packed {
    tlp_hdr_t              hdr;
    vc_e                   vc;
    logic [RING_PTR_W-2:0] granule;
    logic [STAMP_W-1:0]    stamp;
  } rx_cpl_t;

  // Tracker entry opened or closed, towards the early completion check
  localparam int unsigned CPL_DWS_W = LEN_W + 1;
  localparam int unsigned CPL_GRAN_W = 9;
  localparam int unsigned TAG_CLOSES = 2;
  localparam int unsigned CPL_STRAY_W = $clog2(RX_SLOTS + 1);

  typedef logic [CPL_STRAY_W-1:0] cpl_stray_t;

  typedef struct packed {
    logic                  valid;
    vc_e                   vc;
    logic [TAG_IDX_W-1:0]  index;
    logic [1:0]            gen;
    logic [CPL_DWS_W-1:0]  dws;
    logic [CPL_GRAN_W-1:0] granules;
  } tag_open_t;

  typedef struct packed {
    logic [TAG_CLOSES-1:0]                valid;
    logic [TAG_CLOSES-1:0][TAG_IDX_W-1:0] index;
  } tag_close_t;

  // Partner flow control DLLP, one per VC and type per beat (the last one
  // wins), indexed [vc][type]
  typedef struct packed {
    logic                 valid;
    logic [1:0]           kind;
    logic [FC_HDR_W-1:0]  hdr;
    logic [FC_DATA_W-1:0] data;
  } dl_fc_t;

  // Partner flow control DLLP of VC0 or VC1 in one end slot of a beat. DLLPs
  // of VC 2 to 7, and of VC1 while it is disabled, never appear here.
  typedef struct packed {
    logic                 valid;
    vc_e                  vc;
    logic [1:0]           kind;
    logic [1:0]           fc_type;
    logic [FC_HDR_W-1:0]  hdr;
    logic [FC_DATA_W-1:0] data;
  } dl_fc_slot_t;

  // Ack or Nak, received in one end slot of a beat or owed to the partner
  typedef struct packed {
    logic             valid;
    logic             nak;
    logic [SEQ_W-1:0] seq;
  } dl_acknak_t;

  // Credit values for InitFC and UpdateFC
  typedef struct packed {
    logic [FC_HDR_W-1:0]  hdr;
    logic [FC_DATA_W-1:0] data;
  } fc_credit_t;

  // Aligned transmit stream: every TLP starts at DW 0 of a beat
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              sop;
    logic              eop;
    logic [POS_W-1:0]  eop_pos;
  } tx_tlp_beat_t;

  // Outbound request or completion header into the transmit queues. A
  // non-posted request with data (I/O or configuration write) carries its one
  // DW in np_data; posted and completion data follow on a payload stream.
  // vc selects the VC's queue, and the sink's ready for that VC takes it.
  typedef struct packed {
    tlp_hdr_t             hdr;
    vc_e                  vc;
    logic [DW_W-1:0]      np_data;
    logic [TAG_IDX_W-1:0] index;
  } tx_req_t;

  // Payload stream between units, payload DW 0 in bits [31:0] of its first beat
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
  } payload_beat_t;

  // ===========================================================================
  // Errors
  // ===========================================================================

  typedef enum logic [4:0] {
    ERR_BAD_TLP      = 5'd0,
    ERR_BAD_DLLP     = 5'd1,
    ERR_REPLAY_TO    = 5'd2,
    ERR_REPLAY_ROLL  = 5'd3,
    ERR_DUP_TLP      = 5'd4,
    ERR_DLPE         = 5'd5,
    ERR_SURPRISE     = 5'd6,
    ERR_INIT_TO      = 5'd7,
    ERR_RX_OVERFLOW  = 5'd8,
    ERR_FCPE         = 5'd9,
    ERR_MALFORMED    = 5'd10,
    ERR_ECRC         = 5'd11,
    ERR_POISONED     = 5'd12,
    ERR_UR           = 5'd13,
    ERR_UNEXP_CPL    = 5'd14,
    ERR_CPL_TIMEOUT  = 5'd15,
    ERR_CPL_UR_CA    = 5'd16,
    ERR_AXI_M        = 5'd17,
    ERR_STARVE       = 5'd18,
    ERR_MSG_COR      = 5'd19,
    ERR_MSG_NONFATAL = 5'd20,
    ERR_MSG_FATAL    = 5'd21,
    ERR_NULLIFIED    = 5'd22,
    ERR_VC_UNMAPPED  = 5'd23,
    ERR_VC_DISABLE   = 5'd24
  } err_e;

  localparam int unsigned ERRS = 25;

  typedef logic [ERRS-1:0] err_vec_t;

  // Per-kind event counts of a unit that can raise one error kind several
  // times in a cycle (one TLP or DLLP end per receive slot)
  localparam int unsigned ERR_CNT_W = $clog2(RX_SLOTS + 1);

  typedef logic [ERRS-1:0][ERR_CNT_W-1:0] err_cnt_t;

  // First-error header log capture
  typedef struct packed {
    logic     valid;
    err_e     err;
    tlp_hdr_t hdr;
  } hdr_log_t;

  // ===========================================================================
  // Configuration from the register block
  // ===========================================================================

  // Max_Payload_Size codes, as in the Device Control register
  typedef enum logic [1:0] {
    MPS_128 = 2'd0,
    MPS_256 = 2'd1,
    MPS_512 = 2'd2
  } mps_e;

  // Largest payload of an outbound TLP of each kind, from the MPS setting
  // and the partner's initial data credits
  typedef struct packed {
    mps_e posted;
    mps_e cpl;
  } tx_mps_t;

  // VC control. tc_map[0][0] is always set and tc_map[1][0] always clear.
  // A weight is held as the number of TLPs per round minus one.
  typedef struct packed {
    logic                              vc1_en;
    tc_map_t [VCS-1:0]                 tc_map;
    logic    [VCS-1:0][VC_WEIGHT_W-1:0] weight;
    logic    [SHARE_W-1:0]             vc1_entries;
    logic    [SHARE_W-1:0]             vc1_beats;
  } vc_cfg_t;

  typedef struct packed {
    logic                   enable;
    logic                   read_en;
    logic                   write_en;
    logic [AXI_ADDR_W-1:12] base;
    logic [AXI_ADDR_W-1:12] limit;
  } fw_window_t;

  typedef struct packed {
    // identity and modes
    logic [15:0]                 root_id;
    logic                        tag10_en;
    logic                        ro_en;
    logic                        ido_en;
    logic                        cfg_ur_ones;
    logic                        auto_restart;
    logic [2:0]                  mrrs;
    mps_e                        mps;
    // data link timers, in cycles
    logic [15:0]                 ack_latency;
    logic [15:0]                 replay_timeout;
    logic [15:0]                 fc_resend;
    logic [23:0]                 init_timeout;
    logic [15:0]                 updfc_interval;
    // transaction timers, in 1024-cycle ticks
    logic [15:0]                 cpl_timeout;
    logic [15:0]                 quarantine;
    logic [23:0]                 starve_limit;
    // outbound windows on the AXI slave
    logic [AXI_ADDR_W-1:0]       mem_base;
    logic [AXI_ADDR_W-1:0]       mem_limit;
    logic [AXI_ADDR_W-1:0]       mem_offset;
    logic [AXI_ADDR_W-1:0]       io_base;
    logic [AXI_ADDR_W-1:0]       io_limit;
    logic [AXI_ADDR_W-1:0]       ecam_base;
    logic [7:0]                  ecam_buses;
    logic [7:0]                  secondary_bus;
    // inbound windows
    logic [AXI_ADDR_W-1:0]       msi_base;
    logic [AXI_ADDR_W-1:0]       msi_limit;
    fw_window_t [FW_WINDOWS-1:0] fw;
    // virtual channels
    vc_cfg_t                     vc;
  } frp_cfg_t;

  // Containment towards the units
  typedef struct packed {
    logic active;
    logic clear;
  } ctm_t;

  // TLPs a unit discards in one cycle, for DISCARD_COUNT
  localparam int unsigned DISCARD_W = $clog2(REPLAY_TLPS + 1) + 1;

  typedef logic [DISCARD_W-1:0] discard_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [DW_W-1:0] frp_bswap(input logic [DW_W-1:0] dw);
    return {dw[7:0], dw[15:8], dw[23:16], dw[31:24]};
  endfunction

  function automatic hdr_dw0_t frp_hdr_dw0(input tlp_hdr_t hdr);
    return hdr_dw0_t'(frp_bswap(hdr[0]));
  endfunction

  // TC/VC map: VC1 when VC1 is enabled and its map has the TC, else VC0 when
  // the VC0 map has it, else unmapped
  function automatic logic frp_tc_mapped(input vc_cfg_t vc, input tc_t tc);
    return (vc.vc1_en && vc.tc_map[VC1][tc]) || vc.tc_map[VC0][tc];
  endfunction

  function automatic vc_e frp_tc_vc(input vc_cfg_t vc, input tc_t tc);
    return (vc.vc1_en && vc.tc_map[VC1][tc]) ? VC1 : VC0;
  endfunction

  function automatic logic frp_fmt_has_data(input logic [2:0] fmt);
    return fmt[1];
  endfunction

  function automatic logic frp_fmt_4dw(input logic [2:0] fmt);
    return fmt[0];
  endfunction

  // Sequence DW as sent: byte 0 {4'b0, seq[11:8]}, byte 1 seq[7:0]
  function automatic logic [DW_W-1:0] frp_seq_dw(input logic [SEQ_W-1:0] seq);
    return {16'h0000, seq[7:0], 4'h0, seq[11:8]};
  endfunction

  function automatic logic [SEQ_W-1:0] frp_seq_of_dw(input logic [DW_W-1:0] dw);
    return {dw[3:0], dw[15:8]};
  endfunction

  // Events of one error kind among the ends of a beat
  function automatic logic [ERR_CNT_W-1:0] frp_err_count(input logic [RX_SLOTS-1:0] events);
    logic [ERR_CNT_W-1:0] count;
    count = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      count = count + ERR_CNT_W'(events[slot]);
    end
    return count;
  endfunction

endpackage
