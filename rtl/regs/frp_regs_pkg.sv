// =============================================================================
// frp_regs_pkg.sv : register map and address decode
// =============================================================================

package frp_regs_pkg;

  import frp_pkg::*;

  // ===========================================================================
  // Map
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] OFF_ID             = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFF_VERSION        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFF_CTRL           = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFF_ROOT_ID        = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFF_LINK_STATUS    = 12'h018;
  localparam logic [APB_ADDR_W-1:0] OFF_CTM_COUNT      = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] OFF_ACK_LATENCY    = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFF_REPLAY_TIMEOUT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFF_FC_RESEND      = 12'h028;
  localparam logic [APB_ADDR_W-1:0] OFF_INIT_TIMEOUT   = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] OFF_UPDFC_INTERVAL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] OFF_CPL_TIMEOUT    = 12'h034;
  localparam logic [APB_ADDR_W-1:0] OFF_QUARANTINE     = 12'h038;
  localparam logic [APB_ADDR_W-1:0] OFF_STARVE_LIMIT   = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] OFF_MEM_BASE       = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFF_MEM_LIMIT      = 12'h048;
  localparam logic [APB_ADDR_W-1:0] OFF_MEM_OFFSET     = 12'h050;
  localparam logic [APB_ADDR_W-1:0] OFF_IO_BASE        = 12'h058;
  localparam logic [APB_ADDR_W-1:0] OFF_IO_LIMIT       = 12'h060;
  localparam logic [APB_ADDR_W-1:0] OFF_ECAM_BASE      = 12'h068;
  localparam logic [APB_ADDR_W-1:0] OFF_ECAM_BUS       = 12'h070;
  localparam logic [APB_ADDR_W-1:0] OFF_MSI_BASE       = 12'h078;
  localparam logic [APB_ADDR_W-1:0] OFF_MSI_LIMIT      = 12'h080;
  localparam logic [APB_ADDR_W-1:0] OFF_DISCARD_COUNT  = 12'h088;
  localparam logic [APB_ADDR_W-1:0] OFF_VC_CTRL        = 12'h090;
  localparam logic [APB_ADDR_W-1:0] OFF_VC_ARB         = 12'h094;
  localparam logic [APB_ADDR_W-1:0] OFF_VC1_SHARE      = 12'h098;
  localparam logic [APB_ADDR_W-1:0] OFF_VC_STATUS      = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] OFF_VC_DISCARD     = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_STATUS     = 12'h100;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_MASK       = 12'h104;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_SEVERITY   = 12'h108;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_ROOT       = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] OFF_LOG_CTRL       = 12'h110;
  localparam logic [APB_ADDR_W-1:0] OFF_PME            = 12'h114;
  localparam logic [APB_ADDR_W-1:0] OFF_INTX           = 12'h118;
  localparam logic [APB_ADDR_W-1:0] OFF_LOG_DW         = 12'h120;
  localparam logic [APB_ADDR_W-1:0] OFF_ERR_COUNT      = 12'h180;
  localparam logic [APB_ADDR_W-1:0] OFF_FW             = 12'h200;

  localparam int unsigned FW_REGS = 5;
  localparam int unsigned FW_INDEX_W = $clog2(FW_WINDOWS);
  localparam int unsigned COUNT_INDEX_W = 5;

  // Flow control DLLPs discarded in one receive beat, one per end slot
  localparam int unsigned VC_DISCARD_W = $clog2(RX_SLOTS + 1);

  // ===========================================================================
  // Selects
  // ===========================================================================

  // Control, status and configuration registers
  typedef struct packed {
    logic                  id;
    logic                  version;
    logic                  ctrl;
    logic                  root_id;
    logic                  link_status;
    logic                  ctm_count;
    logic                  ack_latency;
    logic                  replay_timeout;
    logic                  fc_resend;
    logic                  init_timeout;
    logic                  updfc_interval;
    logic                  cpl_timeout;
    logic                  quarantine;
    logic                  starve_limit;
    logic                  mem_base;
    logic                  mem_limit;
    logic                  mem_offset;
    logic                  io_base;
    logic                  io_limit;
    logic                  ecam_base;
    logic                  ecam_bus;
    logic                  msi_base;
    logic                  msi_limit;
    logic                  discard_count;
    logic                  vc_ctrl;
    logic                  vc_arb;
    logic                  vc1_share;
    logic                  vc_status;
    logic                  vc_discard;
    logic                  fw;
    logic                  high;
    logic [FW_INDEX_W-1:0] fw_index;
    logic [           2:0] fw_reg;
  } regs_sel_t;

  // Error status, log and counters
  typedef struct packed {
    logic                     status;
    logic                     mask;
    logic                     severity;
    logic                     root;
    logic                     log_ctrl;
    logic                     pme;
    logic                     intx;
    logic                     log_dw;
    logic                     count;
    logic [              1:0] log_dw_index;
    logic [COUNT_INDEX_W-1:0] count_index;
  } err_sel_t;

  // ===========================================================================
  // Decode
  // ===========================================================================

  function automatic regs_sel_t regs_decode(input logic [APB_ADDR_W-1:0] addr);
    regs_sel_t sel;

    sel.id             = (addr == OFF_ID);
    sel.version        = (addr == OFF_VERSION);
    sel.ctrl           = (addr == OFF_CTRL);
    sel.root_id        = (addr == OFF_ROOT_ID);
    sel.link_status    = (addr == OFF_LINK_STATUS);
    sel.ctm_count      = (addr == OFF_CTM_COUNT);
    sel.ack_latency    = (addr == OFF_ACK_LATENCY);
    sel.replay_timeout = (addr == OFF_REPLAY_TIMEOUT);
    sel.fc_resend      = (addr == OFF_FC_RESEND);
    sel.init_timeout   = (addr == OFF_INIT_TIMEOUT);
    sel.updfc_interval = (addr == OFF_UPDFC_INTERVAL);
    sel.cpl_timeout    = (addr == OFF_CPL_TIMEOUT);
    sel.quarantine     = (addr == OFF_QUARANTINE);
    sel.starve_limit   = (addr == OFF_STARVE_LIMIT);
    sel.ecam_bus       = (addr == OFF_ECAM_BUS);
    sel.discard_count  = (addr == OFF_DISCARD_COUNT);
    sel.vc_ctrl        = (addr == OFF_VC_CTRL);
    sel.vc_arb         = (addr == OFF_VC_ARB);
    sel.vc1_share      = (addr == OFF_VC1_SHARE);
    sel.vc_status      = (addr == OFF_VC_STATUS);
    sel.vc_discard     = (addr == OFF_VC_DISCARD);

    // A 64-bit register pair shares its address above bit 2
    sel.mem_base       = (addr[APB_ADDR_W-1:3] == OFF_MEM_BASE[APB_ADDR_W-1:3]);
    sel.mem_limit      = (addr[APB_ADDR_W-1:3] == OFF_MEM_LIMIT[APB_ADDR_W-1:3]);
    sel.mem_offset     = (addr[APB_ADDR_W-1:3] == OFF_MEM_OFFSET[APB_ADDR_W-1:3]);
    sel.io_base        = (addr[APB_ADDR_W-1:3] == OFF_IO_BASE[APB_ADDR_W-1:3]);
    sel.io_limit       = (addr[APB_ADDR_W-1:3] == OFF_IO_LIMIT[APB_ADDR_W-1:3]);
    sel.ecam_base      = (addr[APB_ADDR_W-1:3] == OFF_ECAM_BASE[APB_ADDR_W-1:3]);
    sel.msi_base       = (addr[APB_ADDR_W-1:3] == OFF_MSI_BASE[APB_ADDR_W-1:3]);
    sel.msi_limit      = (addr[APB_ADDR_W-1:3] == OFF_MSI_LIMIT[APB_ADDR_W-1:3]);
    sel.high           = addr[2];

    // Firewall windows
    sel.fw_index       = addr[8:5];
    sel.fw_reg         = addr[4:2];
    sel.fw             = (addr[APB_ADDR_W-1:9] == OFF_FW[APB_ADDR_W-1:9])
                      && (32'(sel.fw_reg) < FW_REGS);

    return sel;
  endfunction

  function automatic err_sel_t err_decode(input logic [APB_ADDR_W-1:0] addr);
    err_sel_t sel;

    sel.status       = (addr == OFF_ERR_STATUS);
    sel.mask         = (addr == OFF_ERR_MASK);
    sel.severity     = (addr == OFF_ERR_SEVERITY);
    sel.root         = (addr == OFF_ERR_ROOT);
    sel.log_ctrl     = (addr == OFF_LOG_CTRL);
    sel.pme          = (addr == OFF_PME);
    sel.intx         = (addr == OFF_INTX);

    // Header log words and error counters
    sel.log_dw       = (addr[APB_ADDR_W-1:4] == OFF_LOG_DW[APB_ADDR_W-1:4]);
    sel.log_dw_index = addr[3:2];
    sel.count_index  = addr[6:2];
    sel.count        = (addr[APB_ADDR_W-1:7] == OFF_ERR_COUNT[APB_ADDR_W-1:7])
                    && (32'(sel.count_index) < ERRS);

    return sel;
  endfunction

endpackage
