// =============================================================================
// frp_regs.sv : APB register block and containment
// =============================================================================

`include "frp_assert.svh"

module frp_regs
  import frp_pkg::*;
  import frp_regs_pkg::*;
#(
    parameter int unsigned ERR_VECS = 7,
    parameter int unsigned ERR_CNTS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not checked
    input  logic [             2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,

    // configuration and containment
    output frp_cfg_t cfg_o,
    output ctm_t     ctm_o,

    // status
    input  dl_state_e                dl_state_i,
    input  logic                     dl_up_i,
    input  logic                     link_idle_i,
    input  logic                     drained_i,
    input  err_vec_t  [ERR_VECS-1:0] err_vec_i,
    input  err_cnt_t  [ERR_CNTS-1:0] err_cnt_i,
    input  hdr_log_t                 hdr_log_check_i,
    input  hdr_log_t                 hdr_log_tracker_i,
    input  hdr_log_t                 hdr_log_bridge_i,
    input  logic      [         3:0] intx_i,
    input  logic                     pme_i,
    output logic                     pme_clear_o,

    // virtual channels
    input vc_state_e                   vc1_state_i,
    input logic                        vc1_idle_i,
    input logic     [VC_DISCARD_W-1:0] vc_discard_i,

    // discards
    input discard_t discard_queue_i,
    input discard_t discard_replay_i,
    input discard_t discard_tracker_i,
    input discard_t discard_rx_buf_i,
    input discard_t discard_bridge_i,
    input logic     tx_handed_i,
    input logic     tx_stored_i,

    // levels
    output logic err_cor_o,
    output logic err_nonfatal_o,
    output logic err_fatal_o,
    output logic contain_o,
    output logic retrain_o
);

  // ===========================================================================
  // Map
  // ===========================================================================

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h0046_5250;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0001;

  localparam int unsigned CTRL_RELEASE = 16;
  localparam int unsigned CTRL_RETRAIN = 17;
  localparam int unsigned PAGE_W = 12;

  // ===========================================================================
  // APB access
  // ===========================================================================

  // Read data and the error flag are taken in the setup phase and returned in
  // the access phase, so the read mux is not on the prdata output path.
  logic                  setup;
  logic                  access;
  logic                  wr;
  logic [APB_DATA_W-1:0] wmask;
  logic [APB_DATA_W-1:0] rdata;
  logic                  hit;
  logic                  hit_local;
  logic                  hit_err;
  logic [APB_DATA_W-1:0] rdata_local;
  logic [APB_DATA_W-1:0] rdata_err;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  pslverr_q;
  logic [APB_ADDR_W-1:0] waddr_q;

  // pready waits for the cycle after reset releases. A transfer whose setup
  // phase fell in reset takes its read data in that waiting access cycle.
  logic                  live_q;
  logic                  done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;
  assign done   = access && live_q;
  assign hit    = (apb_paddr[1:0] == 2'b00) && (hit_local || hit_err);
  assign wr     = done && apb_pwrite && !pslverr_q;
  assign rdata  = hit_err ? rdata_err : rdata_local;

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{apb_pstrb[b]}};
  end

  // The write decode also works from the setup phase's address and hit,
  // because the address port carries a third of the period before it
  // A refused map write is known in the setup phase as well, because APB
  // holds the write data from then on
  logic map_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      waddr_q   <= '0;
    end else if (apb_psel && !done) begin
      prdata_q  <= (hit && !apb_pwrite) ? rdata : '0;
      pslverr_q <= !hit || map_refused;
      waddr_q   <= apb_paddr;
    end
  end

  assign apb_pready  = live_q;
  assign apb_prdata  = prdata_q;
  assign apb_pslverr = done && pslverr_q;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old,
                                                  input logic [APB_DATA_W-1:0] data,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  frp_cfg_t                  cfg_q;
  logic                      fatal_msg_contain_q;
  logic                      release_q;
  logic                      retrain_q;
  logic     [APB_DATA_W-1:0] ctrl_value;

  function automatic frp_cfg_t cfg_reset();
    frp_cfg_t cfg;
    cfg                = '0;
    cfg.root_id        = 16'h0000;
    cfg.tag10_en       = 1'b1;
    cfg.ro_en          = 1'b1;
    cfg.ido_en         = 1'b1;
    cfg.cfg_ur_ones    = 1'b1;
    cfg.auto_restart   = 1'b1;
    cfg.mrrs           = 3'd2;
    cfg.mps            = MPS_512;
    cfg.ack_latency    = 16'd128;
    cfg.replay_timeout = 16'd1024;
    cfg.fc_resend      = 16'd256;
    cfg.init_timeout   = 24'd65536;
    cfg.updfc_interval = 16'd4096;
    cfg.cpl_timeout    = 16'd1024;
    cfg.quarantine     = 16'd4;
    cfg.starve_limit   = 24'd0;
    cfg.mem_base       = 64'h0000_0000_0000_0000;
    cfg.mem_limit      = 64'h0000_00FF_FFFF_FFFF;
    cfg.mem_offset     = 64'h0000_0000_0000_0000;
    cfg.io_base        = 64'h0000_0200_0000_0000;
    cfg.io_limit       = 64'h0000_0200_0000_FFFF;
    cfg.ecam_base      = 64'h0000_0100_0000_0000;
    cfg.ecam_buses     = 8'd16;
    cfg.secondary_bus  = 8'd1;
    cfg.msi_base       = 64'h0000_0000_FEE0_0000;
    cfg.msi_limit      = 64'h0000_0000_FEEF_FFFF;
    for (int n = 0; n < FW_WINDOWS; n++) begin
      cfg.fw[n].enable   = (n == 0);
      cfg.fw[n].read_en  = (n == 0);
      cfg.fw[n].write_en = (n == 0);
      cfg.fw[n].base     = '0;
      cfg.fw[n].limit    = (n == 0) ? '1 : '0;
    end
    cfg.vc.vc1_en      = 1'b0;
    cfg.vc.tc_map[VC0] = 8'h01;
    cfg.vc.tc_map[VC1] = 8'h00;
    cfg.vc.weight      = '0;
    cfg.vc.vc1_entries = SHARE_W'(VC1_SHARE_ENTRIES);
    cfg.vc.vc1_beats   = SHARE_W'(VC1_SHARE_BEATS);
    return cfg;
  endfunction

  assign ctrl_value = {
    17'b0,
    1'b0,
    cfg_q.mps,
    1'b0,
    cfg_q.mrrs,
    2'b0,
    fatal_msg_contain_q,
    cfg_q.auto_restart,
    cfg_q.cfg_ur_ones,
    cfg_q.ido_en,
    cfg_q.ro_en,
    cfg_q.tag10_en
  };

  // Write a 64-bit field from its LO or HI register
  function automatic logic [63:0] wr64(input logic [63:0] old, input logic high,
                                       input logic [APB_DATA_W-1:0] data,
                                       input logic [APB_DATA_W-1:0] mask);
    logic [63:0] value;
    value = old;
    if (high) begin
      value[63:32] = merge(old[63:32], data, mask);
    end else begin
      value[31:0] = merge(old[31:0], data, mask);
    end
    return value;
  endfunction

  // Read decode on the bus address, write decode on the held setup address.
  // The write side has no use for the read-only registers.
  regs_sel_t sel;
  /* verilator lint_off UNUSEDSIGNAL */
  regs_sel_t wr_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sel    = regs_decode(apb_paddr);
  assign wr_sel = regs_decode(waddr_q);

  // Merged write values
  /* verilator lint_off UNUSEDSIGNAL */  // page offsets and reserved bits are dropped
  logic [APB_DATA_W-1:0] fw_base_lo_next;
  logic [APB_DATA_W-1:0] fw_limit_lo_next;
  logic [APB_DATA_W-1:0] ctrl_next;
  logic [APB_DATA_W-1:0] ecam_bus_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fw_base_lo_next = merge(
      {cfg_q.fw[wr_sel.fw_index].base[31:PAGE_W], 12'h000}, apb_pwdata, wmask
  );
  assign fw_limit_lo_next = merge(
      {cfg_q.fw[wr_sel.fw_index].limit[31:PAGE_W], 12'h000}, apb_pwdata, wmask
  );
  assign ctrl_next = merge(ctrl_value, apb_pwdata, wmask);

  // ===========================================================================
  // VC control
  // ===========================================================================

  // VC_CTRL holds TC0 fixed in the VC0 map and out of the VC1 map
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits and the fixed TC0 bits
  logic    [APB_DATA_W-1:0] vc_ctrl_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [APB_DATA_W-1:0] vc_ctrl_value;
  tc_map_t [   VCS-1:0]     map_next;

  assign vc_ctrl_value = {8'b0, cfg_q.vc.tc_map[VC1], cfg_q.vc.tc_map[VC0], 7'b0, cfg_q.vc.vc1_en};
  assign vc_ctrl_next  = merge(vc_ctrl_value, apb_pwdata, wmask);

  assign map_next[VC0] = {vc_ctrl_next[15:9], 1'b1};
  assign map_next[VC1] = {vc_ctrl_next[23:17], 1'b0};

  // The maps are fixed while VC1 is enabled. A write that would change one
  // then gets pslverr and changes nothing, the enable included.
  assign map_refused = apb_pwrite && sel.vc_ctrl && cfg_q.vc.vc1_en
                    && (map_next != cfg_q.vc.tc_map);

  assign ecam_bus_next = merge({16'b0, cfg_q.secondary_bus, cfg_q.ecam_buses}, apb_pwdata, wmask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q               <= cfg_reset();
      fatal_msg_contain_q <= 1'b0;
    end else if (wr) begin
      unique case (1'b1)
        wr_sel.ctrl: begin
          cfg_q.tag10_en      <= ctrl_next[0];
          cfg_q.ro_en         <= ctrl_next[1];
          cfg_q.ido_en        <= ctrl_next[2];
          cfg_q.cfg_ur_ones   <= ctrl_next[3];
          cfg_q.auto_restart  <= ctrl_next[4];
          fatal_msg_contain_q <= ctrl_next[5];
          cfg_q.mrrs          <= ctrl_next[10:8];
          // Reserved MPS codes leave the field as it was
          if (ctrl_next[14:12] <= 3'(MPS_512)) begin
            cfg_q.mps <= mps_e'(ctrl_next[13:12]);
          end
        end
        wr_sel.root_id: begin
          cfg_q.root_id <= 16'(merge(32'(cfg_q.root_id), apb_pwdata, wmask));
        end
        wr_sel.ack_latency: begin
          cfg_q.ack_latency <= 16'(merge(32'(cfg_q.ack_latency), apb_pwdata, wmask));
        end
        wr_sel.replay_timeout: begin
          cfg_q.replay_timeout <= 16'(merge(32'(cfg_q.replay_timeout), apb_pwdata, wmask));
        end
        wr_sel.fc_resend: begin
          cfg_q.fc_resend <= 16'(merge(32'(cfg_q.fc_resend), apb_pwdata, wmask));
        end
        wr_sel.init_timeout: begin
          cfg_q.init_timeout <= 24'(merge(32'(cfg_q.init_timeout), apb_pwdata, wmask));
        end
        wr_sel.updfc_interval: begin
          cfg_q.updfc_interval <= 16'(merge(32'(cfg_q.updfc_interval), apb_pwdata, wmask));
        end
        wr_sel.cpl_timeout: begin
          cfg_q.cpl_timeout <= 16'(merge(32'(cfg_q.cpl_timeout), apb_pwdata, wmask));
        end
        wr_sel.quarantine: begin
          cfg_q.quarantine <= 16'(merge(32'(cfg_q.quarantine), apb_pwdata, wmask));
        end
        wr_sel.starve_limit: begin
          cfg_q.starve_limit <= 24'(merge(32'(cfg_q.starve_limit), apb_pwdata, wmask));
        end
        wr_sel.mem_base: begin
          cfg_q.mem_base <= wr64(cfg_q.mem_base, wr_sel.high, apb_pwdata, wmask);
        end
        wr_sel.mem_limit: begin
          cfg_q.mem_limit <= wr64(cfg_q.mem_limit, wr_sel.high, apb_pwdata, wmask);
        end
        wr_sel.mem_offset: begin
          // Whole 4 KiB pages only, so bits [11:0] read as zero
          cfg_q.mem_offset <= wr64(cfg_q.mem_offset, wr_sel.high, apb_pwdata, wmask) & ~64'hFFF;
        end
        wr_sel.io_base: begin
          cfg_q.io_base <= wr64(cfg_q.io_base, wr_sel.high, apb_pwdata, wmask);
        end
        wr_sel.io_limit: begin
          cfg_q.io_limit <= wr64(cfg_q.io_limit, wr_sel.high, apb_pwdata, wmask);
        end
        wr_sel.ecam_base: begin
          cfg_q.ecam_base <= wr64(cfg_q.ecam_base, wr_sel.high, apb_pwdata, wmask);
        end
        wr_sel.ecam_bus: begin
          cfg_q.ecam_buses    <= ecam_bus_next[7:0];
          cfg_q.secondary_bus <= ecam_bus_next[15:8];
        end
        wr_sel.msi_base: begin
          cfg_q.msi_base <= wr64(cfg_q.msi_base, wr_sel.high, apb_pwdata, wmask);
        end
        wr_sel.msi_limit: begin
          cfg_q.msi_limit <= wr64(cfg_q.msi_limit, wr_sel.high, apb_pwdata, wmask);
        end
        wr_sel.vc_ctrl: begin
          cfg_q.vc.vc1_en <= vc_ctrl_next[0];
          cfg_q.vc.tc_map <= map_next;
        end
        wr_sel.vc_arb: begin
          cfg_q.vc.weight[VC0] <= VC_WEIGHT_W'(merge(32'(cfg_q.vc.weight[VC0]), apb_pwdata, wmask));
          cfg_q.vc.weight[VC1] <= VC_WEIGHT_W'(merge({10'b0, cfg_q.vc.weight[VC1], 16'b0}, apb_pwdata,
                                                     wmask) >> 16);
        end
        wr_sel.vc1_share: begin
          cfg_q.vc.vc1_entries <= SHARE_W'(merge(32'(cfg_q.vc.vc1_entries), apb_pwdata, wmask));
          cfg_q.vc.vc1_beats   <= SHARE_W'(merge({7'b0, cfg_q.vc.vc1_beats, 16'b0}, apb_pwdata,
                                                 wmask) >> 16);
        end
        wr_sel.fw: begin
          unique case (wr_sel.fw_reg)
            3'd0: begin
              cfg_q.fw[wr_sel.fw_index].base[31:PAGE_W] <= fw_base_lo_next[31:PAGE_W];
            end
            3'd1: begin
              cfg_q.fw[wr_sel.fw_index].base[63:32] <=
                  merge(cfg_q.fw[wr_sel.fw_index].base[63:32], apb_pwdata, wmask);
            end
            3'd2: begin
              cfg_q.fw[wr_sel.fw_index].limit[31:PAGE_W] <= fw_limit_lo_next[31:PAGE_W];
            end
            3'd3: begin
              cfg_q.fw[wr_sel.fw_index].limit[63:32] <=
                  merge(cfg_q.fw[wr_sel.fw_index].limit[63:32], apb_pwdata, wmask);
            end
            default: begin
              if (apb_pstrb[0]) begin
                cfg_q.fw[wr_sel.fw_index].enable   <= apb_pwdata[0];
                cfg_q.fw[wr_sel.fw_index].read_en  <= apb_pwdata[1];
                cfg_q.fw[wr_sel.fw_index].write_en <= apb_pwdata[2];
              end
            end
          endcase
        end
        default: begin
        end
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // Command pulses
  logic [1:0] ctm_count_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
      retrain_q <= 1'b0;
    end else begin
      release_q <= wr && wr_sel.ctrl && apb_pwdata[CTRL_RELEASE]
                && apb_pstrb[CTRL_RELEASE/8];
      retrain_q <= wr && wr_sel.ctrl && apb_pwdata[CTRL_RETRAIN]
                && apb_pstrb[CTRL_RETRAIN/8];
    end
  end

  assign retrain_o = retrain_q;

  // Each counter field is cleared by the strobes of its own two bytes
  assign ctm_count_clear[0] = wr && wr_sel.ctm_count && (apb_pstrb[1:0] != '0);
  assign ctm_count_clear[1] = wr && wr_sel.ctm_count && (apb_pstrb[3:2] != '0);

  // ===========================================================================
  // Errors and containment
  // ===========================================================================

  logic        trigger;
  logic        ctm_wait;
  logic [15:0] ctm_entered;
  logic [15:0] ctm_retriggered;

  frp_regs_err #(
      .VECS(ERR_VECS),
      .CNTS(ERR_CNTS)
  ) u_err (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .wr_i               (wr),
      .addr_i             (apb_paddr),
      .waddr_i            (waddr_q),
      .wdata_i            (apb_pwdata),
      .wmask_i            (wmask),
      .hit_o              (hit_err),
      .rdata_o            (rdata_err),
      .err_vec_i          (err_vec_i),
      .err_cnt_i          (err_cnt_i),
      .hdr_log_check_i    (hdr_log_check_i),
      .hdr_log_tracker_i  (hdr_log_tracker_i),
      .hdr_log_bridge_i   (hdr_log_bridge_i),
      .intx_i             (intx_i),
      .pme_i              (pme_i),
      .fatal_msg_contain_i(fatal_msg_contain_q),
      .pme_clear_o        (pme_clear_o),
      .trigger_o          (trigger),
      .err_cor_o          (err_cor_o),
      .err_nonfatal_o     (err_nonfatal_o),
      .err_fatal_o        (err_fatal_o)
  );

  frp_regs_ctm u_ctm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .trigger_i     (trigger),
      .auto_restart_i(cfg_q.auto_restart),
      .release_i     (release_q),
      .drained_i     (drained_i),
      .link_idle_i   (link_idle_i),
      .count_clear_i (ctm_count_clear),
      .ctm_o         (ctm_o),
      .wait_o        (ctm_wait),
      .entered_o     (ctm_entered),
      .retriggered_o (ctm_retriggered)
  );

  assign contain_o = ctm_o.active;

  // ===========================================================================
  // Discard counters
  // ===========================================================================

  // TLPs handed to the transmit data link and not yet in the replay buffer.
  // The containment clear drops those that are held there.
  localparam int unsigned INFLIGHT_W = 3;
  localparam int unsigned DISC_SUM_W = DISCARD_W + 2;
  localparam logic [15:0] DISC_MAX = 16'hFFFF;

  logic [INFLIGHT_W-1:0] inflight_q;
  logic [DISC_SUM_W-1:0] out_add;
  logic [DISC_SUM_W-1:0] in_add;
  logic [          16:0] out_kept;
  logic [          16:0] in_kept;
  logic [          16:0] out_sum;
  logic [          16:0] in_sum;
  logic [          15:0] out_count_q;
  logic [          15:0] in_count_q;
  logic                  discard_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (ctm_o.clear) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(tx_handed_i) - INFLIGHT_W'(tx_stored_i);
    end
  end

  assign out_add = DISC_SUM_W'(discard_queue_i) + DISC_SUM_W'(discard_replay_i)
                 + DISC_SUM_W'(discard_tracker_i)
                 + (ctm_o.clear ? DISC_SUM_W'(inflight_q) : '0);
  assign in_add = DISC_SUM_W'(discard_rx_buf_i) + DISC_SUM_W'(discard_bridge_i);

  // A read takes the counts in its setup phase and restarts them from the
  // discards of that cycle. The sums are formed both ways and the read picks
  // one last, because the read decode comes from the APB address port.
  assign discard_read = apb_psel && !done && !apb_pwrite && sel.discard_count;
  assign out_kept = 17'(out_count_q) + 17'(out_add);
  assign in_kept = 17'(in_count_q) + 17'(in_add);
  assign out_sum = discard_read ? 17'(out_add) : out_kept;
  assign in_sum = discard_read ? 17'(in_add) : in_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      in_count_q  <= '0;
    end else begin
      out_count_q <= out_sum[16] ? DISC_MAX : out_sum[15:0];
      in_count_q  <= in_sum[16] ? DISC_MAX : in_sum[15:0];
    end
  end

  // Flow control DLLPs discarded for a VC that is not in use. A write clears
  // the count, and the discards of that cycle count from zero.
  logic [15:0] vc_discard_q;
  logic [16:0] vc_discard_sum;
  logic        vc_discard_clear;

  assign vc_discard_clear = wr && wr_sel.vc_discard && (apb_pstrb[1:0] != '0);
  assign vc_discard_sum   = (vc_discard_clear ? 17'd0 : 17'(vc_discard_q)) + 17'(vc_discard_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc_discard_q <= '0;
    end else begin
      vc_discard_q <= vc_discard_sum[16] ? DISC_MAX : vc_discard_sum[15:0];
    end
  end

  // VC1 state as the status register gives it
  logic [APB_DATA_W-1:0] vc_status_value;

  assign vc_status_value = {
    27'b0,
    vc1_idle_i,
    vc1_state_i,
    cfg_q.vc.vc1_en && (vc1_state_i != VC_READY),
    vc1_state_i == VC_READY
  };

  // ===========================================================================
  // Read mux
  // ===========================================================================

  function automatic logic [63:0] read64(input logic [63:0] value, input logic high);
    return high ? {32'b0, value[63:32]} : {32'b0, value[31:0]};
  endfunction

  always_comb begin
    hit_local   = 1'b1;
    rdata_local = '0;
    unique case (1'b1)
      sel.id:                            rdata_local = ID_VALUE;
      sel.version:                       rdata_local = VERSION_VALUE;
      sel.ctrl:                          rdata_local = ctrl_value;
      sel.root_id:                       rdata_local = 32'(cfg_q.root_id);
      sel.link_status: begin
        rdata_local = {26'b0, ctm_wait, ctm_o.active, link_idle_i, dl_up_i, dl_state_i};
      end
      sel.ctm_count:                     rdata_local = {ctm_retriggered, ctm_entered};
      sel.ack_latency:                   rdata_local = 32'(cfg_q.ack_latency);
      sel.replay_timeout:                rdata_local = 32'(cfg_q.replay_timeout);
      sel.fc_resend:                     rdata_local = 32'(cfg_q.fc_resend);
      sel.init_timeout:                  rdata_local = 32'(cfg_q.init_timeout);
      sel.updfc_interval:                rdata_local = 32'(cfg_q.updfc_interval);
      sel.cpl_timeout:                   rdata_local = 32'(cfg_q.cpl_timeout);
      sel.quarantine:                    rdata_local = 32'(cfg_q.quarantine);
      sel.starve_limit:                  rdata_local = 32'(cfg_q.starve_limit);
      sel.mem_base:                      rdata_local = 32'(read64(cfg_q.mem_base, sel.high));
      sel.mem_limit:                     rdata_local = 32'(read64(cfg_q.mem_limit, sel.high));
      sel.mem_offset:                    rdata_local = 32'(read64(cfg_q.mem_offset, sel.high));
      sel.io_base:                       rdata_local = 32'(read64(cfg_q.io_base, sel.high));
      sel.io_limit:                      rdata_local = 32'(read64(cfg_q.io_limit, sel.high));
      sel.ecam_base:                     rdata_local = 32'(read64(cfg_q.ecam_base, sel.high));
      sel.ecam_bus: begin
        rdata_local = {16'b0, cfg_q.secondary_bus, cfg_q.ecam_buses};
      end
      sel.msi_base:                      rdata_local = 32'(read64(cfg_q.msi_base, sel.high));
      sel.msi_limit:                     rdata_local = 32'(read64(cfg_q.msi_limit, sel.high));
      sel.discard_count:                 rdata_local = {in_count_q, out_count_q};
      sel.vc_ctrl:                       rdata_local = vc_ctrl_value;
      sel.vc_arb: begin
        rdata_local = {10'b0, cfg_q.vc.weight[VC1], 10'b0, cfg_q.vc.weight[VC0]};
      end
      sel.vc1_share: begin
        rdata_local = {7'b0, cfg_q.vc.vc1_beats, 7'b0, cfg_q.vc.vc1_entries};
      end
      sel.vc_status:                     rdata_local = vc_status_value;
      sel.vc_discard:                    rdata_local = 32'(vc_discard_q);
      sel.fw: begin
        unique case (sel.fw_reg)
          3'd0: rdata_local = {cfg_q.fw[sel.fw_index].base[31:PAGE_W], 12'h000};
          3'd1: rdata_local = cfg_q.fw[sel.fw_index].base[63:32];
          3'd2: rdata_local = {cfg_q.fw[sel.fw_index].limit[31:PAGE_W], 12'hFFF};
          3'd3: rdata_local = cfg_q.fw[sel.fw_index].limit[63:32];
          default: begin
            rdata_local = {
              29'b0,
              cfg_q.fw[sel.fw_index].write_en,
              cfg_q.fw[sel.fw_index].read_en,
              cfg_q.fw[sel.fw_index].enable
            };
          end
        endcase
      end
      default:                           hit_local = 1'b0;
    endcase
  end

  // ===========================================================================
  // Checks
  // ===========================================================================


  `FRP_ASSERT(a_regs_setup_then_access, setup |=> access)
  `FRP_ASSERT(a_regs_waddr_held, done |-> (waddr_q == apb_paddr))
  `FRP_ASSERT(a_regs_hit_held, done |-> (pslverr_q == (!hit || map_refused)))
  `FRP_ASSERT(a_regs_contain_level, contain_o == ctm_o.active)
  `FRP_ASSERT_KNOWN(a_regs_prdata_known, apb_prdata)
  `FRP_ASSERT_KNOWN(a_regs_cfg_known, cfg_o)
  `FRP_ASSERT(a_regs_mps_legal, cfg_q.mps != mps_e'(2'd3))
  `FRP_ASSERT(a_regs_mps_reserved_kept,
              wr && wr_sel.ctrl && (ctrl_next[14:12] > 3'd2) |=> $stable(cfg_q.mps))
  `FRP_ASSERT(a_regs_inflight_range, inflight_q <= INFLIGHT_W'(4))
  `FRP_ASSERT(a_regs_map_fixed, cfg_q.vc.vc1_en |=> $stable(cfg_q.vc.tc_map))
  `FRP_ASSERT(a_regs_map_tc0, cfg_q.vc.tc_map[VC0][0] && !cfg_q.vc.tc_map[VC1][0])
  `FRP_ASSERT(a_regs_map_refused, (done && apb_pwrite && pslverr_q) |=> $stable(cfg_q.vc))
  `FRP_ASSERT(a_regs_vc_status_off, !cfg_q.vc.vc1_en |-> (vc_status_value[3:0] == '0))
  `FRP_ASSERT(a_regs_vc_status_active, cfg_q.vc.vc1_en && (dl_state_i == DL_ACTIVE) && !link_idle_i
                                       && !ctm_o.active && !ctm_o.clear |-> (vc1_state_i != VC_OFF))
`ifdef FRP_ASSERT_ON
  // VC_DISABLE reports of every unit
  logic [7:0] vc_disable_reports;
  logic       vc1_cleared;

  always_comb begin
    vc_disable_reports = '0;
    for (int unsigned unit = 0; unit < ERR_VECS; unit++) begin
      vc_disable_reports = vc_disable_reports + 8'(err_vec_i[unit][ERR_VC_DISABLE]);
    end
    for (int unsigned unit = 0; unit < ERR_CNTS; unit++) begin
      vc_disable_reports = vc_disable_reports + 8'(err_cnt_i[unit][ERR_VC_DISABLE]);
    end
  end

  assign vc1_cleared = wr && wr_sel.vc_ctrl && cfg_q.vc.vc1_en && !vc_ctrl_next[0];

  `FRP_ASSERT(a_regs_vc_disable_after_clear,
              (vc_disable_reports != '0) |-> $past(vc1_cleared) || $past(vc1_cleared, 2))
`endif
  `FRP_ASSERT(a_regs_stored_after_handed, tx_stored_i |-> (inflight_q != '0) || tx_handed_i)

endmodule
