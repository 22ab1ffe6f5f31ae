// =============================================================================
// frp_tx_queue.sv : transmit queues, credit gates and ordering
// =============================================================================

`include "frp_assert.svh"

module frp_tx_queue
  import frp_pkg::*;
  import frp_tx_queue_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // root ID, RO, IDO, weights and the starvation limit only
    input  frp_cfg_t                                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctm_t                                        ctm_i,
    input  logic                                        dl_up_i,
    input  vc_state_e                                   vc1_state_i,
    input  logic                                        ob_p_valid_i,
    output logic          [     VCS-1:0]                ob_p_ready_o,
    input  tx_req_t                                     ob_p_i,
    input  logic                                        ob_pd_valid_i,
    output logic                                        ob_pd_ready_o,
    input  payload_beat_t                               ob_pd_i,
    input  logic                                        ob_np_valid_i,
    output logic          [     VCS-1:0]                ob_np_ready_o,
    input  tx_req_t                                     ob_np_i,
    input  logic                                        ib_cpl_valid_i,
    output logic          [     VCS-1:0]                ib_cpl_ready_o,
    input  tx_req_t                                     ib_cpl_i,
    input  logic                                        ib_cd_valid_i,
    output logic                                        ib_cd_ready_o,
    input  payload_beat_t                               ib_cd_i,
    input  logic          [     VCS-1:0]                partner_fc_valid_i,
    input  fc_credit_t    [     VCS-1:0][FC_TYPES-1:0]  partner_fc_i,
    input  dl_fc_slot_t   [   SLOTS-1:0]                rx_fc_i,
    input  logic                                        np_cancel_valid_i,
    input  logic          [TAG_IDX_W-1:0]               np_cancel_index_i,
    output logic                                        np_done_valid_o,
    output logic          [TAG_IDX_W-1:0]               np_done_index_o,
    output logic                                        np_done_discard_o,
    output logic                                        tx_tlp_valid_o,
    input  logic                                        tx_tlp_ready_i,
    output tx_tlp_beat_t                                tx_tlp_o,
    output vc_e                                         tx_tlp_vc_o,
    output logic                                        vc1_idle_o,
    output logic                                        drained_o,
    output discard_t                                    discard_o,
    output err_cnt_t                                    err_o
);

  localparam int unsigned PAYLOADS_W = $clog2(P_ROWS + PREFETCH + 1);
  localparam int unsigned PENDING_W = $clog2(P_HDRS + PREFETCH + 1);
  localparam int unsigned ENTRY_W = $bits(txq_entry_t);
  localparam int unsigned ROW_W = $bits(payload_beat_t);
  localparam int unsigned NP_CNT_W = $clog2(NP_HDRS + 1);
  localparam int unsigned CPL_CNT_W = $clog2(CPL_HDRS + 1);

  logic flush;
  logic clear;
  logic run;

  // Queued TLPs are discarded while DL_Up is low as well as in containment,
  // so a posted TLP whose payload was cut off at a DL_Up fall never goes out
  assign flush = ctm_i.active || !dl_up_i;
  assign clear = ctm_i.clear;
  assign run   = dl_up_i && !flush;

  // ===========================================================================
  // VC1 state
  // ===========================================================================

  // VC0 takes its initial values as a pulse on entry to DL_Active. VC1's are
  // valid as a level from the end of its FC_INIT2, so its gates load on the
  // rise and forget their credits on the fall (teardown or disable).
  logic           dl_up_q;
  logic           link_down;
  logic           fc1_valid_q;
  logic [VCS-1:0] vc_open;
  logic [VCS-1:0] fc_load;
  logic [VCS-1:0] fc_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_up_q     <= 1'b0;
      fc1_valid_q <= 1'b0;
    end else begin
      dl_up_q     <= dl_up_i;
      fc1_valid_q <= partner_fc_valid_i[VC1];
    end
  end

  // Partner credits are forgotten when DL_Up falls; the next DL_Active
  // brings new initial values.
  assign link_down     = dl_up_q && !dl_up_i;

  assign vc_open[VC0]  = 1'b1;
  assign vc_open[VC1]  = (vc1_state_i == VC_READY) && partner_fc_valid_i[VC1];
  assign fc_load[VC0]  = partner_fc_valid_i[VC0];
  assign fc_load[VC1]  = partner_fc_valid_i[VC1] && !fc1_valid_q;
  assign fc_drop[VC0]  = clear || link_down;
  assign fc_drop[VC1]  = clear || link_down || (fc1_valid_q && !partner_fc_valid_i[VC1]);

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic       [VCS-1:0][STAMP_W-1:0] p_queued;
  txq_entry_t                        p_entry;
  txq_entry_t                        np_entry;
  txq_entry_t                        cpl_entry;

  assign p_entry   = frp_txq_entry(FC_P, ob_p_i, '0, cfg_i.root_id);
  assign np_entry  = frp_txq_entry(FC_NP, ob_np_i, p_queued[ob_np_i.vc], cfg_i.root_id);
  assign cpl_entry = frp_txq_entry(FC_CPL, ib_cpl_i, p_queued[ib_cpl_i.vc], cfg_i.root_id);

  logic [VCS-1:0] p_push_ready;
  logic [VCS-1:0] np_push_ready;
  logic [VCS-1:0] cpl_push_ready;
  logic           p_push;
  logic           np_push;
  logic           cpl_push;

  // A request is taken when the queue of its own VC has room. No transfer is
  // taken in the cycle of the containment clear.
  assign ob_p_ready_o   = p_push_ready & {VCS{!clear}};
  assign ob_np_ready_o  = np_push_ready & {VCS{!clear}};
  assign ib_cpl_ready_o = cpl_push_ready & {VCS{!clear}};
  assign p_push         = ob_p_valid_i && ob_p_ready_o[ob_p_i.vc];
  assign np_push        = ob_np_valid_i && ob_np_ready_o[ob_np_i.vc];
  assign cpl_push       = ib_cpl_valid_i && ib_cpl_ready_o[ib_cpl_i.vc];

  // ===========================================================================
  // Payload stores
  // ===========================================================================

  logic                         pd_push_ready;
  logic                         cd_push_ready;
  vc_e                          pd_vc;
  vc_e                          cd_vc;
  logic                         pd_stored_last;
  logic                         cd_stored_last;
  logic                         vc1_off;
  logic [VCS-1:0]               pd_valid;
  logic [VCS-1:0]               cd_valid;
  payload_beat_t [VCS-1:0]      pd_row;
  payload_beat_t [VCS-1:0]      cd_row;
  logic [VCS-1:0]               pd_pop;
  logic [VCS-1:0]               cd_pop;
  logic [VCS-1:0]               fmt_pd_pop;
  logic [VCS-1:0]               fmt_cd_pop;
  logic [VCS-1:0]               pd_empty;
  logic [VCS-1:0]               cd_empty;
  logic                         pd_blocked;
  logic                         cd_blocked;

  assign ob_pd_ready_o = pd_push_ready && !clear;
  assign ib_cd_ready_o = cd_push_ready && !clear;

  // Containment empties the payload stores wholesale, because the headers
  // they belong to are dropped as well.
  assign pd_pop        = fmt_pd_pop | ({VCS{flush}} & pd_valid);
  assign cd_pop        = fmt_cd_pop | ({VCS{flush}} & cd_valid);

  // While VC1 is off no VC1 header can exist, so a payload that arrives ahead
  // of its header is known to be VC0
  assign vc1_off       = (vc1_state_i == VC_OFF);

  frp_tx_queue_store #(
      .WIDTH   (ROW_W),
      .DEPTH   (P_ROWS),
      .REGION0 (P_ROWS_VC0),
      .PREFETCH(PREFETCH),
      .LIST_W  (HDR_LIST_W)
  ) u_p_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .flush_i     (flush),
      .hdr_push_i  (p_push && p_entry.row_data),
      .hdr_vc_i    (ob_p_i.vc),
      .guess_vc0_i (vc1_off),
      .push_valid_i(ob_pd_valid_i && !clear),
      .push_ready_o(pd_push_ready),
      .push_data_i (ob_pd_i),
      .push_last_i (ob_pd_i.last),
      .store_vc_o  (pd_vc),
      .store_last_o(pd_stored_last),
      .pop_valid_o (pd_valid),
      .pop_ready_i (pd_pop),
      .pop_data_o  (pd_row),
      .empty_o     (pd_empty),
      .blocked_o   (pd_blocked)
  );

  frp_tx_queue_store #(
      .WIDTH   (ROW_W),
      .DEPTH   (CPL_ROWS),
      .REGION0 (CPL_ROWS_VC0),
      .PREFETCH(PREFETCH),
      .LIST_W  (HDR_LIST_W)
  ) u_cpl_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .flush_i     (flush),
      .hdr_push_i  (cpl_push && cpl_entry.row_data),
      .hdr_vc_i    (ib_cpl_i.vc),
      .guess_vc0_i (vc1_off),
      .push_valid_i(ib_cd_valid_i && !clear),
      .push_ready_o(cd_push_ready),
      .push_data_i (ib_cd_i),
      .push_last_i (ib_cd_i.last),
      .store_vc_o  (cd_vc),
      .store_last_o(cd_stored_last),
      .pop_valid_o (cd_valid),
      .pop_ready_i (cd_pop),
      .pop_data_o  (cd_row),
      .empty_o     (cd_empty),
      .blocked_o   (cd_blocked)
  );

  // ===========================================================================
  // Cancel bits
  // ===========================================================================

  // One bit per tracker index, looked at only when the request is the head
  // of its VC's queue, so a cancel costs no search of the queue.
  logic [     TAGS-1:0] np_queued_q;
  logic [     TAGS-1:0] np_cancel_q;
  logic                 done_valid;
  logic [TAG_IDX_W-1:0] done_index;
  logic                 done_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_queued_q <= '0;
      np_cancel_q <= '0;
    end else if (clear) begin
      np_queued_q <= '0;
      np_cancel_q <= '0;
    end else begin
      if (done_valid) begin
        np_queued_q[done_index] <= 1'b0;
        np_cancel_q[done_index] <= 1'b0;
      end
      if (np_push) begin
        np_queued_q[ob_np_i.index] <= 1'b1;
        np_cancel_q[ob_np_i.index] <= 1'b0;
      end
      // A cancel for a request already passed on is ignored; its np_done
      // reports discard 0.
      if (np_cancel_valid_i && np_queued_q[np_cancel_index_i]
          && !(done_valid && (done_index == np_cancel_index_i))) begin
        np_cancel_q[np_cancel_index_i] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Queues, credits and ordering of each VC
  // ===========================================================================

  logic        [VCS-1:0]                p_head_valid;
  logic        [VCS-1:0]                np_head_valid;
  logic        [VCS-1:0]                cpl_head_valid;
  txq_entry_t  [VCS-1:0]                p_head_vc;
  txq_entry_t  [VCS-1:0]                np_head_vc;
  txq_entry_t  [VCS-1:0]                cpl_head_vc;
  logic        [VCS-1:0]                p_pop;
  logic        [VCS-1:0]                np_pop;
  logic        [VCS-1:0]                cpl_pop;
  logic        [VCS-1:0]                p_empty;
  logic        [VCS-1:0]                np_empty;
  logic        [VCS-1:0]                cpl_empty;
  logic        [VCS-1:0]                np_cancelled;
  logic        [VCS-1:0]                np_discard;
  logic        [VCS-1:0][FC_TYPES-1:0]  eligible;
  logic        [VCS-1:0]                arriving;
  logic        [VCS-1:0][FC_TYPES-1:0]  choice;
  logic        [VCS-1:0][FC_TYPES-1:0]  grant;
  logic        [VCS-1:0][FC_TYPES-1:0]  credit_ok;
  logic        [VCS-1:0][FC_TYPES-1:0]  credit_blocked;
  logic        [VCS-1:0][FC_TYPES-1:0][SLOTS-1:0] fcpe;
  logic        [VCS-1:0]                np_stamp_ok;
  logic        [VCS-1:0]                cpl_stamp_ok;
  logic        [VCS-1:0]                np_ido_pass;
  logic        [VCS-1:0]                cpl_ido_pass;
  logic        [VCS-1:0]                cpl_ro_pass;
  logic        [VCS-1:0]                starve;
  logic                                 tick;
  logic                                 fmt_free;
  logic                                 fmt_done_valid;

  for (genvar v = 0; v < VCS; v++) begin : g_vc

    // -------------------------------------------------------------------------
    // Header queues
    // -------------------------------------------------------------------------

    frp_tx_queue_fifo #(
        .WIDTH   (ENTRY_W),
        .DEPTH   (P_HDRS),
        .PREFETCH(PREFETCH),
        .HEAD_REG(1'b1)
    ) u_p_hdr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .push_valid_i(ob_p_valid_i && (ob_p_i.vc == vc_e'(v)) && !clear),
        .push_ready_o(p_push_ready[v]),
        .push_data_i (p_entry),
        .pop_valid_o (p_head_valid[v]),
        .pop_ready_i (p_pop[v]),
        .pop_data_o  (p_head_vc[v]),
        .empty_o     (p_empty[v])
    );

    frp_tx_queue_fifo #(
        .WIDTH   (ENTRY_W),
        .DEPTH   (NP_HDRS),
        .PREFETCH(PREFETCH),
        .HEAD_REG(1'b1)
    ) u_np_hdr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .push_valid_i(ob_np_valid_i && (ob_np_i.vc == vc_e'(v)) && !clear),
        .push_ready_o(np_push_ready[v]),
        .push_data_i (np_entry),
        .pop_valid_o (np_head_valid[v]),
        .pop_ready_i (np_pop[v]),
        .pop_data_o  (np_head_vc[v]),
        .empty_o     (np_empty[v])
    );

    frp_tx_queue_fifo #(
        .WIDTH   (ENTRY_W),
        .DEPTH   (CPL_HDRS),
        .PREFETCH(PREFETCH),
        .HEAD_REG(1'b1)
    ) u_cpl_hdr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .push_valid_i(ib_cpl_valid_i && (ib_cpl_i.vc == vc_e'(v)) && !clear),
        .push_ready_o(cpl_push_ready[v]),
        .push_data_i (cpl_entry),
        .pop_valid_o (cpl_head_valid[v]),
        .pop_ready_i (cpl_pop[v]),
        .pop_data_o  (cpl_head_vc[v]),
        .empty_o     (cpl_empty[v])
    );

    // -------------------------------------------------------------------------
    // Complete payloads
    // -------------------------------------------------------------------------

    // Complete payloads stored and not yet claimed by a picked header. A
    // header with data waits until its whole payload is here, so the
    // formatter never stalls mid-TLP on the fabric.
    logic [PAYLOADS_W-1:0] p_payloads_q;
    logic [PAYLOADS_W-1:0] cpl_payloads_q;
    logic [PAYLOADS_W-1:0] p_payloads_in;
    logic [PAYLOADS_W-1:0] cpl_payloads_in;
    logic                  p_claim;
    logic                  cpl_claim;

    // A payload counts when its last row enters its VC's region, not when it
    // enters the stage, because a staged row has no VC yet. The claim comes
    // late from the grant, so it only selects between sums.
    assign p_payloads_in   = p_payloads_q
                           + PAYLOADS_W'(pd_stored_last && (pd_vc == vc_e'(v)));
    assign cpl_payloads_in = cpl_payloads_q
                           + PAYLOADS_W'(cd_stored_last && (cd_vc == vc_e'(v)));
    assign p_claim         = grant[v][FC_P] && p_head_vc[v].row_data;
    assign cpl_claim       = grant[v][FC_CPL] && cpl_head_vc[v].row_data;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p_payloads_q   <= '0;
        cpl_payloads_q <= '0;
      end else if (clear || flush) begin
        p_payloads_q   <= '0;
        cpl_payloads_q <= '0;
      end else begin
        p_payloads_q   <= p_claim ? p_payloads_in - 1'b1 : p_payloads_in;
        cpl_payloads_q <= cpl_claim ? cpl_payloads_in - 1'b1 : cpl_payloads_in;
      end
    end

    // -------------------------------------------------------------------------
    // Credit gates
    // -------------------------------------------------------------------------

    // Each gate sees the UpdateFCs of its own VC only
    dl_fc_slot_t [SLOTS-1:0] rx_fc_vc;
    logic [DCRED_W-1:0] need_data [FC_TYPES];

    always_comb begin
      rx_fc_vc = rx_fc_i;
      for (int e = 0; e < SLOTS; e++) begin
        rx_fc_vc[e].valid = rx_fc_i[e].valid && (rx_fc_i[e].vc == vc_e'(v));
      end
    end

    assign need_data[FC_P]   = p_head_vc[v].data_credits;
    assign need_data[FC_NP]  = DCRED_W'(np_head_vc[v].np_data);
    assign need_data[FC_CPL] = cpl_head_vc[v].data_credits;

    for (genvar t = 0; t < FC_TYPES; t++) begin : g_credit
      frp_tx_queue_credit #(
          .FC_TYPE(t)
      ) u_credit (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .clear_i     (fc_drop[v]),
          .dl_up_i     (dl_up_i),
          .init_valid_i(fc_load[v]),
          .init_i      (partner_fc_i[v][t]),
          .rx_fc_i     (rx_fc_vc),
          .need_data_i (need_data[t]),
          .ok_o        (credit_ok[v][t]),
          .consume_i   (grant[v][t]),
          .blocked_o   (credit_blocked[v][t]),
          .fcpe_o      (fcpe[v][t])
      );
    end

    // -------------------------------------------------------------------------
    // Order counters
    // -------------------------------------------------------------------------

    // Posted TLPs of the VC are counted in and out. Each non-posted request
    // and completion keeps the count in at its arrival as its stamp.
    logic [  STAMP_W-1:0] p_queued_q;
    logic [  STAMP_W-1:0] p_sent_q;
    logic [PENDING_W-1:0] p_foreign_q;
    logic                 p_in;
    logic                 p_push_foreign;
    logic                 p_pop_foreign;
    logic [  STAMP_W-1:0] p_sent_step;
    logic [PENDING_W-1:0] p_foreign_in;
    logic [PENDING_W-1:0] p_foreign_out;

    assign p_in           = p_push && (ob_p_i.vc == vc_e'(v));
    assign p_push_foreign = p_in && !p_entry.own_id;
    assign p_pop_foreign  = p_pop[v] && !p_head_vc[v].own_id;

    // The late pop only selects between sums taken from the flops
    assign p_sent_step    = p_sent_q + 1'b1;
    assign p_foreign_in   = p_foreign_q + PENDING_W'(p_push_foreign);
    assign p_foreign_out  = p_foreign_in - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p_queued_q  <= '0;
        p_sent_q    <= '0;
        p_foreign_q <= '0;
      end else if (clear) begin
        p_queued_q  <= '0;
        p_sent_q    <= '0;
        p_foreign_q <= '0;
      end else begin
        p_queued_q  <= p_queued_q + STAMP_W'(p_in);
        p_sent_q    <= p_pop[v] ? p_sent_step : p_sent_q;
        p_foreign_q <= p_pop_foreign ? p_foreign_out : p_foreign_in;
      end
    end

    assign p_queued[v] = p_queued_q;

    // -------------------------------------------------------------------------
    // Order marks
    // -------------------------------------------------------------------------

    // A request or completion can wait at its head for credits while posted
    // TLPs go on being sent, so its stamp would fall a whole stamp range
    // behind the sent count. Each queue takes marks of the entries queued and
    // the queued count, and the entries of a mark that the sent count has
    // reached are ordered whatever their stamps read.
    logic [ NP_CNT_W-1:0] np_count;
    logic [CPL_CNT_W-1:0] cpl_count;
    logic [ NP_CNT_W-1:0] np_ordered;
    logic [CPL_CNT_W-1:0] cpl_ordered;

    frp_tx_queue_mark #(
        .COUNT_W(NP_CNT_W)
    ) u_np_mark (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear),
        .push_i    (np_push && (ob_np_i.vc == vc_e'(v))),
        .pop_i     (np_pop[v]),
        .p_queued_i(p_queued_q),
        .p_sent_i  (p_sent_q),
        .count_o   (np_count),
        .ordered_o (np_ordered)
    );

    frp_tx_queue_mark #(
        .COUNT_W(CPL_CNT_W)
    ) u_cpl_mark (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear),
        .push_i    (cpl_push && (ib_cpl_i.vc == vc_e'(v))),
        .pop_i     (cpl_pop[v]),
        .p_queued_i(p_queued_q),
        .p_sent_i  (p_sent_q),
        .count_o   (cpl_count),
        .ordered_o (cpl_ordered)
    );

    // -------------------------------------------------------------------------
    // Ordering
    // -------------------------------------------------------------------------

    logic [STAMP_W-1:0] np_ahead;
    logic [STAMP_W-1:0] cpl_ahead;
    logic               np_order_ok;
    logic               cpl_order_ok;

    // Sent minus stamp is negative while a posted TLP of the VC queued before
    // the entry has not been picked. An entry counted in np_ordered or
    // cpl_ordered is ordered whatever its stamp reads.
    assign np_ahead        = p_sent_q - np_head_vc[v].stamp;
    assign cpl_ahead       = p_sent_q - cpl_head_vc[v].stamp;
    assign np_stamp_ok[v]  = (np_ordered != '0) || !np_ahead[STAMP_W-1];
    assign cpl_stamp_ok[v] = (cpl_ordered != '0) || !cpl_ahead[STAMP_W-1];

    // Every outbound posted TLP carries the root as requester, so an entry can
    // pass them by IDO only if its own ID differs from the root ID and no
    // queued posted TLP of the VC has another requester.
    assign np_ido_pass[v]  = cfg_i.ido_en && np_head_vc[v].attr_ido && !np_head_vc[v].own_id
                           && (p_foreign_q == '0);
    assign cpl_ido_pass[v] = cfg_i.ido_en && cpl_head_vc[v].attr_ido && !cpl_head_vc[v].own_id
                           && (p_foreign_q == '0);
    assign cpl_ro_pass[v]  = cfg_i.ro_en && cpl_head_vc[v].attr_ro;

    assign np_order_ok     = np_stamp_ok[v] || np_ido_pass[v];
    assign cpl_order_ok    = cpl_stamp_ok[v] || cpl_ro_pass[v] || cpl_ido_pass[v];

    // -------------------------------------------------------------------------
    // Type arbiter
    // -------------------------------------------------------------------------

    fc_type_e last_q;

    assign np_cancelled[v] = np_cancel_q[np_head_vc[v].req.index];

    // Run and the VC's open state come from ports late in the cycle. They are
    // left out here and applied at the VC pick and the grant.
    assign eligible[v][FC_P]   = p_head_valid[v] && credit_ok[v][FC_P]
                               && (!p_head_vc[v].row_data || (p_payloads_q != '0));
    assign eligible[v][FC_NP]  = np_head_valid[v] && !np_cancelled[v]
                               && np_order_ok && credit_ok[v][FC_NP];
    assign eligible[v][FC_CPL] = cpl_head_valid[v] && cpl_order_ok
                               && credit_ok[v][FC_CPL]
                               && (!cpl_head_vc[v].row_data || (cpl_payloads_q != '0));

    // A header is queued only once its payload has left the fabric, so a head
    // that waits for nothing but its payload rows will be sendable within a
    // few cycles, unless a full region holds the rows back
    assign arriving[v] = (p_head_valid[v] && p_head_vc[v].row_data && (p_payloads_q == '0)
                          && credit_ok[v][FC_P] && !pd_blocked)
                      || (cpl_head_valid[v] && cpl_head_vc[v].row_data && (cpl_payloads_q == '0)
                          && cpl_order_ok && credit_ok[v][FC_CPL] && !cd_blocked);

    // Round robin over the three types, starting after the VC's last grant
    always_comb begin
      choice[v] = '0;
      unique case (last_q)
        FC_P: begin
          if (eligible[v][FC_NP]) choice[v][FC_NP] = 1'b1;
          else if (eligible[v][FC_CPL]) choice[v][FC_CPL] = 1'b1;
          else if (eligible[v][FC_P]) choice[v][FC_P] = 1'b1;
        end
        FC_NP: begin
          if (eligible[v][FC_CPL]) choice[v][FC_CPL] = 1'b1;
          else if (eligible[v][FC_P]) choice[v][FC_P] = 1'b1;
          else if (eligible[v][FC_NP]) choice[v][FC_NP] = 1'b1;
        end
        default: begin
          if (eligible[v][FC_P]) choice[v][FC_P] = 1'b1;
          else if (eligible[v][FC_NP]) choice[v][FC_NP] = 1'b1;
          else if (eligible[v][FC_CPL]) choice[v][FC_CPL] = 1'b1;
        end
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q <= FC_CPL;
      end else if (clear) begin
        last_q <= FC_CPL;
      end else if (grant[v] != '0) begin
        last_q <= grant[v][FC_NP] ? FC_NP : (grant[v][FC_CPL] ? FC_CPL : FC_P);
      end
    end

    // A cancelled request leaves the head without credits. The np_done port
    // goes to a request leaving the output first, then to VC0's head, so a
    // discard may wait.
    if (v == 0) begin : g_discard_first
      assign np_discard[v] = np_head_valid[v] && (np_cancelled[v] || flush) && !fmt_done_valid;
    end else begin : g_discard_next
      assign np_discard[v] = np_head_valid[v] && (np_cancelled[v] || flush) && !fmt_done_valid
                           && (np_discard[v-1:0] == '0);
    end

    assign p_pop[v]   = grant[v][FC_P] || (flush && p_head_valid[v]);
    assign np_pop[v]  = grant[v][FC_NP] || np_discard[v];
    assign cpl_pop[v] = grant[v][FC_CPL] || (flush && cpl_head_valid[v]);

    // -------------------------------------------------------------------------
    // Starvation
    // -------------------------------------------------------------------------

    // Each VC's posted head is timed alone
    logic                starve_blocked;
    logic [STARVE_W-1:0] starve_count_q;
    logic                starve_fired_q;

    assign starve_blocked = run && p_head_valid[v] && credit_blocked[v][FC_P]
                          && (!p_head_vc[v].row_data || (p_payloads_q != '0));
    assign starve[v]      = starve_blocked && tick && !starve_fired_q
                          && (cfg_i.starve_limit != '0)
                          && (starve_count_q == cfg_i.starve_limit);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        starve_count_q <= '0;
        starve_fired_q <= 1'b0;
      end else if (clear) begin
        starve_count_q <= '0;
        starve_fired_q <= 1'b0;
      end else begin
        if (!starve_blocked) begin
          starve_count_q <= '0;
          starve_fired_q <= 1'b0;
        end else if (tick && !starve_fired_q) begin
          starve_count_q <= starve_count_q + STARVE_W'(1);
          starve_fired_q <= starve[v];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Checks of the VC
    // -------------------------------------------------------------------------

    `FRP_ASSERT(a_txq_np_cancel_skip, grant[v][FC_NP] |-> !np_cancelled[v])
    `FRP_ASSERT(a_txq_p_foreign_range, p_foreign_q <= PENDING_W'(P_HDRS + PREFETCH))
    `FRP_ASSERT(a_txq_np_count_empty, (np_count == '0) |-> !np_head_valid[v])
    `FRP_ASSERT(a_txq_cpl_count_empty, (cpl_count == '0) |-> !cpl_head_valid[v])
    `FRP_ASSERT(a_txq_vc_within_credits, (grant[v] & ~credit_ok[v]) == '0)
    `FRP_ASSERT(a_txq_vc_open, (grant[v] != '0) |-> vc_open[v])

    // An ordered head stays ordered until it leaves
    `FRP_ASSERT(a_txq_np_stays_ordered,
                (np_head_valid[v] && np_stamp_ok[v] && !np_pop[v] && !clear) |=> np_stamp_ok[v])
    `FRP_ASSERT(a_txq_cpl_stays_ordered,
                (cpl_head_valid[v] && cpl_stamp_ok[v] && !cpl_pop[v] && !clear) |=> cpl_stamp_ok[v])

    // A non-posted request or completion passes an older posted TLP of its VC
    // only by RO or IDO, and an IDO completion never passes the root's own
    // posted TLP, since its Completer ID is then that TLP's Requester ID.
    logic [15:0] p_head_requester;
    logic [15:0] cpl_head_completer;

    // Requester ID and Completer ID are both bytes 4 and 5
    assign p_head_requester   = {p_head_vc[v].req.hdr[1][7:0], p_head_vc[v].req.hdr[1][15:8]};
    assign cpl_head_completer = {cpl_head_vc[v].req.hdr[1][7:0], cpl_head_vc[v].req.hdr[1][15:8]};

    `FRP_ASSERT(a_txq_np_pass_ido,
                (grant[v][FC_NP] && !np_stamp_ok[v]) |-> (cfg_i.ido_en && np_head_vc[v].attr_ido))
    `FRP_ASSERT(a_txq_cpl_pass_rule,
                (grant[v][FC_CPL] && !cpl_stamp_ok[v])
                |-> (cpl_ro_pass[v] || (cfg_i.ido_en && cpl_head_vc[v].attr_ido)))
    `FRP_ASSERT(a_txq_cpl_ido_id,
                (grant[v][FC_CPL] && !cpl_stamp_ok[v] && !cpl_ro_pass[v] && p_head_valid[v])
                |-> (cpl_head_completer != p_head_requester))

    // A payload counted complete has its last row in the VC's own region
    logic [PAYLOADS_W-1:0] p_ends_q;
    logic [PAYLOADS_W-1:0] cpl_ends_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p_ends_q   <= '0;
        cpl_ends_q <= '0;
      end else if (clear) begin
        p_ends_q   <= '0;
        cpl_ends_q <= '0;
      end else begin
        p_ends_q   <= p_ends_q + PAYLOADS_W'(pd_stored_last && (pd_vc == vc_e'(v)))
                    - PAYLOADS_W'(pd_pop[v] && pd_row[v].last);
        cpl_ends_q <= cpl_ends_q + PAYLOADS_W'(cd_stored_last && (cd_vc == vc_e'(v)))
                    - PAYLOADS_W'(cd_pop[v] && cd_row[v].last);
      end
    end

    `FRP_ASSERT(a_txq_p_payload_stored, p_payloads_q <= p_ends_q)
    `FRP_ASSERT(a_txq_cpl_payload_stored, cpl_payloads_q <= cpl_ends_q)
  end

  // ===========================================================================
  // VC arbiter
  // ===========================================================================

  // Weighted round robin at TLP boundaries. The VC holding the turn sends up
  // to its weight plus one TLPs, and a VC with nothing eligible gives its turn
  // away unless its head is only waiting for payload rows still arriving, in
  // which case nothing is picked until they are in. The choice only steers
  // the grant of the pick stage, so it adds no stage to the read path. The
  // weight is taken at the first TLP of a turn, so a weight written mid-turn
  // applies from that VC's next turn.
  logic [        VCS-1:0] vc_ready;
  logic [        VCS-1:0] vc_wait;
  logic [        VCS-1:0] vc_any;
  vc_e                    turn_q;
  logic [VC_WEIGHT_W-1:0] turn_sent_q;
  logic [VC_WEIGHT_W-1:0] turn_limit_q;
  logic [VC_WEIGHT_W-1:0] turn_limit;
  vc_e                    pick_open;
  vc_e                    pick_shut;
  vc_e                    pick_vc;
  vc_e                    turn_other;
  logic [FC_TYPES-1:0]    pick_grant;
  logic                   pick;
  fc_type_e               pick_kind;
  txq_entry_t             pick_entry;
  txq_entry_t             p_head;
  txq_entry_t             np_head;
  txq_entry_t             cpl_head;

  for (genvar v = 0; v < VCS; v++) begin : g_any
    assign vc_ready[v] = (eligible[v] != '0);
    assign vc_wait[v]  = vc_ready[v] || arriving[v];
    assign vc_any[v]   = vc_open[v] && vc_ready[v];
    assign grant[v]    = (run && vc_open[v] && fmt_free && (pick_vc == vc_e'(v))) ? choice[v] : '0;
  end

  // The pick is made both with VC1 open and with VC1 shut, and the open state
  // selects between them last. Run only gates the grant, since nothing is
  // granted without it.
  assign turn_other = vc_e'(!turn_q);
  assign pick_open  = (vc_wait[turn_q] || !vc_ready[turn_other]) ? turn_q : turn_other;
  assign pick_shut  = ((turn_q == VC0) || !vc_ready[VC0]) ? turn_q : VC0;
  assign pick_vc    = vc_open[VC1] ? pick_open : pick_shut;
  assign pick_grant = grant[VC0] | grant[VC1];
  assign pick       = (pick_grant != '0);

  assign turn_limit = (turn_sent_q == '0) ? cfg_i.vc.weight[turn_q] : turn_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q       <= VC0;
      turn_sent_q  <= '0;
      turn_limit_q <= '0;
    end else if (clear) begin
      turn_q       <= VC0;
      turn_sent_q  <= '0;
      turn_limit_q <= '0;
    end else if (pick) begin
      if (pick_vc == turn_q) begin
        turn_limit_q <= turn_limit;
        if (turn_sent_q >= turn_limit) begin
          turn_q      <= turn_other;
          turn_sent_q <= '0;
        end else begin
          turn_sent_q <= turn_sent_q + 1'b1;
        end
      end else if (cfg_i.vc.weight[pick_vc] == '0) begin
        turn_sent_q <= '0;
      end else begin
        turn_q       <= pick_vc;
        turn_sent_q  <= VC_WEIGHT_W'(1);
        turn_limit_q <= cfg_i.vc.weight[pick_vc];
      end
    end
  end

  assign p_head   = p_head_vc[pick_vc];
  assign np_head  = np_head_vc[pick_vc];
  assign cpl_head = cpl_head_vc[pick_vc];

  always_comb begin
    pick_kind  = FC_P;
    pick_entry = p_head;
    if (pick_grant[FC_NP]) begin
      pick_kind  = FC_NP;
      pick_entry = np_head;
    end else if (pick_grant[FC_CPL]) begin
      pick_kind  = FC_CPL;
      pick_entry = cpl_head;
    end
  end

  // ===========================================================================
  // Formatter
  // ===========================================================================

  logic                 fmt_idle;
  logic                 fmt_vc1_busy;
  vc_e                  fmt_vc;
  logic                 fmt_pd_pop_sel;
  logic                 fmt_cd_pop_sel;
  logic [TAG_IDX_W-1:0] fmt_done_index;
  logic                 fmt_done_discard;
  logic                 fmt_dropped;

  frp_tx_queue_fmt u_fmt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .flush_i       (flush),
      .load_i        (pick),
      .load_kind_i   (pick_kind),
      .load_vc_i     (pick_vc),
      .load_entry_i  (pick_entry),
      .free_o        (fmt_free),
      .vc_o          (fmt_vc),
      .pd_valid_i    (pd_valid[fmt_vc]),
      .pd_i          (pd_row[fmt_vc]),
      .pd_pop_o      (fmt_pd_pop_sel),
      .cd_valid_i    (cd_valid[fmt_vc]),
      .cd_i          (cd_row[fmt_vc]),
      .cd_pop_o      (fmt_cd_pop_sel),
      .tx_tlp_valid_o(tx_tlp_valid_o),
      .tx_tlp_ready_i(tx_tlp_ready_i),
      .tx_tlp_o      (tx_tlp_o),
      .tx_tlp_vc_o   (tx_tlp_vc_o),
      .done_valid_o  (fmt_done_valid),
      .done_index_o  (fmt_done_index),
      .done_discard_o(fmt_done_discard),
      .dropped_o     (fmt_dropped),
      .idle_o        (fmt_idle),
      .vc1_busy_o    (fmt_vc1_busy)
  );

  for (genvar v = 0; v < VCS; v++) begin : g_rows
    assign fmt_pd_pop[v] = fmt_pd_pop_sel && (fmt_vc == vc_e'(v));
    assign fmt_cd_pop[v] = fmt_cd_pop_sel && (fmt_vc == vc_e'(v));
  end

  // ===========================================================================
  // Non-posted done
  // ===========================================================================

  logic                 np_done_valid_q;
  logic [TAG_IDX_W-1:0] np_done_index_q;
  logic                 np_done_discard_q;

  assign done_valid   = fmt_done_valid || (np_discard != '0);
  assign done_index   = fmt_done_valid ? fmt_done_index
                      : (np_discard[VC0] ? np_head_vc[VC0].req.index : np_head_vc[VC1].req.index);
  assign done_discard = fmt_done_valid ? fmt_done_discard : 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_done_valid_q   <= 1'b0;
      np_done_index_q   <= '0;
      np_done_discard_q <= 1'b0;
    end else if (clear) begin
      np_done_valid_q   <= 1'b0;
      np_done_index_q   <= '0;
      np_done_discard_q <= 1'b0;
    end else begin
      np_done_valid_q   <= done_valid;
      np_done_index_q   <= done_index;
      np_done_discard_q <= done_discard;
    end
  end

  assign np_done_valid_o   = np_done_valid_q;
  assign np_done_index_o   = np_done_index_q;
  assign np_done_discard_o = np_done_discard_q;

  // ===========================================================================
  // Starvation prescaler
  // ===========================================================================

  // The limit counts 1024-cycle ticks of a free-running prescaler, so the
  // error comes between limit and limit plus one ticks of blocking.
  logic [TICK_W-1:0] tick_q;

  assign tick = (tick_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else if (clear) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + TICK_W'(1);
    end
  end

  // ===========================================================================
  // Errors and drain
  // ===========================================================================

  // Every failing UpdateFC of a beat counts. A slot belongs to one VC, so the
  // failures of both VCs never meet in one slot.
  logic     [SLOTS-1:0] fcpe_slot;
  err_cnt_t             err_d;
  err_cnt_t             err_q;

  always_comb begin
    fcpe_slot = '0;
    for (int v = 0; v < VCS; v++) begin
      for (int t = 0; t < FC_TYPES; t++) begin
        fcpe_slot = fcpe_slot | fcpe[v][t];
      end
    end
    err_d             = '0;
    err_d[ERR_FCPE]   = frp_err_count(RX_SLOTS'(fcpe_slot));
    err_d[ERR_STARVE] = ERR_CNT_W'(starve[VC0]) + ERR_CNT_W'(starve[VC1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o      = err_q;
  assign drained_o  = (p_empty == '1) && (np_empty == '1) && (cpl_empty == '1)
                    && (pd_empty == '1) && (cd_empty == '1) && fmt_idle;
  assign vc1_idle_o = p_empty[VC1] && np_empty[VC1] && cpl_empty[VC1] && pd_empty[VC1]
                    && cd_empty[VC1] && !fmt_vc1_busy;

  // ===========================================================================
  // Discard count
  // ===========================================================================

  // Heads popped by the flush and TLP ends dropped at the formatter output
  discard_t discard_q;
  discard_t discard_d;

  always_comb begin
    discard_d = DISCARD_W'(fmt_dropped);
    for (int v = 0; v < VCS; v++) begin
      discard_d = discard_d + DISCARD_W'(flush && p_head_valid[v])
                + DISCARD_W'(flush && np_discard[v]) + DISCARD_W'(flush && cpl_head_valid[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else begin
      discard_q <= discard_d;
    end
  end

  assign discard_o = discard_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // The tracker withdraws an offer when DL_Up falls or containment starts,
  // and the bridge withdraws its completions when containment starts
  `FRP_ASSERT_HANDSHAKE(a_txq_ob_p_hs, ob_p_valid_i, ob_p_ready_o[ob_p_i.vc], ob_p_i, clk_i,
                        rst_ni && run)
  `FRP_ASSERT_HANDSHAKE(a_txq_ob_pd_hs, ob_pd_valid_i, ob_pd_ready_o, ob_pd_i, clk_i, rst_ni && run)
  `FRP_ASSERT_HANDSHAKE(a_txq_ob_np_hs, ob_np_valid_i, ob_np_ready_o[ob_np_i.vc], ob_np_i, clk_i,
                        rst_ni && run)
  `FRP_ASSERT_HANDSHAKE(a_txq_ib_cpl_hs, ib_cpl_valid_i, ib_cpl_ready_o[ib_cpl_i.vc], ib_cpl_i,
                        clk_i, rst_ni && run && vc1_off)
  `FRP_ASSERT_HANDSHAKE(a_txq_ib_cd_hs, ib_cd_valid_i, ib_cd_ready_o, ib_cd_i, clk_i, rst_ni && run)
  `FRP_ASSERT_KNOWN(a_txq_grant_known, grant)
  `FRP_ASSERT(a_txq_grant_onehot, $onehot0(grant))
  `FRP_ASSERT(a_txq_nothing_down, !dl_up_i |-> (grant == '0))
  `FRP_ASSERT(a_txq_np_index_free, np_push |-> !np_queued_q[ob_np_i.index])
  `FRP_ASSERT(a_txq_np_done_queued, done_valid |-> np_queued_q[done_index])

  // With VC1 in use the bridge may withdraw a completion header that was not
  // taken in favour of the other VC, so its hold is checked per VC: the next
  // offer of that VC must be the same header.
  logic    [VCS-1:0] cpl_held_q;
  tx_req_t [VCS-1:0] cpl_held_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_held_q <= '0;
    end else if (clear || ctm_i.active) begin
      cpl_held_q <= '0;
    end else if (ib_cpl_valid_i) begin
      cpl_held_q[ib_cpl_i.vc] <= !ib_cpl_ready_o[ib_cpl_i.vc];
    end
  end

  always_ff @(posedge clk_i) begin
    if (ib_cpl_valid_i) begin
      cpl_held_req_q[ib_cpl_i.vc] <= ib_cpl_i;
    end
  end

  `FRP_ASSERT(a_txq_ib_cpl_vc_hold,
              (ib_cpl_valid_i && cpl_held_q[ib_cpl_i.vc] && !ctm_i.active)
              |-> (ib_cpl_i == cpl_held_req_q[ib_cpl_i.vc]))

  // No VC1 TLP starts without valid VC1 credits
  `FRP_ASSERT(a_txq_vc1_credits_valid,
              (grant[VC1] != '0) |-> (vc1_state_i == VC_READY) && partner_fc_valid_i[VC1])

  // A VC that could send at every boundary starts a TLP within the other
  // VC's weight plus one boundaries. A weight written during the wait lifts
  // the check until the wait ends.
  logic [VCS-1:0][VC_WEIGHT_W:0]   waited_q;
  logic [VCS-1:0]                  weight_moved_q;
  logic [VCS-1:0][VC_WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q       <= '0;
      weight_moved_q <= '0;
      weight_q       <= '0;
    end else begin
      weight_q <= cfg_i.vc.weight;
      for (int v = 0; v < VCS; v++) begin
        if (clear || (pick && ((pick_vc == vc_e'(v)) || !vc_any[v]))) begin
          waited_q[v]       <= '0;
          weight_moved_q[v] <= 1'b0;
        end else begin
          if (pick) begin
            waited_q[v] <= waited_q[v] + 1'b1;
          end
          if (cfg_i.vc.weight != weight_q) begin
            weight_moved_q[v] <= 1'b1;
          end
        end
      end
    end
  end

  // The other VC holds the turn whenever it picks past a waiting VC, and a
  // turn that began before the wait keeps the weight it started with
  for (genvar v = 0; v < VCS; v++) begin : g_wait_check
    logic [VC_WEIGHT_W-1:0] wait_bound;

    assign wait_bound = (turn_sent_q != '0) && (turn_limit_q > cfg_i.vc.weight[1-v])
                      ? turn_limit_q : cfg_i.vc.weight[1-v];

    `FRP_ASSERT(a_txq_vc_wait_bound,
                (pick && vc_any[v] && (pick_vc != vc_e'(v)) && !weight_moved_q[v])
                |-> (turn_q != vc_e'(v)) && (waited_q[v] <= (VC_WEIGHT_W + 1)'(wait_bound)))
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic [VCS-1:0] p_sent_np_starved;
  logic [VCS-1:0] cpl_ro_taken;
  logic [VCS-1:0] ido_taken;

  for (genvar v = 0; v < VCS; v++) begin : g_cover
    assign p_sent_np_starved[v] = grant[v][FC_P] && np_head_valid[v] && credit_blocked[v][FC_NP];
    assign cpl_ro_taken[v]      = grant[v][FC_CPL] && !cpl_stamp_ok[v] && cpl_ro_pass[v];
    assign ido_taken[v]         = (grant[v][FC_CPL] && !cpl_stamp_ok[v] && !cpl_ro_pass[v]
                                   && cpl_ido_pass[v])
                                || (grant[v][FC_NP] && !np_stamp_ok[v] && np_ido_pass[v]);
  end

  `FRP_COVER(cov_txq_p_sent_np_starved, p_sent_np_starved != '0)
  `FRP_COVER(cov_txq_cpl_pass_ro, cpl_ro_taken != '0)
  `FRP_COVER(cov_txq_pass_ido, ido_taken != '0)

endmodule
