// =============================================================================
// frp_link_ctrl.sv : data link control and management state machine
// =============================================================================

`include "frp_assert.svh"

module frp_link_ctrl
  import frp_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Only the InitFC resend interval, init timeout, MPS and VC1 enable are read
    /* verilator lint_off UNUSEDSIGNAL */
    input frp_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ctm_t     ctm_i,

    input  logic lphy_link_up_i,
    output logic lphy_retrain_o,
    output logic lphy_link_disable_o,

    input dl_fc_t      [VCS-1:0][FC_TYPES-1:0] rx_fc_i,
    input dl_fc_slot_t [  SLOTS-1:0]           rx_fc_slots_i,
    input logic                                rx_tlp_seen_i,
    input logic                                vc1_tlp_seen_i,
    input logic                                vc1_idle_i,
    input logic                                retrain_req_i,

    output logic initfc_req_o,
    output logic initfc_phase2_o,
    output vc_e  initfc_vc_o,
    input  logic initfc_sent_i,

    output logic       [VCS-1:0]               partner_fc_valid_o,
    output fc_credit_t [VCS-1:0][FC_TYPES-1:0] partner_fc_o,
    output tx_mps_t    [VCS-1:0]               tx_mps_o,

    output dl_state_e dl_state_o,
    output vc_state_e vc1_state_o,
    output vc_state_e vc1_status_o,
    output logic      dl_up_o,
    output logic      dl_up_fall_o,
    output logic      link_idle_o,
    output err_cnt_t  err_o
);

  localparam int unsigned RESEND_W = $bits(cfg_i.fc_resend);
  localparam int unsigned TIMEOUT_W = $bits(cfg_i.init_timeout);

  // ===========================================================================
  // LinkUp sampling
  // ===========================================================================

  // Both samples reset high, so that a link that is already up when reset
  // ends is not taken for a rising edge. The first cycle out of reset is
  // handled by boot_q instead.
  logic link_up_q;
  logic link_up_prev_q;
  logic link_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q      <= 1'b1;
      link_up_prev_q <= 1'b1;
    end else begin
      link_up_q      <= lphy_link_up_i;
      link_up_prev_q <= link_up_q;
    end
  end

  assign link_rise   = link_up_q && !link_up_prev_q;
  assign link_idle_o = !link_up_q;

  // ===========================================================================
  // Link disable
  // ===========================================================================

  logic boot_q;
  logic disable_q;
  logic disable_d;
  logic init_give_up;
  logic boot_link_up;

  assign boot_link_up = boot_q && lphy_link_up_i;

  // Held from any trigger until LinkUp has been sampled low with containment
  // over, so the LPHY always sees it while the link is still up.
  always_comb begin
    disable_d = disable_q;
    if (disable_q && !link_up_q && !ctm_i.active) begin
      disable_d = 1'b0;
    end
    if (boot_link_up || init_give_up || ctm_i.active) begin
      disable_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q    <= 1'b1;
      disable_q <= 1'b0;
    end else begin
      boot_q    <= ctm_i.clear;
      disable_q <= disable_d;
    end
  end

  assign lphy_link_disable_o = disable_q;

  // ===========================================================================
  // Partner credits and flags
  // ===========================================================================

  dl_state_e                 state_q;
  dl_state_e                 state_d;
  logic       [FC_TYPES-1:0] recorded_q;
  fc_credit_t [FC_TYPES-1:0] credit_q;
  logic                      fi1;
  logic                      fi2_q;
  logic                      fi2_event;
  logic                      init2_sent_q;
  logic                      teardown;
  vc_state_e                 vc1_state_q;
  vc_state_e                 vc1_state_d;

  assign fi1 = &recorded_q;

  // The first InitFC1 or InitFC2 of each type is kept. An InitFC2 seen in
  // FC_INIT1 counts towards FI1 because the partner has already left
  // FC_INIT1 and will not send InitFC1 again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= '0;
      credit_q   <= '0;
    end else if (teardown || (state_q == DL_INACTIVE)) begin
      recorded_q <= '0;
      credit_q   <= '0;
    end else if (state_q == DL_INIT1) begin
      for (int t = 0; t < FC_TYPES; t++) begin
        if (rx_fc_i[VC0][t].valid && !recorded_q[t]
            && (rx_fc_i[VC0][t].kind inside {FC_KIND_INIT1, FC_KIND_INIT2})) begin
          recorded_q[t]    <= 1'b1;
          credit_q[t].hdr  <= rx_fc_i[VC0][t].hdr;
          credit_q[t].data <= rx_fc_i[VC0][t].data;
        end
      end
    end
  end

  // ===========================================================================
  // Initial credit check
  // ===========================================================================

  // A finite posted or completion data value must cover one TLP of the
  // smallest payload (128 bytes), and no value may leave more than half the
  // counter range available. Zero is infinite.
  localparam logic [FC_HDR_W-1:0] HDR_HALF = FC_HDR_W'(1) << (FC_HDR_W - 1);
  localparam logic [FC_DATA_W-1:0] DATA_HALF = FC_DATA_W'(1) << (FC_DATA_W - 1);
  localparam logic [FC_DATA_W-1:0] MIN_PAYLOAD_CREDITS = FC_DATA_W'(128 / 16);

  logic [FC_DATA_W-1:0] data_min    [FC_TYPES];
  logic [    SLOTS-1:0] init_fc_bad;
  logic                 vc1_in_init;

  assign vc1_in_init = vc1_state_q inside {VC_INIT1, VC_INIT2};

  assign data_min[FC_P]   = MIN_PAYLOAD_CREDITS;
  assign data_min[FC_NP]  = FC_DATA_W'(1);
  assign data_min[FC_CPL] = MIN_PAYLOAD_CREDITS;

  // Every InitFC of a beat is checked, so each failing one counts
  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      logic [FC_DATA_W-1:0] least;
      least = (rx_fc_slots_i[e].fc_type == 2'(FC_NP)) ? data_min[FC_NP] : data_min[FC_P];
      init_fc_bad[e] = rx_fc_slots_i[e].valid
                     && ((rx_fc_slots_i[e].vc == VC1) ? vc1_in_init
                                                       : (state_q inside {DL_INIT1, DL_INIT2}))
                     && (rx_fc_slots_i[e].kind inside {FC_KIND_INIT1, FC_KIND_INIT2})
                     && ((rx_fc_slots_i[e].hdr > HDR_HALF)
                         || ((rx_fc_slots_i[e].data != '0)
                             && ((rx_fc_slots_i[e].data < least)
                                 || (rx_fc_slots_i[e].data > DATA_HALF))));
    end
  end

  // FI2 events: any InitFC2 or UpdateFC, or a TLP with a good LCRC
  always_comb begin
    fi2_event = rx_tlp_seen_i;
    for (int t = 0; t < FC_TYPES; t++) begin
      if (rx_fc_i[VC0][t].valid
          && (rx_fc_i[VC0][t].kind inside {FC_KIND_INIT2, FC_KIND_UPDATE})) begin
        fi2_event = 1'b1;
      end
    end
  end

  // ===========================================================================
  // InitFC requests
  // ===========================================================================

  logic                init_req_q;
  logic                init_req_d;
  logic [RESEND_W-1:0] resend_q;
  logic [RESEND_W-1:0] resend_d;
  logic                set_done;
  logic                set_idle;
  logic                set_open;
  logic                in_init_d;
  logic                vc1_init_d;
  logic                req_on_d;
  logic                phase_held;

  assign set_done  = init_req_q && initfc_sent_i;
  assign set_idle  = !init_req_q || initfc_sent_i;
  assign set_open  = init_req_q && !initfc_sent_i;
  assign in_init_d = (state_d == DL_INIT1) || (state_d == DL_INIT2);

  // VC0 sets run only in DL_Init and VC1 sets only in DL_Active, so the two
  // share one request and one resend counter.
  assign vc1_init_d = vc1_state_d inside {VC_INIT1, VC_INIT2};
  assign req_on_d   = in_init_d || vc1_init_d;
  assign phase_held = (state_d == state_q) && (vc1_state_d == vc1_state_q);

  // The resend interval runs from the start of one set to the start of the
  // next, so the sets leave the block exactly that far apart. The request
  // stays high for a whole set and drops for at least one cycle after it. A
  // change of phase restarts at once so that InitFC2 follows the last
  // InitFC1 set.
  always_comb begin
    resend_d = resend_q;
    if (resend_q != '0) begin
      resend_d = resend_q - 1'b1;
    end
    if (!req_on_d || !phase_held) begin
      resend_d = '0;
    end
    init_req_d = req_on_d && (set_open || ((resend_d == '0) && !(set_done && phase_held)));
    if (init_req_d && !set_open) begin
      resend_d = cfg_i.fc_resend;
    end
  end

  // ===========================================================================
  // State machine
  // ===========================================================================

  logic [TIMEOUT_W-1:0] init_timer_q;
  logic                 init_timer_last;
  logic                 init_retrained_q;
  logic                 init_pending;
  logic                 init_done;
  logic                 init_expired;
  logic                 init_retry;
  logic                 surprise;

  // The first expiry of a DL_Init period asks for a retrain and reloads the
  // timer, and the second takes the link down. While the entry to DL_Active
  // waits only for an open InitFC2 set, the timer holds at 1 and does not
  // expire, so that the entry wins when the set ends.
  assign init_pending = (state_q == DL_INIT2) && fi2_q && init2_sent_q && lphy_link_up_i;
  assign init_done = init_pending && set_idle;
  assign init_timer_last = (init_timer_q == TIMEOUT_W'(1));
  assign init_expired = (state_q inside {DL_INIT1, DL_INIT2}) && link_up_q && !init_pending
                      && init_timer_last;
  assign init_retry = init_expired && !init_retrained_q;
  assign init_give_up = init_expired && init_retrained_q;
  assign surprise = (state_q == DL_ACTIVE) && !link_up_q;
  assign teardown = ctm_i.active || ctm_i.clear || !link_up_q || init_give_up;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DL_INACTIVE: begin
        if (link_rise && !disable_q) begin
          state_d = DL_INIT1;
        end
      end
      DL_INIT1: begin
        if (fi1 && set_idle) begin
          state_d = DL_INIT2;
        end
      end
      // LinkUp is sampled a cycle late, so DL_Active is also held off by the
      // pin itself. DL_Up then never rises after LinkUp has fallen.
      DL_INIT2: begin
        if (init_done) begin
          state_d = DL_ACTIVE;
        end
      end
      DL_ACTIVE: ;
      default:   state_d = DL_INACTIVE;
    endcase
    if (teardown) begin
      state_d = DL_INACTIVE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= DL_INACTIVE;
      fi2_q            <= 1'b0;
      init2_sent_q     <= 1'b0;
      init_req_q       <= 1'b0;
      resend_q         <= '0;
      init_timer_q     <= '0;
      init_retrained_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      init_req_q <= init_req_d;
      resend_q   <= resend_d;

      // FI2 and the first InitFC2 set count only in FC_INIT2
      if (state_d != DL_INIT2) begin
        fi2_q        <= 1'b0;
        init2_sent_q <= 1'b0;
      end else if (state_q == DL_INIT2) begin
        if (fi2_event) begin
          fi2_q <= 1'b1;
        end
        if (set_done) begin
          init2_sent_q <= 1'b1;
        end
      end

      // Init timeout counts down from the programmed value, 0 never expires
      if (!in_init_d) begin
        init_timer_q <= '0;
      end else if ((state_q == DL_INACTIVE) || init_retry) begin
        init_timer_q <= cfg_i.init_timeout;
      end else if ((init_timer_q != '0) && !(init_timer_last && init_pending)) begin
        init_timer_q <= init_timer_q - 1'b1;
      end

      // Escalation step, kept for one DL_Init period
      if (!in_init_d) begin
        init_retrained_q <= 1'b0;
      end else if (init_retry) begin
        init_retrained_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // VC1 flow control
  // ===========================================================================

  logic                      vc1_en_q;
  logic                      vc1_idle_q;
  logic       [FC_TYPES-1:0] vc1_recorded_q;
  fc_credit_t [FC_TYPES-1:0] vc1_credit_q;
  logic                      vc1_fi1;
  logic                      vc1_fi2_q;
  logic                      vc1_fi2_event;
  logic                      vc1_init2_sent_q;
  logic                      vc1_live;
  logic                      vc1_done;
  logic                      vc1_disable_busy;

  // VC1 starts in the cycle after DL_Active is entered, once the VC0 set
  // request has dropped, and leaves at the same edge as DL_Active.
  assign vc1_live = cfg_i.vc.vc1_en && (state_q == DL_ACTIVE) && (state_d == DL_ACTIVE);
  assign vc1_fi1  = &vc1_recorded_q;
  assign vc1_done = (vc1_state_q == VC_INIT2) && vc1_fi2_q && vc1_init2_sent_q
                 && lphy_link_up_i && set_idle;

  always_comb begin
    vc1_state_d = vc1_state_q;
    unique case (vc1_state_q)
      VC_OFF: begin
        if (vc1_live) begin
          vc1_state_d = VC_INIT1;
        end
      end
      VC_INIT1: begin
        if (vc1_fi1 && set_idle) begin
          vc1_state_d = VC_INIT2;
        end
      end
      VC_INIT2: begin
        if (vc1_done) begin
          vc1_state_d = VC_READY;
        end
      end
      VC_READY: ;
      default:  vc1_state_d = VC_OFF;
    endcase
    if (!vc1_live) begin
      vc1_state_d = VC_OFF;
    end
  end

  // FI2 events of VC1: an InitFC2 or UpdateFC of VC1, or an accepted TLP
  // whose TC maps to VC1
  always_comb begin
    vc1_fi2_event = vc1_tlp_seen_i;
    for (int t = 0; t < FC_TYPES; t++) begin
      if (rx_fc_i[VC1][t].valid
          && (rx_fc_i[VC1][t].kind inside {FC_KIND_INIT2, FC_KIND_UPDATE})) begin
        vc1_fi2_event = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_state_q      <= VC_OFF;
      vc1_fi2_q        <= 1'b0;
      vc1_init2_sent_q <= 1'b0;
    end else begin
      vc1_state_q <= vc1_state_d;
      if (vc1_state_d != VC_INIT2) begin
        vc1_fi2_q        <= 1'b0;
        vc1_init2_sent_q <= 1'b0;
      end else if (vc1_state_q == VC_INIT2) begin
        if (vc1_fi2_event) begin
          vc1_fi2_q <= 1'b1;
        end
        if (set_done) begin
          vc1_init2_sent_q <= 1'b1;
        end
      end
    end
  end

  // Partner VC1 credits, the first InitFC1 or InitFC2 of each type
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_recorded_q <= '0;
      vc1_credit_q   <= '0;
    end else if (vc1_state_q == VC_OFF) begin
      vc1_recorded_q <= '0;
      vc1_credit_q   <= '0;
    end else if (vc1_state_q == VC_INIT1) begin
      for (int t = 0; t < FC_TYPES; t++) begin
        if (rx_fc_i[VC1][t].valid && !vc1_recorded_q[t]
            && (rx_fc_i[VC1][t].kind inside {FC_KIND_INIT1, FC_KIND_INIT2})) begin
          vc1_recorded_q[t]    <= 1'b1;
          vc1_credit_q[t].hdr  <= rx_fc_i[VC1][t].hdr;
          vc1_credit_q[t].data <= rx_fc_i[VC1][t].data;
        end
      end
    end
  end

  // A disable is judged on the idle report of the last cycle with the enable
  // set, before any unit has reacted to the cleared bit.
  assign vc1_disable_busy = vc1_en_q && !cfg_i.vc.vc1_en && !vc1_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_en_q   <= 1'b0;
      vc1_idle_q <= 1'b1;
    end else begin
      vc1_en_q   <= cfg_i.vc.vc1_en;
      vc1_idle_q <= vc1_idle_i;
    end
  end

  // The register block takes read data a cycle ahead of the access phase, so
  // its view applies this cycle's enable and teardown at once. A read right
  // after the VC_CTRL write then sees the state that the write started.
  vc_state_e vc1_status;

  assign vc1_status = !vc1_live ? VC_OFF : (vc1_state_q == VC_OFF) ? VC_INIT1 : vc1_state_q;

  assign dl_state_o      = state_q;
  assign vc1_state_o     = vc1_state_q;
  assign vc1_status_o    = vc1_status;
  assign initfc_req_o    = init_req_q;
  assign initfc_phase2_o = (state_q == DL_INIT2) || (vc1_state_q == VC_INIT2);
  assign initfc_vc_o     = vc1_in_init ? VC1 : VC0;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic               dl_up_q;
  logic     [VCS-1:0] partner_valid_q;
  logic               retrain_q;
  err_cnt_t           err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_up_q         <= 1'b0;
      partner_valid_q <= '0;
      retrain_q       <= 1'b0;
      err_q           <= '0;
    end else begin
      dl_up_q             <= (state_d == DL_ACTIVE);
      partner_valid_q[VC0] <= (state_d == DL_ACTIVE) && (state_q != DL_ACTIVE);
      partner_valid_q[VC1] <= (vc1_state_d == VC_READY) && (vc1_state_q != VC_READY);
      retrain_q           <= ((retrain_req_i && (state_q == DL_ACTIVE)) || init_retry) && !teardown;
      err_q               <= '0;
      err_q[ERR_SURPRISE] <= ERR_CNT_W'(surprise);
      err_q[ERR_INIT_TO]  <= ERR_CNT_W'(init_expired);
      err_q[ERR_FCPE]     <= frp_err_count(RX_SLOTS'(init_fc_bad));
      err_q[ERR_VC_DISABLE] <= ERR_CNT_W'(vc1_disable_busy);
    end
  end

  // ===========================================================================
  // Outbound payload limit
  // ===========================================================================

  // A TLP may carry no more data than the partner's initial advertisement,
  // so a finite value below the MPS setting lowers the limit of its kind.
  // Values below 8 credits are FCPE and still give 128 bytes.
  function automatic mps_e credit_mps(input logic [FC_DATA_W-1:0] data, input mps_e setting);
    mps_e fits;
    if ((data == '0) || (data >= FC_DATA_W'(512 / 16))) begin
      fits = MPS_512;
    end else if (data >= FC_DATA_W'(256 / 16)) begin
      fits = MPS_256;
    end else begin
      fits = MPS_128;
    end
    return (fits < setting) ? fits : setting;
  endfunction

  tx_mps_t tx_mps_q;
  logic    mps_open;

  // The limit reads 128 bytes from the cycle DL_Up falls and through the
  // first cycle of DL_Active, so no user sees the credits of a past link.
  assign mps_open = dl_up_q && (state_d == DL_ACTIVE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_mps_q <= '{posted: MPS_128, cpl: MPS_128};
    end else if (!mps_open) begin
      tx_mps_q <= '{posted: MPS_128, cpl: MPS_128};
    end else begin
      tx_mps_q.posted <= credit_mps(credit_q[FC_P].data, cfg_i.mps);
      tx_mps_q.cpl    <= credit_mps(credit_q[FC_CPL].data, cfg_i.mps);
    end
  end

  // VC1 follows the same rule from its own credits and its VC_READY period
  tx_mps_t vc1_mps_q;
  logic    vc1_mps_open;

  assign vc1_mps_open = (vc1_state_q == VC_READY) && (vc1_state_d == VC_READY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_mps_q <= '{posted: MPS_128, cpl: MPS_128};
    end else if (!vc1_mps_open) begin
      vc1_mps_q <= '{posted: MPS_128, cpl: MPS_128};
    end else begin
      vc1_mps_q.posted <= credit_mps(vc1_credit_q[FC_P].data, cfg_i.mps);
      vc1_mps_q.cpl    <= credit_mps(vc1_credit_q[FC_CPL].data, cfg_i.mps);
    end
  end

  assign tx_mps_o[VC0] = tx_mps_q;
  assign tx_mps_o[VC1] = vc1_mps_q;

  assign dl_up_o            = dl_up_q;
  // Warns the transmit side one cycle ahead, so that it can empty its
  // pipeline before DL_Up is seen low and no TLP is sent after the fall.
  assign dl_up_fall_o       = (state_q == DL_ACTIVE) && (ctm_i.active || ctm_i.clear || !link_up_q);
  assign partner_fc_valid_o = partner_valid_q;
  assign partner_fc_o[VC0]  = credit_q;
  assign partner_fc_o[VC1]  = vc1_credit_q;
  assign lphy_retrain_o     = retrain_q;
  assign err_o              = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT(a_dl_up_only_active, dl_up_q == (state_q == DL_ACTIVE))
  `FRP_ASSERT(a_partner_fc_on_entry, partner_valid_q[VC0] |-> (state_q == DL_ACTIVE) && fi1)
  `FRP_ASSERT(a_initfc_req_in_init,
              init_req_q |-> (state_q == DL_INIT1) || (state_q == DL_INIT2) || vc1_in_init)
  `FRP_ASSERT(a_disable_released_low, $fell(disable_q) |-> !$past(link_up_q))
  `FRP_ASSERT(a_init_entry_on_rise, (state_q == DL_INIT1) && $changed(state_q) |-> $past(link_rise))
  `FRP_ASSERT(a_ctm_drops_dl_up, ctm_i.active |=> !dl_up_q)
  `FRP_ASSERT(a_fall_warned, (dl_up_q && (state_d != DL_ACTIVE)) == dl_up_fall_o)
  `FRP_ASSERT(a_sent_with_request,
              initfc_sent_i |-> init_req_q || !((state_q inside {DL_INIT1, DL_INIT2}) || vc1_in_init))
  `FRP_ASSERT_KNOWN(a_state_known, state_q)

  // Init timeout escalation
  `FRP_ASSERT(a_init_retry_pulses, init_retry && !teardown |=> retrain_q)
  `FRP_ASSERT(a_init_retrain_one_cycle, retrain_q && $past(init_retry) |=> !retrain_q)
  `FRP_ASSERT(a_init_retry_keeps_init,
              init_retry && !teardown |=> state_q inside {DL_INIT1, DL_INIT2})
  `FRP_ASSERT(a_init_step_in_init, init_retrained_q |-> state_q inside {DL_INIT1, DL_INIT2})
  `FRP_ASSERT(a_init_pending_no_expiry, (state_q == DL_INIT2) && fi2_q && init2_sent_q
              && lphy_link_up_i |-> !init_retry && !init_give_up)
  `FRP_ASSERT(a_init_timer_holds_last,
              init_timer_last && !init_expired && in_init_d |=> init_timer_last)

`ifdef FRP_ASSERT_ON
  // Retrain pulses seen on the port in this DL_Init period
  logic check_retrained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_retrained_q <= 1'b0;
    end else if (!(state_q inside {DL_INIT1, DL_INIT2})) begin
      check_retrained_q <= 1'b0;
    end else if (retrain_q) begin
      check_retrained_q <= 1'b1;
    end
  end

  `FRP_ASSERT(a_init_disable_after_retrain, init_give_up |-> check_retrained_q || retrain_q)
  `FRP_ASSERT(a_init_one_retrain,
              retrain_q && (state_q inside {DL_INIT1, DL_INIT2}) |-> !check_retrained_q)
