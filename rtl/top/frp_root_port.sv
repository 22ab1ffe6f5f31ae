// =============================================================================
// frp_root_port.sv : PCI Express root port, top level
// =============================================================================

`include "frp_assert.svh"

module frp_root_port
  import frp_pkg::*;
#(
    parameter int unsigned PQ_HDRS        = frp_pkg::PQ_HDRS,
    parameter int unsigned PQ_BYTES       = frp_pkg::PQ_BYTES,
    parameter int unsigned NPQ_HDRS       = frp_pkg::NPQ_HDRS,
    parameter int unsigned CPLQ_HDRS      = frp_pkg::CPLQ_HDRS,
    parameter int unsigned CPL_RING_BYTES = frp_pkg::CPL_RING_BYTES,
    parameter int unsigned PQ1_HDRS        = frp_pkg::PQ1_HDRS,
    parameter int unsigned PQ1_BYTES       = frp_pkg::PQ1_BYTES,
    parameter int unsigned NPQ1_HDRS       = frp_pkg::NPQ1_HDRS,
    parameter int unsigned CPL_RING1_BYTES = frp_pkg::CPL_RING1_BYTES
) (
    input logic clk_i,
    input logic rst_ni,

    // =========================================================================
    // LPHY transmit
    // =========================================================================
    output logic                         lphy_tx_valid_o,
    input  logic                         lphy_tx_ready_i,
    output logic [BEAT_W-1:0]            lphy_tx_data_o,
    output logic [ SLOTS-1:0]            lphy_tx_sop_o,
    output logic [ SLOTS-1:0][POS_W-1:0] lphy_tx_sop_pos_o,
    output logic [ SLOTS-1:0]            lphy_tx_sop_dllp_o,
    output logic [ SLOTS-1:0]            lphy_tx_eop_o,
    output logic [ SLOTS-1:0][POS_W-1:0] lphy_tx_eop_pos_o,

    // =========================================================================
    // LPHY receive
    // =========================================================================
    input logic                         lphy_rx_valid_i,
    input logic [BEAT_W-1:0]            lphy_rx_data_i,
    input logic [ SLOTS-1:0]            lphy_rx_sop_i,
    input logic [ SLOTS-1:0][POS_W-1:0] lphy_rx_sop_pos_i,
    input logic [ SLOTS-1:0]            lphy_rx_sop_dllp_i,
    input logic [ SLOTS-1:0]            lphy_rx_eop_i,
    input logic [ SLOTS-1:0][POS_W-1:0] lphy_rx_eop_pos_i,
    input logic [ SLOTS-1:0]            lphy_rx_eop_err_i,

    // =========================================================================
    // LPHY status and control
    // =========================================================================
    input  logic lphy_link_up_i,
    input  logic lphy_recovery_i,
    output logic lphy_retrain_o,
    output logic lphy_link_disable_o,

    // =========================================================================
    // AXI4 master, inbound traffic
    // =========================================================================
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           2:0] m_axi_awuser,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           2:0] m_axi_aruser,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // =========================================================================
    // AXI4 slave, outbound traffic
    // =========================================================================
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic [           2:0] s_axi_awuser,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic [           2:0] s_axi_aruser,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // =========================================================================
    // APB4 registers
    // =========================================================================
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,

    // =========================================================================
    // Levels
    // =========================================================================
    output logic [3:0] intx_o,
    output logic       err_cor_o,
    output logic       err_nonfatal_o,
    output logic       err_fatal_o,
    output logic       contain_o,
    output logic       pme_o,
    output logic       dl_up_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  frp_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Shared state
  // ===========================================================================

  frp_cfg_t                       cfg;
  ctm_t                           ctm;
  dl_state_e                      dl_state;
  logic                           dl_up;
  logic                           dl_up_fall;
  logic                           link_idle;

  // ===========================================================================
  // Data link wires
  // ===========================================================================

  rx_tlp_beat_t                               rx_tlp;
  dl_fc_t        [     VCS-1:0][FC_TYPES-1:0] rx_fc;
  dl_fc_slot_t   [   SLOTS-1:0]               rx_fc_slots;
  dl_acknak_t                                 rx_acknak;
  dl_acknak_t    [   SLOTS-1:0]               rx_acknak_slots;
  logic                                       rx_tlp_seen;
  logic          [ERR_CNT_W-1:0]              vc_discard;
  dl_acknak_t                                 acknak_req;
  logic                                       acknak_sent;
  logic                                       initfc_req;
  logic                                       initfc_phase2;
  vc_e                                        initfc_vc;
  logic                                       initfc_sent;
  logic          [     VCS-1:0]               partner_fc_valid;
  fc_credit_t    [     VCS-1:0][FC_TYPES-1:0] partner_fc;
  tx_mps_t       [     VCS-1:0]               tx_mps;
  vc_state_e                                  vc1_state;
  vc_state_e                                  vc1_status;
  logic                                       vc1_tlp_seen;
  logic                                       vc1_idle;
  logic          [   SEQ_W-1:0]               ackd_seq;
  logic                                       retrain_req;
  logic                                       retrain_sw;

  logic                           tx_tlp_valid;
  logic                           tx_tlp_ready;
  tx_tlp_beat_t                   tx_tlp;
  vc_e                            tx_tlp_vc;

  logic                           store_valid;
  logic                           store_ready;
  tx_tlp_beat_t                   store_beat;
  logic                           replay_valid;
  logic                           replay_ready;
  tx_tlp_beat_t                   replay_beat;
  logic                           replay_active;

  logic          [VCS-1:0][FC_TYPES-1:0] updfc_req;
  fc_credit_t    [VCS-1:0][FC_TYPES-1:0] updfc_credit;
  logic          [VCS-1:0][FC_TYPES-1:0] updfc_sent;

  // Link control's VC1 credit load pulse is not read, because the transmit
  // queues take the VC_READY level as VC1's valid.
  /* verilator lint_off UNUSEDSIGNAL */
  logic vc1_load_unread;

  assign vc1_load_unread = partner_fc_valid[VC1];
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Transaction layer wires
  // ===========================================================================

  rx_chk_beat_t                                   rx_chk;

  logic          [     VCS-1:0]                   pq_valid;
  logic          [     VCS-1:0]                   pq_ready;
  rx_req_t       [     VCS-1:0]                   pq;
  logic          [     VCS-1:0]                   pqd_valid;
  logic          [     VCS-1:0]                   pqd_ready;
  payload_beat_t [     VCS-1:0]                   pqd;
  logic          [     VCS-1:0]                   npq_valid;
  logic          [     VCS-1:0]                   npq_ready;
  rx_req_t       [     VCS-1:0]                   npq;
  logic                                           cq_valid;
  logic                                           cq_ready;
  rx_cpl_t                                        cq;
  logic                                           ring_rd;
  vc_e                                            ring_rd_vc;
  logic          [RING_PTR_W-2:0]                 ring_rd_granule;
  logic          [    BEAT_W-1:0]                 ring_rd_data;
  logic          [     VCS-1:0][RING_PTR_W-1:0]   ring_release;
  tag_open_t                                      tag_open;
  tag_close_t                                     tag_close;
  logic          [     VCS-1:0][  CPL_GRAN_W:0]   cpl_resv_return;
  cpl_stray_t                                     cpl_stray;
  hdr_log_t                                       cpl_log;

  logic                                           ob_p_valid;
  logic          [     VCS-1:0]                   ob_p_ready;
  tx_req_t                                        ob_p;
  logic                                           ob_pd_valid;
  logic                                           ob_pd_ready;
  payload_beat_t                                  ob_pd;
  logic                                           ob_np_valid;
  logic          [     VCS-1:0]                   ob_np_ready;
  tx_req_t                                        ob_np;
  logic                                           ib_cpl_valid;
  logic          [     VCS-1:0]                   ib_cpl_ready;
  tx_req_t                                        ib_cpl;
  logic                                           ib_cd_valid;
  logic                                           ib_cd_ready;
  payload_beat_t                                  ib_cd;

  logic                                           np_cancel_valid;
  logic          [ TAG_IDX_W-1:0]                 np_cancel_index;
  logic                                           np_done_valid;
  logic          [ TAG_IDX_W-1:0]                 np_done_index;
  logic                                           np_done_discard;

  logic          [     VCS-1:0][   STAMP_W-1:0]   p_retired;
  logic                                           msg_valid;
  tlp_hdr_t                                       msg;
  logic                                           pme_status;
  logic                                           pme_clear;

  // Payload limits of each VC, posted for the tracker and completion for
  // the bridge
  mps_e          [     VCS-1:0]                   ob_mps;
  mps_e          [     VCS-1:0]                   ib_mps;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_mps
    assign ob_mps[vc] = tx_mps[vc].posted;
    assign ib_mps[vc] = tx_mps[vc].cpl;
  end

  // VC1 credit valid of the transmit queues. Link control loads VC0's
  // credits with a one-cycle pulse and holds VC1's stable in VC_READY, and
  // the queues take VC1's valid as that level.
  logic          [     VCS-1:0]                   txq_fc_valid;

  assign txq_fc_valid[VC0] = partner_fc_valid[VC0];
  assign txq_fc_valid[VC1] = vc1_state == VC_READY;

  // VC1 idle, nothing of VC1 anywhere in the block
  logic                                           vc1_idle_dl_tx;
  logic                                           vc1_idle_tx_queue;
  logic                                           vc1_idle_rx_buf;
  logic                                           vc1_idle_ob_tracker;
  logic                                           vc1_idle_ib_bridge;
  logic                                           vc1_rx;

  // A VC1 TLP in the receive data link or the checker is not yet held by the
  // receive buffers, so the data link reports it from its input register
  assign vc1_idle = vc1_idle_dl_tx && vc1_idle_tx_queue && vc1_idle_rx_buf
                 && vc1_idle_ob_tracker && vc1_idle_ib_bridge && !vc1_rx;

  // ===========================================================================
  // Errors and drain
  // ===========================================================================

  err_cnt_t                       err_link_ctrl;
  err_cnt_t                       err_dl_rx;
  err_cnt_t                       err_replay;
  err_cnt_t                       err_tx_queue;
  err_cnt_t                       err_tlp_check;
  err_cnt_t                       err_rx_buf;
  err_vec_t                       err_ob_tracker;
  err_vec_t                       err_ib_bridge;
  err_vec_t                       err_msg;

  hdr_log_t                       hdr_log_check;
  hdr_log_t                       hdr_log_tracker;
  hdr_log_t                       hdr_log_bridge;

  logic                           drained_tx_queue;
  logic                           drained_rx_buf;
  logic                           drained_ob_tracker;
  logic                           drained_ib_bridge;
  logic                           drained_replay;
  logic                           drained_all;

  assign drained_all = drained_tx_queue && drained_rx_buf && drained_ob_tracker
                     && drained_ib_bridge && drained_replay;

  discard_t                       discard_tx_queue;
  discard_t                       discard_replay;
  discard_t                       discard_ob_tracker;
  discard_t                       discard_rx_buf;
  discard_t                       discard_ib_bridge;
  logic                           tx_handed;
  logic                           tx_stored;

  // TLP ends passed to the transmit data link and stored in the replay buffer
  assign tx_handed = tx_tlp_valid && tx_tlp_ready && tx_tlp.eop;
  assign tx_stored = store_valid && store_ready && store_beat.eop;

  assign dl_up_o = dl_up;

  // ===========================================================================
  // Link control
  // ===========================================================================

  frp_link_ctrl u_link_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .ctm_i              (ctm),
      .lphy_link_up_i     (lphy_link_up_i),
      .lphy_retrain_o     (lphy_retrain_o),
      .lphy_link_disable_o(lphy_link_disable_o),
      .rx_fc_i            (rx_fc),
      .rx_fc_slots_i      (rx_fc_slots),
      .rx_tlp_seen_i      (rx_tlp_seen),
      .vc1_tlp_seen_i     (vc1_tlp_seen),
      .vc1_idle_i         (vc1_idle),
      .retrain_req_i      (retrain_req || retrain_sw),
      .initfc_req_o       (initfc_req),
      .initfc_phase2_o    (initfc_phase2),
      .initfc_vc_o        (initfc_vc),
      .initfc_sent_i      (initfc_sent),
      .partner_fc_valid_o (partner_fc_valid),
      .partner_fc_o       (partner_fc),
      .tx_mps_o           (tx_mps),
      .dl_state_o         (dl_state),
      .vc1_state_o        (vc1_state),
      .vc1_status_o       (vc1_status),
      .dl_up_o            (dl_up),
      .dl_up_fall_o       (dl_up_fall),
      .link_idle_o        (link_idle),
      .err_o              (err_link_ctrl)
  );

  // ===========================================================================
  // Receive data link
  // ===========================================================================

  frp_dl_rx u_dl_rx (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .ctm_i             (ctm),
      .dl_state_i        (dl_state),
      .lphy_rx_valid_i   (lphy_rx_valid_i),
      .lphy_rx_data_i    (lphy_rx_data_i),
      .lphy_rx_sop_i     (lphy_rx_sop_i),
      .lphy_rx_sop_pos_i (lphy_rx_sop_pos_i),
      .lphy_rx_sop_dllp_i(lphy_rx_sop_dllp_i),
      .lphy_rx_eop_i     (lphy_rx_eop_i),
      .lphy_rx_eop_pos_i (lphy_rx_eop_pos_i),
      .lphy_rx_eop_err_i (lphy_rx_eop_err_i),
      .rx_tlp_o          (rx_tlp),
      .rx_fc_o           (rx_fc),
      .rx_fc_slots_o     (rx_fc_slots),
      .rx_acknak_o       (rx_acknak),
      .rx_acknak_slots_o (rx_acknak_slots),
      .rx_tlp_seen_o     (rx_tlp_seen),
      .acknak_req_o      (acknak_req),
      .acknak_sent_i     (acknak_sent),
      .vc_discard_o      (vc_discard),
      .vc1_rx_o          (vc1_rx),
      .err_o             (err_dl_rx)
  );

  // ===========================================================================
  // Transmit data link
  // ===========================================================================

  // Advertised credits follow the receive buffer sizes
  frp_dl_tx #(
      .ADV_PH (PQ_HDRS),
      .ADV_PD (PQ_BYTES / GRANULE_BYTES),
      .ADV_NPH(NPQ_HDRS),
      .ADV_NPD(NPQ_HDRS),
      .ADV1_PH (PQ1_HDRS),
      .ADV1_PD (PQ1_BYTES / GRANULE_BYTES),
      .ADV1_NPH(NPQ1_HDRS),
      .ADV1_NPD(NPQ1_HDRS)
  ) u_dl_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .ctm_i             (ctm),
      .dl_state_i        (dl_state),
      .dl_up_fall_i      (dl_up_fall),
      .tx_tlp_valid_i    (tx_tlp_valid),
      .tx_tlp_ready_o    (tx_tlp_ready),
      .tx_tlp_i          (tx_tlp),
      .tx_tlp_vc_i       (tx_tlp_vc),
      .store_valid_o     (store_valid),
      .store_ready_i     (store_ready),
      .store_beat_o      (store_beat),
      .replay_valid_i    (replay_valid),
      .replay_ready_o    (replay_ready),
      .replay_beat_i     (replay_beat),
      .replay_active_i   (replay_active),
      .ackd_seq_i        (ackd_seq),
      .acknak_req_i      (acknak_req),
      .acknak_sent_o     (acknak_sent),
      .initfc_req_i      (initfc_req),
      .initfc_phase2_i   (initfc_phase2),
      .initfc_vc_i       (initfc_vc),
      .initfc_sent_o     (initfc_sent),
      .updfc_req_i       (updfc_req),
      .updfc_credit_i    (updfc_credit),
      .updfc_sent_o      (updfc_sent),
      .vc1_idle_o        (vc1_idle_dl_tx),
      .lphy_tx_valid_o   (lphy_tx_valid_o),
      .lphy_tx_ready_i   (lphy_tx_ready_i),
      .lphy_tx_data_o    (lphy_tx_data_o),
      .lphy_tx_sop_o     (lphy_tx_sop_o),
      .lphy_tx_sop_pos_o (lphy_tx_sop_pos_o),
      .lphy_tx_sop_dllp_o(lphy_tx_sop_dllp_o),
      .lphy_tx_eop_o     (lphy_tx_eop_o),
      .lphy_tx_eop_pos_o (lphy_tx_eop_pos_o)
  );

  // ===========================================================================
  // Replay
  // ===========================================================================

  frp_replay u_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ctm_i          (ctm),
      .dl_state_i     (dl_state),
      .lphy_recovery_i(lphy_recovery_i),
      .rx_acknak_i    (rx_acknak),
      .rx_acknak_slots_i(rx_acknak_slots),
      .store_valid_i  (store_valid),
      .store_ready_o  (store_ready),
      .store_beat_i   (store_beat),
      .replay_valid_o (replay_valid),
      .replay_ready_i (replay_ready),
      .replay_beat_o  (replay_beat),
      .replay_active_o(replay_active),
      .ackd_seq_o     (ackd_seq),
      .retrain_req_o  (retrain_req),
      .drained_o      (drained_replay),
      .discard_o      (discard_replay),
      .err_o          (err_replay)
  );

  // ===========================================================================
  // Transmit credits and ordering
  // ===========================================================================

  frp_tx_queue u_tx_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .ctm_i             (ctm),
      .dl_up_i           (dl_up),
      .vc1_state_i       (vc1_state),
      .ob_p_valid_i      (ob_p_valid),
      .ob_p_ready_o      (ob_p_ready),
      .ob_p_i            (ob_p),
      .ob_pd_valid_i     (ob_pd_valid),
      .ob_pd_ready_o     (ob_pd_ready),
      .ob_pd_i           (ob_pd),
      .ob_np_valid_i     (ob_np_valid),
      .ob_np_ready_o     (ob_np_ready),
      .ob_np_i           (ob_np),
      .ib_cpl_valid_i    (ib_cpl_valid),
      .ib_cpl_ready_o    (ib_cpl_ready),
      .ib_cpl_i          (ib_cpl),
      .ib_cd_valid_i     (ib_cd_valid),
      .ib_cd_ready_o     (ib_cd_ready),
      .ib_cd_i           (ib_cd),
      .partner_fc_valid_i(txq_fc_valid),
      .partner_fc_i      (partner_fc),
      .rx_fc_i           (rx_fc_slots),
      .np_cancel_valid_i (np_cancel_valid),
      .np_cancel_index_i (np_cancel_index),
      .np_done_valid_o   (np_done_valid),
      .np_done_index_o   (np_done_index),
      .np_done_discard_o (np_done_discard),
      .tx_tlp_valid_o    (tx_tlp_valid),
      .tx_tlp_ready_i    (tx_tlp_ready),
      .tx_tlp_o          (tx_tlp),
      .tx_tlp_vc_o       (tx_tlp_vc),
      .vc1_idle_o        (vc1_idle_tx_queue),
      .drained_o         (drained_tx_queue),
      .discard_o         (discard_tx_queue),
      .err_o             (err_tx_queue)
  );

  // ===========================================================================
  // TLP checker
  // ===========================================================================

  frp_tlp_check u_tlp_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .ctm_i         (ctm),
      .rx_tlp_i      (rx_tlp),
      .rx_chk_o      (rx_chk),
      .hdr_log_o     (hdr_log_check),
      .vc1_tlp_seen_o(vc1_tlp_seen),
      .err_o         (err_tlp_check)
  );

  // ===========================================================================
  // Receive buffers
  // ===========================================================================

  frp_rx_buf #(
      .PQ_HDRS        (PQ_HDRS),
      .PQ_BYTES       (PQ_BYTES),
      .NPQ_HDRS       (NPQ_HDRS),
      .CPLQ_HDRS      (CPLQ_HDRS),
      .CPL_RING_BYTES (CPL_RING_BYTES),
      .PQ1_HDRS       (PQ1_HDRS),
      .PQ1_BYTES      (PQ1_BYTES),
      .NPQ1_HDRS      (NPQ1_HDRS),
      .CPL_RING1_BYTES(CPL_RING1_BYTES)
  ) u_rx_buf (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .ctm_i            (ctm),
      .dl_up_i          (dl_up),
      .vc1_state_i      (vc1_state),
      .rx_tlp_i         (rx_tlp),
      .rx_chk_i         (rx_chk),
      .pq_valid_o       (pq_valid),
      .pq_ready_i       (pq_ready),
      .pq_o             (pq),
      .pqd_valid_o      (pqd_valid),
      .pqd_ready_i      (pqd_ready),
      .pqd_o            (pqd),
      .npq_valid_o      (npq_valid),
      .npq_ready_i      (npq_ready),
      .npq_o            (npq),
      .cq_valid_o       (cq_valid),
      .cq_ready_i       (cq_ready),
      .cq_o             (cq),
      .ring_rd_i        (ring_rd),
      .ring_rd_vc_i     (ring_rd_vc),
      .ring_rd_granule_i(ring_rd_granule),
      .ring_rd_data_o   (ring_rd_data),
      .ring_release_i   (ring_release),
      .tag_open_i       (tag_open),
      .tag_close_i      (tag_close),
      .resv_return_o    (cpl_resv_return),
      .cpl_stray_o      (cpl_stray),
      .cpl_log_o        (cpl_log),
      .updfc_req_o      (updfc_req),
      .updfc_credit_o   (updfc_credit),
      .updfc_sent_i     (updfc_sent),
      .vc1_idle_o       (vc1_idle_rx_buf),
      .drained_o        (drained_rx_buf),
      .discard_o        (discard_rx_buf),
      .err_o            (err_rx_buf)
  );

  // ===========================================================================
  // Outbound tracker
  // ===========================================================================

  frp_ob_tracker #(
      .CPL_RING_BYTES (CPL_RING_BYTES),
      .CPL_RING1_BYTES(CPL_RING1_BYTES)
  ) u_ob_tracker (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .ctm_i            (ctm),
      .dl_up_i          (dl_up),
      .tx_mps_i         (ob_mps),
      .vc1_state_i      (vc1_state),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awuser     (s_axi_awuser),
      .s_axi_awlock     (s_axi_awlock),
      .s_axi_awcache    (s_axi_awcache),
      .s_axi_awprot     (s_axi_awprot),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_aruser     (s_axi_aruser),
      .s_axi_arlock     (s_axi_arlock),
      .s_axi_arcache    (s_axi_arcache),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .ob_p_valid_o     (ob_p_valid),
      .ob_p_ready_i     (ob_p_ready),
      .ob_p_o           (ob_p),
      .ob_pd_valid_o    (ob_pd_valid),
      .ob_pd_ready_i    (ob_pd_ready),
      .ob_pd_o          (ob_pd),
      .ob_np_valid_o    (ob_np_valid),
      .ob_np_ready_i    (ob_np_ready),
      .ob_np_o          (ob_np),
      .np_cancel_valid_o(np_cancel_valid),
      .np_cancel_index_o(np_cancel_index),
      .np_done_valid_i  (np_done_valid),
      .np_done_index_i  (np_done_index),
      .np_done_discard_i(np_done_discard),
      .cq_valid_i       (cq_valid),
      .cq_ready_o       (cq_ready),
      .cq_i             (cq),
      .ring_rd_o        (ring_rd),
      .ring_rd_vc_o     (ring_rd_vc),
      .ring_rd_granule_o(ring_rd_granule),
      .ring_rd_data_i   (ring_rd_data),
      .ring_release_o   (ring_release),
      .p_retired_i      (p_retired),
      .tag_open_o       (tag_open),
      .tag_close_o      (tag_close),
      .resv_return_i    (cpl_resv_return),
      .cpl_stray_i      (cpl_stray),
      .cpl_log_i        (cpl_log),
      .hdr_log_o        (hdr_log_tracker),
      .drained_o        (drained_ob_tracker),
      .vc1_idle_o       (vc1_idle_ob_tracker),
      .discard_o        (discard_ob_tracker),
      .err_o            (err_ob_tracker)
  );

  // ===========================================================================
  // Inbound bridge
  // ===========================================================================

  // The bridge sees DL_Up fall one cycle early, because an AW or AR it issues
  // is registered and must not appear on the AXI master after the fall.
  logic bridge_dl_up;

  assign bridge_dl_up = dl_up && !dl_up_fall;

  frp_ib_bridge u_ib_bridge (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .ctm_i         (ctm),
      .dl_up_i       (bridge_dl_up),
      .tx_mps_i      (ib_mps),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awuser  (m_axi_awuser),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_aruser  (m_axi_aruser),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .pq_valid_i    (pq_valid),
      .pq_ready_o    (pq_ready),
      .pq_i          (pq),
      .pqd_valid_i   (pqd_valid),
      .pqd_ready_o   (pqd_ready),
      .pqd_i         (pqd),
      .npq_valid_i   (npq_valid),
      .npq_ready_o   (npq_ready),
      .npq_i         (npq),
      .ib_cpl_valid_o(ib_cpl_valid),
      .ib_cpl_ready_i(ib_cpl_ready),
      .ib_cpl_o      (ib_cpl),
      .ib_cd_valid_o (ib_cd_valid),
      .ib_cd_ready_i (ib_cd_ready),
      .ib_cd_o       (ib_cd),
      .msg_valid_o   (msg_valid),
      .msg_o         (msg),
      .p_retired_o   (p_retired),
      .hdr_log_o     (hdr_log_bridge),
      .drained_o     (drained_ib_bridge),
      .vc1_idle_o    (vc1_idle_ib_bridge),
      .discard_o     (discard_ib_bridge),
      .err_o         (err_ib_bridge)
  );

  // ===========================================================================
  // Messages
  // ===========================================================================

  frp_msg u_msg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .ctm_i      (ctm),
      .dl_up_i    (dl_up),
      .msg_valid_i(msg_valid),
      .msg_i      (msg),
      .pme_clear_i(pme_clear),
      .intx_o     (intx_o),
      .pme_o      (pme_status),
      .err_o      (err_msg)
  );

  assign pme_o = pme_status;

  // ===========================================================================
  // Registers and containment
  // ===========================================================================

  frp_regs #(
      .ERR_VECS(3),
      .ERR_CNTS(6)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .cfg_o            (cfg),
      .ctm_o            (ctm),
      .dl_state_i       (dl_state),
      .dl_up_i          (dl_up),
      .link_idle_i      (link_idle),
      .drained_i        (drained_all),
      .err_vec_i        ({err_ob_tracker, err_ib_bridge, err_msg}),
      .err_cnt_i        ({err_link_ctrl, err_dl_rx, err_replay, err_tx_queue, err_tlp_check,
                          err_rx_buf}),
      .hdr_log_check_i  (hdr_log_check),
      .hdr_log_tracker_i(hdr_log_tracker),
      .hdr_log_bridge_i (hdr_log_bridge),
      .intx_i           (intx_o),
      .pme_i            (pme_status),
      .pme_clear_o      (pme_clear),
      .vc1_state_i      (vc1_status),
      .vc1_idle_i       (vc1_idle),
      .vc_discard_i     (vc_discard),
      .discard_queue_i  (discard_tx_queue),
      .discard_replay_i (discard_replay),
      .discard_tracker_i(discard_ob_tracker),
      .discard_rx_buf_i (discard_rx_buf),
      .discard_bridge_i (discard_ib_bridge),
      .tx_handed_i      (tx_handed),
      .tx_stored_i      (tx_stored),
      .err_cor_o        (err_cor_o),
      .err_nonfatal_o   (err_nonfatal_o),
      .err_fatal_o      (err_fatal_o),
      .contain_o        (contain_o),
      .retrain_o        (retrain_sw)
  );

  // ===========================================================================
  // Top-level checks
  // ===========================================================================

  `FRP_ASSERT(a_dl_up_only_active, dl_up |-> (dl_state == DL_ACTIVE), clk_i, rst_n)
  `FRP_ASSERT(a_tx_hold, (lphy_tx_valid_o && !lphy_tx_ready_i) |=> lphy_tx_valid_o, clk_i,
              rst_n && !dl_up_fall && !ctm.clear)

`ifdef FRP_ASSERT_ON
  // A VC1 TLP from the checker's output to the receive buffers' commit
  logic       vc1_chk_end;
  logic [1:0] vc1_chk_end_q;

  always_comb begin
    vc1_chk_end = 1'b0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      vc1_chk_end = vc1_chk_end
                 || (rx_chk.beat.valid && rx_chk.beat.eop[slot] && (rx_chk.eop_vc[slot] == VC1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      vc1_chk_end_q <= '0;
    end else begin
      vc1_chk_end_q <= {vc1_chk_end_q[0], vc1_chk_end};
    end
  end

  `FRP_ASSERT(a_vc1_rx_reported, (vc1_chk_end || (vc1_chk_end_q != '0)) |-> vc1_rx, clk_i, rst_n)
`endif

endmodule
