// =============================================================================
// frp_tlp_check.sv : receive TLP header and ECRC checks
// =============================================================================

`include "frp_assert.svh"

module frp_tlp_check
  import frp_pkg::*;
  import frp_tlp_check_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Only the MPS setting and the TC/VC map are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  frp_cfg_t     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctm_t         ctm_i,
    input  rx_tlp_beat_t rx_tlp_i,
    output rx_chk_beat_t rx_chk_o,
    output hdr_log_t     hdr_log_o,
    output logic         vc1_tlp_seen_o,
    output err_cnt_t     err_o
);

  localparam int unsigned CNT_W = 11;
  localparam int unsigned SLOT_W = $clog2(RX_SLOTS);
  localparam int unsigned COUNT_W = $clog2(RX_SLOTS + 1);

  // ===========================================================================
  // Markers and pairing
  // ===========================================================================

  logic                           beat_valid;
  logic [RX_SLOTS-1:0]            sop;
  logic [RX_SLOTS-1:0]            eop;
  logic [ COUNT_W-1:0]            sop_count;
  logic [ COUNT_W-1:0]            eop_count;
  logic                           open_q;
  logic                           open_d;
  logic [   CNT_W-1:0]            count_q;
  logic [   CNT_W-1:0]            count_d;
  logic [RX_SLOTS-1:0][CNT_W-1:0] dws;
  logic [RX_SLOTS-1:0][POS_W-1:0] end_lo;
  logic [RX_SLOTS-1:0]            end_carry;
  logic                           last_start_open;
  logic [  SLOT_W-1:0]            last_start;
  logic [   POS_W-1:0]            last_start_pos;
  logic [   POS_W-1:0]            open_lo;

  assign beat_valid = rx_tlp_i.valid;
  assign sop        = rx_tlp_i.sop & {RX_SLOTS{beat_valid}};
  assign eop        = rx_tlp_i.eop & {RX_SLOTS{beat_valid}};

  always_comb begin
    sop_count = '0;
    eop_count = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      sop_count += COUNT_W'(sop[slot]);
      eop_count += COUNT_W'(eop[slot]);
    end
  end

  // End slot k closes the TLP open at the beat start when k is 0, else the
  // start in slot k, or k - 1 with an open TLP ahead of it.
  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic [POS_W-1:0] start_pos;
      start_pos = rx_tlp_i.sop_pos[slot];
      if (open_q && slot > 0) begin
        start_pos = rx_tlp_i.sop_pos[slot-1];
      end
      end_carry[slot] = open_q && (slot == 0);
      end_lo[slot]    = end_carry[slot] ? '0 : start_pos;
      if (end_carry[slot]) begin
        dws[slot] = count_q + CNT_W'(rx_tlp_i.eop_pos[slot]) + CNT_W'(1);
      end else begin
        dws[slot] = CNT_W'(rx_tlp_i.eop_pos[slot]) - CNT_W'(start_pos) + CNT_W'(1);
      end
    end
  end

  assign last_start      = SLOT_W'(sop_count - COUNT_W'(1));
  assign last_start_open = (sop_count != '0) && (eop_count <= sop_count - COUNT_W'(!open_q));
  assign open_d          = (COUNT_W'(open_q) + sop_count) > eop_count;
  assign open_lo         = last_start_open ? last_start_pos : '0;

  always_comb begin
    last_start_pos = '0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      if (last_start == SLOT_W'(slot)) begin
        last_start_pos = rx_tlp_i.sop_pos[slot];
      end
    end
  end

  always_comb begin
    count_d = count_q;
    if (last_start_open) begin
      count_d = CNT_W'(BEAT_DWS) - CNT_W'(last_start_pos);
    end else if (open_d) begin
      count_d = (count_q > CNT_W'((1 << CNT_W) - 1 - BEAT_DWS)) ? '1 : count_q + CNT_W'(BEAT_DWS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      count_q <= '0;
    end else if (ctm_i.clear) begin
      open_q  <= 1'b0;
      count_q <= '0;
    end else if (beat_valid) begin
      open_q  <= open_d;
      count_q <= open_d ? count_d : '0;
    end
  end

  // ===========================================================================
  // Start decode and header rules
  // ===========================================================================

  logic      [RX_SLOTS-1:0][1:0] sop_queue;
  vc_e       [RX_SLOTS-1:0]      sop_vc;
  rx_queue_e [RX_SLOTS-1:0]      end_queue;
  logic      [RX_SLOTS-1:0]      end_ecrc;
  logic      [RX_SLOTS-1:0]      end_malformed;
  logic      [RX_SLOTS-1:0]      end_unsupported;
  logic      [RX_SLOTS-1:0]      end_poisoned;
  logic      [RX_SLOTS-1:0]      end_silent;

  for (genvar slot = 0; slot < RX_SLOTS; slot++) begin : g_slot
    /* verilator lint_off UNUSEDSIGNAL */
    // Only Fmt and Type of the start DW decide the queue
    hdr_dw0_t start_dw0;
    /* verilator lint_on UNUSEDSIGNAL */

    assign start_dw0 = hdr_dw0_t'(frp_bswap(rx_tlp_i.data[rx_tlp_i.sop_pos[slot]*DW_W+:DW_W]));
    assign sop_queue[slot] = sop[slot] ? tlp_queue(start_dw0.fmt, start_dw0.kind) : RXQ_NONE;
    assign sop_vc[slot]    = sop[slot] ? frp_tc_vc(cfg_i.vc, start_dw0.tc) : VC0;

    frp_tlp_check_rules #(
        .CNT_W(CNT_W)
    ) u_rules (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (eop[slot]),
        .mps_i        (cfg_i.mps),
        .vc_i         (cfg_i.vc),
        .hdr_i        (rx_tlp_i.eop_hdr[slot]),
        .dws_i        (dws[slot]),
        .queue_o      (end_queue[slot]),
        .ecrc_o       (end_ecrc[slot]),
        .malformed_o  (end_malformed[slot]),
        .unsupported_o(end_unsupported[slot]),
        .poisoned_o   (end_poisoned[slot]),
        .silent_o     (end_silent[slot])
    );
  end

  // ===========================================================================
  // VC of each TLP
  // ===========================================================================

  // A TLP keeps the VC found at its start, so its payload and its header are
  // filed under one VC even if the map changes while it is received.
  vc_e                open_vc_q;
  vc_e                last_start_vc;
  vc_e [RX_SLOTS-1:0] end_vc;

  // Picked by constant indices, because last_start can name a slot past the
  // last one
  always_comb begin
    last_start_vc = VC0;
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      if (last_start == SLOT_W'(slot)) begin
        last_start_vc = sop_vc[slot];
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      end_vc[slot] = sop_vc[slot];
      if (end_carry[slot]) begin
        end_vc[slot] = open_vc_q;
      end else if (open_q && slot > 0) begin
        end_vc[slot] = sop_vc[slot-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_vc_q <= VC0;
    end else if (ctm_i.clear) begin
      open_vc_q <= VC0;
    end else if (beat_valid && last_start_open) begin
      open_vc_q <= last_start_vc;
    end
  end

  // ===========================================================================
  // ECRC
  // ===========================================================================

  logic [RX_SLOTS-1:0] ecrc_ok;

  frp_tlp_check_ecrc u_ecrc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ctm_i.clear),
      .valid_i     (beat_valid),
      .data_i      (rx_tlp_i.data),
      .sop_i       (sop),
      .sop_pos_i   (rx_tlp_i.sop_pos),
      .end_i       (eop),
      .end_lo_i    (end_lo),
      .end_pos_i   (rx_tlp_i.eop_pos),
      .end_carry_i (end_carry),
      .open_i      (open_d),
      .open_lo_i   (open_lo),
      .open_carry_i(!last_start_open),
      .ok_o        (ecrc_ok)
  );

  // ===========================================================================
  // Stage 1 register
  // ===========================================================================

  logic                                valid_q;
  logic      [RX_SLOTS-1:0]            sop_q;
  logic      [RX_SLOTS-1:0]            eop_q;
  logic      [RX_SLOTS-1:0]            eop_ok_q;
  logic      [  BEAT_W-1:0]            data_q;
  logic      [RX_SLOTS-1:0][POS_W-1:0] sop_pos_q;
  logic      [RX_SLOTS-1:0][POS_W-1:0] eop_pos_q;
  logic      [RX_SLOTS-1:0][HDR_W-1:0] eop_hdr_q;
  logic      [RX_SLOTS-1:0][      1:0] sop_queue_q;
  rx_queue_e [RX_SLOTS-1:0]            end_queue_q;
  logic      [RX_SLOTS-1:0]            end_ecrc_q;
  logic      [RX_SLOTS-1:0]            end_malformed_q;
  logic      [RX_SLOTS-1:0]            end_unsupported_q;
  logic      [RX_SLOTS-1:0]            end_poisoned_q;
  logic      [RX_SLOTS-1:0]            end_silent_q;
  vc_e       [RX_SLOTS-1:0]            sop_vc_q;
  vc_e       [RX_SLOTS-1:0]            end_vc_q;
  logic                                vc1_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      sop_q      <= '0;
      eop_q      <= '0;
      eop_ok_q   <= '0;
      vc1_seen_q <= 1'b0;
    end else if (ctm_i.clear) begin
      valid_q    <= 1'b0;
      sop_q      <= '0;
      eop_q      <= '0;
      eop_ok_q   <= '0;
      vc1_seen_q <= 1'b0;
    end else begin
      valid_q    <= beat_valid;
      sop_q      <= sop;
      eop_q      <= eop;
      eop_ok_q   <= rx_tlp_i.eop_ok & eop;
      vc1_seen_q <= 1'b0;
      for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
        if (eop[slot] && rx_tlp_i.eop_ok[slot] && (end_vc[slot] == VC1)) begin
          vc1_seen_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_q            <= rx_tlp_i.data;
    sop_pos_q         <= rx_tlp_i.sop_pos;
    eop_pos_q         <= rx_tlp_i.eop_pos;
    eop_hdr_q         <= rx_tlp_i.eop_hdr;
    sop_queue_q       <= sop_queue;
    end_queue_q       <= end_queue;
    end_ecrc_q        <= end_ecrc;
    end_malformed_q   <= end_malformed;
    end_unsupported_q <= end_unsupported;
    end_poisoned_q    <= end_poisoned;
    end_silent_q      <= end_silent;
    sop_vc_q          <= sop_vc;
    end_vc_q          <= end_vc;
  end

  // ===========================================================================
  // Stage 2: verdict
  // ===========================================================================

  // One error per TLP, in the order malformed, ECRC, unsupported, poisoned.
  logic     [RX_SLOTS-1:0] err_malformed;
  logic     [RX_SLOTS-1:0] err_ecrc;
  logic     [RX_SLOTS-1:0] err_unsupported;
  logic     [RX_SLOTS-1:0] err_poisoned;
  logic     [RX_SLOTS-1:0] drop;
  logic     [RX_SLOTS-1:0] ur;
  logic     [RX_SLOTS-1:0] report;
  err_e     [RX_SLOTS-1:0] slot_err;
  err_cnt_t                err_d;
  hdr_log_t                hdr_log_d;

  always_comb begin
    for (int unsigned slot = 0; slot < RX_SLOTS; slot++) begin
      logic bad_crc;
      bad_crc = end_ecrc_q[slot] && !ecrc_ok[slot];
      err_malformed[slot] = end_malformed_q[slot];
      err_ecrc[slot] = !end_malformed_q[slot] && bad_crc;
      err_unsupported[slot] = !end_malformed_q[slot] && !bad_crc && end_unsupported_q[slot];
      err_poisoned[slot]    = !end_malformed_q[slot] && !bad_crc && !end_unsupported_q[slot]
                            && end_poisoned_q[slot];
      ur[slot] = err_unsupported[slot] && (end_queue_q[slot] == RXQ_NP);
      drop[slot]            = err_malformed[slot] || err_ecrc[slot] || err_poisoned[slot]
                            || (err_unsupported[slot] && !ur[slot])
                            || (!end_malformed_q[slot] && !bad_crc && end_silent_q[slot]);
      report[slot]          = eop_ok_q[slot] && !ctm_i.active && (err_malformed[slot] || err_ecrc[slot]
                            || err_unsupported[slot] || err_poisoned[slot]);
      if (err_malformed[slot]) begin
        slot_err[slot] = ERR_MALFORMED;
      end else if (err_ecrc[slot]) begin
        slot_err[slot] = ERR_ECRC;
      end else if (err_unsupported[slot]) begin
        slot_err[slot] = ERR_UR;
      end else begin
        slot_err[slot] = ERR_POISONED;
      end
    end
  end

  always_comb begin
    err_d                = '0;
    err_d[ERR_MALFORMED] = frp_err_count(report & err_malformed);
    err_d[ERR_ECRC]      = frp_err_count(report & err_ecrc);
    err_d[ERR_UR]        = frp_err_count(report & err_unsupported);
    err_d[ERR_POISONED]  = frp_err_count(report & err_poisoned);
  end

  // The first error of the beat in arrival order goes to the header log.
  always_comb begin
    hdr_log_d = '0;
    for (int slot = RX_SLOTS - 1; slot >= 0; slot--) begin
      if (report[slot]) begin
        hdr_log_d.valid = 1'b1;
        hdr_log_d.err   = slot_err[slot];
        hdr_log_d.hdr   = eop_hdr_q[slot];
      end
    end
  end

  // ===========================================================================
  // Stage 2 register
  // ===========================================================================

  logic                               out_valid_q;
  logic     [RX_SLOTS-1:0]            out_sop_q;
  logic     [RX_SLOTS-1:0]            out_eop_q;
  logic     [RX_SLOTS-1:0]            out_eop_ok_q;
  logic     [RX_SLOTS-1:0]            out_drop_q;
  logic     [RX_SLOTS-1:0]            out_ur_q;
  logic     [  BEAT_W-1:0]            out_data_q;
  logic     [RX_SLOTS-1:0][POS_W-1:0] out_sop_pos_q;
  logic     [RX_SLOTS-1:0][POS_W-1:0] out_eop_pos_q;
  logic     [RX_SLOTS-1:0][HDR_W-1:0] out_eop_hdr_q;
  logic     [RX_SLOTS-1:0][      1:0] out_sop_queue_q;
  logic     [RX_SLOTS-1:0][      1:0] out_eop_queue_q;
  vc_e      [RX_SLOTS-1:0]            out_sop_vc_q;
  vc_e      [RX_SLOTS-1:0]            out_eop_vc_q;
  err_cnt_t                           err_q;
  logic                               log_valid_q;
  err_e                               log_err_q;
  tlp_hdr_t                           log_hdr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_sop_q    <= '0;
      out_eop_q    <= '0;
      out_eop_ok_q <= '0;
      out_drop_q   <= '0;
      out_ur_q     <= '0;
      err_q        <= '0;
      log_valid_q  <= 1'b0;
      log_err_q    <= ERR_MALFORMED;
    end else if (ctm_i.clear) begin
      out_valid_q  <= 1'b0;
      out_sop_q    <= '0;
      out_eop_q    <= '0;
      out_eop_ok_q <= '0;
      out_drop_q   <= '0;
      out_ur_q     <= '0;
      err_q        <= '0;
      log_valid_q  <= 1'b0;
      log_err_q    <= ERR_MALFORMED;
    end else begin
      out_valid_q  <= valid_q;
      out_sop_q    <= sop_q;
      out_eop_q    <= eop_q;
      out_eop_ok_q <= eop_ok_q;
      out_drop_q   <= drop & eop_q;
      out_ur_q     <= ur & eop_q;
      err_q        <= err_d;
      log_valid_q  <= hdr_log_d.valid;
      log_err_q    <= hdr_log_d.err;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q      <= data_q;
    out_sop_pos_q   <= sop_pos_q;
    out_eop_pos_q   <= eop_pos_q;
    out_eop_hdr_q   <= eop_hdr_q;
    out_sop_queue_q <= sop_queue_q;
    out_eop_queue_q <= end_queue_q;
    out_sop_vc_q    <= sop_vc_q;
    out_eop_vc_q    <= end_vc_q;
    log_hdr_q       <= hdr_log_d.hdr;
  end

  assign rx_chk_o.beat.valid   = out_valid_q;
  assign rx_chk_o.beat.data    = out_data_q;
  assign rx_chk_o.beat.sop     = out_sop_q;
  assign rx_chk_o.beat.sop_pos = out_sop_pos_q;
  assign rx_chk_o.beat.eop     = out_eop_q;
  assign rx_chk_o.beat.eop_pos = out_eop_pos_q;
  assign rx_chk_o.beat.eop_ok  = out_eop_ok_q;
  assign rx_chk_o.beat.eop_hdr = out_eop_hdr_q;
  assign rx_chk_o.sop_queue    = out_sop_queue_q;
  assign rx_chk_o.sop_vc       = out_sop_vc_q;
  assign rx_chk_o.eop_vc       = out_eop_vc_q;
  assign rx_chk_o.eop_queue    = out_eop_queue_q;
  assign rx_chk_o.eop_drop     = out_drop_q;
  assign rx_chk_o.eop_ur       = out_ur_q;
  assign err_o                 = err_q;
  assign hdr_log_o.valid       = log_valid_q;
  assign hdr_log_o.err         = log_err_q;
  assign hdr_log_o.hdr         = log_hdr_q;
  assign vc1_tlp_seen_o        = vc1_seen_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_chk_ends_paired, beat_valid |-> (eop_count <= sop_count + COUNT_W'(open_q)))
  `FRP_ASSERT(a_chk_sop_packed, beat_valid |-> ((sop & (sop + 1'b1)) == '0))
  `FRP_ASSERT(a_chk_eop_packed, beat_valid |-> ((eop & (eop + 1'b1)) == '0))
  `FRP_ASSERT(a_chk_ur_not_dropped, (rx_chk_o.eop_ur & rx_chk_o.eop_drop) == '0)
  `FRP_ASSERT(a_chk_ur_is_np,
              rx_chk_o.beat.valid |-> ((rx_chk_o.eop_ur & ~rx_chk_o.beat.eop) == '0))
  for (genvar e = 0; e < ERRS; e++) begin : g_err_own
    if (e != ERR_MALFORMED && e != ERR_ECRC && e != ERR_UR && e != ERR_POISONED) begin : g_other
      `FRP_ASSERT(a_chk_err_only_own, err_o[e] == '0)
    end
  end
  `FRP_ASSERT(a_chk_log_with_err, hdr_log_o.valid == (err_o != '0))
  `FRP_ASSERT_KNOWN(a_chk_valid_known, rx_chk_o.beat.valid)

endmodule