`endif

  // VC1 flow control
  `FRP_ASSERT(a_vc1_ready_entry, (vc1_state_d == VC_READY) && (vc1_state_q != VC_READY)
              |-> (vc1_state_q == VC_INIT2) && vc1_fi2_q && vc1_init2_sent_q && set_idle)
  `FRP_ASSERT(a_vc1_off_outside_active, (state_q != DL_ACTIVE) |-> (vc1_state_q == VC_OFF))
  `FRP_ASSERT(a_vc1_off_disabled, !vc1_en_q |-> (vc1_state_q == VC_OFF))
  `FRP_ASSERT(a_vc1_partner_fc_ready,
              partner_valid_q[VC1] |-> (vc1_state_q == VC_READY) && vc1_fi1)
  `FRP_ASSERT(a_vc1_credits_held, (vc1_state_q == VC_READY) |=> (vc1_state_q != VC_READY)
              || $stable(vc1_credit_q))
  `FRP_ASSERT(a_vc1_request_active, init_req_q && (initfc_vc_o == VC1) |-> (state_q == DL_ACTIVE))
  `FRP_ASSERT(a_vc0_request_init, init_req_q && (initfc_vc_o == VC0)
              |-> (state_q inside {DL_INIT1, DL_INIT2}))
  `FRP_ASSERT(a_vc1_disable_once, vc1_disable_busy |=> !vc1_disable_busy)
  `FRP_ASSERT(a_vc1_mps_low, (vc1_state_q != VC_READY) || $rose(vc1_state_q == VC_READY)
              |-> (vc1_mps_q.posted == MPS_128) && (vc1_mps_q.cpl == MPS_128))
  `FRP_ASSERT(a_vc1_mps_within_posted_credits,
              (vc1_credit_q[FC_P].data != '0) && (vc1_mps_q.posted != MPS_128)
              |-> (FC_DATA_W'(8) << vc1_mps_q.posted) <= vc1_credit_q[FC_P].data)
  `FRP_ASSERT(a_vc1_mps_within_cpl_credits,
              (vc1_credit_q[FC_CPL].data != '0) && (vc1_mps_q.cpl != MPS_128)
              |-> (FC_DATA_W'(8) << vc1_mps_q.cpl) <= vc1_credit_q[FC_CPL].data)
  `FRP_ASSERT(a_vc1_mps_within_setting, (vc1_mps_q.posted <= $past(cfg_i.mps))
              && (vc1_mps_q.cpl <= $past(cfg_i.mps)))
  `FRP_ASSERT(a_vc1_status_next, (vc1_status != vc1_state_q) |-> (vc1_status == vc1_state_d))
  `FRP_ASSERT(a_vc1_status_enable, vc1_live |-> (vc1_status != VC_OFF))
  `FRP_ASSERT(a_vc1_status_disable, !cfg_i.vc.vc1_en |-> (vc1_status == VC_OFF))
  `FRP_ASSERT_KNOWN(a_vc1_state_known, vc1_state_q)

  // Payload limit
  `FRP_ASSERT(a_mps_low_while_down, !dl_up_q || $rose(dl_up_q)
              |-> (tx_mps_q.posted == MPS_128) && (tx_mps_q.cpl == MPS_128))
  `FRP_ASSERT(a_mps_within_setting, (tx_mps_q.posted <= $past(cfg_i.mps))
              && (tx_mps_q.cpl <= $past(cfg_i.mps)))
  `FRP_ASSERT(a_mps_within_posted_credits,
              (credit_q[FC_P].data != '0) && (tx_mps_q.posted != MPS_128)
              |-> (FC_DATA_W'(8) << tx_mps_q.posted) <= credit_q[FC_P].data)
  `FRP_ASSERT(a_mps_within_cpl_credits,
              (credit_q[FC_CPL].data != '0) && (tx_mps_q.cpl != MPS_128)
              |-> (FC_DATA_W'(8) << tx_mps_q.cpl) <= credit_q[FC_CPL].data)
  `FRP_ASSERT(a_mps_legal, (tx_mps_q.posted != mps_e'(2'd3)) && (tx_mps_q.cpl != mps_e'(2'd3)))

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic init1_got_init2;
  logic init1_got_update;

  always_comb begin
    init1_got_init2  = 1'b0;
    init1_got_update = 1'b0;
    for (int t = 0; t < FC_TYPES; t++) begin
      if ((state_q == DL_INIT1) && rx_fc_i[VC0][t].valid) begin
        init1_got_init2  = init1_got_init2 || (rx_fc_i[VC0][t].kind == FC_KIND_INIT2);
        init1_got_update = init1_got_update || (rx_fc_i[VC0][t].kind == FC_KIND_UPDATE);
      end
    end
  end

  `FRP_COVER(cov_init1_initfc2, init1_got_init2)
  `FRP_COVER(cov_init1_updatefc, init1_got_update)
  `FRP_COVER(cov_init1_tlp, (state_q == DL_INIT1) && rx_tlp_seen_i)
  `FRP_COVER(cov_init2_link_lost, (state_q == DL_INIT2) && !link_up_q)
  `FRP_COVER(cov_enter_inactive, (state_q != DL_INACTIVE) && (state_d == DL_INACTIVE))
  `FRP_COVER(cov_enter_init1, (state_q != DL_INIT1) && (state_d == DL_INIT1))
  `FRP_COVER(cov_enter_init2, (state_q != DL_INIT2) && (state_d == DL_INIT2))
  `FRP_COVER(cov_enter_active, (state_q != DL_ACTIVE) && (state_d == DL_ACTIVE))
  `FRP_COVER(cov_init_retry, init_retry && !teardown)
  `FRP_COVER(cov_init_give_up, init_give_up)
  `FRP_COVER(cov_init_entry_held, init_pending && set_open && init_timer_last)
  `FRP_COVER(cov_active_after_hold, init_done && init_timer_last)
  `FRP_COVER(cov_active_after_retry, init_retrained_q && (state_d == DL_ACTIVE))
  `FRP_COVER(cov_init_link_lost_after_retry, init_retrained_q && !link_up_q)
  `FRP_COVER(cov_mps_posted_256, dl_up_q && (tx_mps_q.posted == MPS_256))
  `FRP_COVER(cov_mps_posted_below, dl_up_q && (tx_mps_q.posted < cfg_i.mps))
  `FRP_COVER(cov_vc1_enter_init1, (vc1_state_q == VC_OFF) && (vc1_state_d == VC_INIT1))
  `FRP_COVER(cov_vc1_enter_init2, (vc1_state_q == VC_INIT1) && (vc1_state_d == VC_INIT2))
  `FRP_COVER(cov_vc1_enter_ready, (vc1_state_q == VC_INIT2) && (vc1_state_d == VC_READY))
  `FRP_COVER(cov_vc1_ready_torn_down, (vc1_state_q == VC_READY) && (vc1_state_d == VC_OFF))
  `FRP_COVER(cov_vc1_init_torn_down, vc1_in_init && (vc1_state_d == VC_OFF))
  `FRP_COVER(cov_vc1_fi2_by_tlp, (vc1_state_q == VC_INIT2) && vc1_tlp_seen_i && !vc1_fi2_q)
  `FRP_COVER(cov_vc1_disable_busy, vc1_disable_busy)
  `FRP_COVER(cov_vc1_fcpe, vc1_in_init && (init_fc_bad != '0))
  `FRP_ASSERT_KNOWN(a_outputs_known, {dl_up_q, disable_q, init_req_q, partner_valid_q, retrain_q})

endmodule
