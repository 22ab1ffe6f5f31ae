// =============================================================================
// frp_replay.sv : replay buffer and Ack/Nak handling
// =============================================================================

`include "frp_assert.svh"

module frp_replay
  import frp_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the replay timeout applies to this unit
    input frp_cfg_t               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ctm_t                   ctm_i,
    input dl_state_e              dl_state_i,
    input logic                   lphy_recovery_i,
    input dl_acknak_t             rx_acknak_i,
    input dl_acknak_t [SLOTS-1:0] rx_acknak_slots_i,

    input  logic         store_valid_i,
    output logic         store_ready_o,
    input  tx_tlp_beat_t store_beat_i,

    output logic         replay_valid_o,
    input  logic         replay_ready_i,
    output tx_tlp_beat_t replay_beat_o,
    output logic         replay_active_o,

    output logic [SEQ_W-1:0] ackd_seq_o,
    output logic             retrain_req_o,
    output logic             drained_o,
    output discard_t         discard_o,
    output err_cnt_t         err_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BUF_DWS = REPLAY_BYTES / 4;
  localparam int unsigned ROWS = BUF_DWS / BEAT_DWS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned PTR_W = $clog2(BUF_DWS) + 1;
  localparam int unsigned INDEX_W = $clog2(REPLAY_TLPS);
  // Sequence DW, 4-DW header, 128-DW payload and LCRC
  localparam int unsigned TLP_MAX_DWS = 1 + HDR_DWS + MPS_BYTES / 4 + 1;
  localparam int unsigned TIMER_W = $bits(cfg_i.replay_timeout);
  localparam int unsigned NUM_W = 2;

  // ===========================================================================
  // Store side
  // ===========================================================================

  logic               write_valid;
  logic [  ROW_W-1:0] write_row;
  logic [ BEAT_W-1:0] write_data;
  logic               index_we;
  logic [INDEX_W-1:0] index_waddr;
  logic [  PTR_W-1:0] index_wend;
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] stored_end;
  logic [  SEQ_W-1:0] next_seq;
  logic               store_mid;
  logic [ BEAT_W-1:0] stage_data;

  frp_replay_store #(
      .PTR_W  (PTR_W),
      .ROW_W  (ROW_W),
      .INDEX_W(INDEX_W)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (ctm_i.clear),
      .store_valid_i(store_valid_i),
      .store_ready_i(store_ready_o),
      .store_beat_i (store_beat_i),
      .write_valid_o(write_valid),
      .write_row_o  (write_row),
      .write_data_o (write_data),
      .write_grant_i(write_valid),
      .index_we_o   (index_we),
      .index_addr_o (index_waddr),
      .index_end_o  (index_wend),
      .write_ptr_o  (write_ptr),
      .stored_end_o (stored_end),
      .next_seq_o   (next_seq),
      .mid_tlp_o    (store_mid),
      .stage_data_o (stage_data)
  );

  // ===========================================================================
  // Ack and Nak
  // ===========================================================================

  logic [SEQ_W-1:0] ackd_seq_q;
  logic [SEQ_W-1:0] unacked_q;
  logic [PTR_W-1:0] tail_q;
  logic             purge_wait_q;
  logic [SEQ_W-1:0] unacked;
  (* keep *) logic [SEQ_W-1:0] unacked_step;
  (* keep *) logic [SEQ_W-1:0] unacked_purged;
  (* keep *) logic [SEQ_W-1:0] unacked_purged_step;
  logic [SEQ_W-1:0] unacked_d;
  logic [SEQ_W-1:0] ack_dist;
  logic             ack_in;
  logic             ack_known;
  logic             purge;
  logic             nak_replay;
  logic [PTR_W-1:0] index_rend;

  // The count of unacknowledged TLPs is kept in a register rather than taken
  // from the store's sequence number, because that subtract sat in front of
  // the Ack compare and the replay start, the longest path of the unit.
  assign unacked    = unacked_q;
  assign ack_dist   = rx_acknak_i.seq - ackd_seq_q;
  assign ack_in     = rx_acknak_i.valid && (dl_state_i == DL_ACTIVE) && !ctm_i.active;
  assign ack_known  = ack_dist <= unacked;
  assign purge      = ack_in && ack_known && (ack_dist != '0);
  assign nak_replay = ack_in && ack_known && rx_acknak_i.nak;

  // Next count, the same as the store's next sequence less the next Ack less 1.
  // The stored TLP end comes late, behind the buffer room, so it only selects
  // between sums taken beforehand. The sums are kept as nets, because
  // synthesis otherwise folds the select into the carry of one adder and the
  // late select then runs the whole carry chain.
  assign unacked_step        = unacked_q + 1'b1;
  assign unacked_purged      = unacked_q - ack_dist;
  assign unacked_purged_step = unacked_step - ack_dist;

  always_comb begin
    if (ctm_i.clear) begin
      unacked_d = '0;
    end else if (ctm_i.active) begin
      unacked_d = SEQ_W'(index_we);
    end else if (index_we) begin
      unacked_d = purge ? unacked_purged_step : unacked_step;
    end else begin
      unacked_d = purge ? unacked_purged : unacked_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unacked_q <= '0;
    end else begin
      unacked_q <= unacked_d;
    end
  end

  // ===========================================================================
  // Replay control
  // ===========================================================================

  logic                   active_q;
  logic                   request_q;
  logic [      NUM_W-1:0] replay_num_q;
  logic [    TIMER_W-1:0] timer_q;
  logic [PTR_W-POS_W-1:0] base_row_q;
  logic [      SEQ_W-1:0] base_seq_q;
  logic                   settled;
  logic                   reader_idle;
  logic                   reader_boundary;
  logic                   go;
  logic                   start;
  logic                   stop;
  logic                   done;
  logic                   expire;
  logic                   timer_run;
  logic                   roll;

  // A start waits for the index read of the last purge so that it begins at
  // the new oldest TLP. A restart also waits for a TLP boundary. Nothing is
  // started outside DL_Active, and a replay under way stops when DL_Up falls.
  logic                   link_live;

  assign link_live = (dl_state_i == DL_ACTIVE);
  assign settled = !purge_wait_q && !purge;
  assign go = request_q && settled && (!active_q || reader_boundary) && link_live;
  assign start = go && (unacked != '0);
  assign stop = (go && (unacked == '0) && active_q) || done || ctm_i.active || !link_live;
  assign done = active_q && !request_q && reader_idle;
  assign roll = start && !lphy_recovery_i && (replay_num_q == '1);

  assign timer_run = (unacked != '0) && !active_q && !lphy_recovery_i
                  && (dl_state_i == DL_ACTIVE) && !ctm_i.active && (cfg_i.replay_timeout != '0);
  assign expire = timer_run && ((timer_q + 1'b1) >= cfg_i.replay_timeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ackd_seq_q   <= '1;
      tail_q       <= '0;
      purge_wait_q <= 1'b0;
      active_q     <= 1'b0;
      request_q    <= 1'b0;
      replay_num_q <= '0;
      timer_q      <= '0;
      base_row_q   <= '0;
      base_seq_q   <= '0;
    end else if (ctm_i.clear) begin
      ackd_seq_q   <= '1;
      tail_q       <= '0;
      purge_wait_q <= 1'b0;
      active_q     <= 1'b0;
      request_q    <= 1'b0;
      replay_num_q <= '0;
      timer_q      <= '0;
      base_row_q   <= '0;
      base_seq_q   <= '0;
    end else if (ctm_i.active) begin
      // Containment drops every stored TLP
      ackd_seq_q   <= next_seq - 1'b1;
      tail_q       <= stored_end;
      purge_wait_q <= 1'b0;
      active_q     <= 1'b0;
      request_q    <= 1'b0;
      timer_q      <= '0;
    end else begin
      purge_wait_q <= purge;
      if (purge) begin
        ackd_seq_q <= rx_acknak_i.seq;
      end
      if (purge_wait_q) begin
        tail_q <= index_rend;
      end

      if (nak_replay || expire) begin
        request_q <= 1'b1;
      end else if (go) begin
        request_q <= 1'b0;
      end

      if (start) begin
        active_q   <= 1'b1;
        base_row_q <= tail_q[PTR_W-1:POS_W];
        base_seq_q <= ackd_seq_q + 1'b1;
      end else if (stop || done) begin
        active_q <= 1'b0;
      end

      if (purge) begin
        replay_num_q <= '0;
      end else if (start && !lphy_recovery_i) begin
        replay_num_q <= replay_num_q + 1'b1;
      end

      // A purge restarts the count and an expiry begins the next interval.
      // A replay start leaves it as it is, held until the replay ends.
      if (purge || expire || (unacked == '0)) begin
        timer_q <= '0;
      end else if (timer_run) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Buffer room
  // ===========================================================================

  // While a replay runs, space and index entries from its first TLP on stay
  // reserved even if Acks purge them, because the reader may still need them.
  logic [PTR_W-POS_W-1:0] keep_row;
  logic [      SEQ_W-1:0] keep_seq;
  logic [      PTR_W-1:0] free_dws;
  logic [      SEQ_W-1:0] kept_tlps;
  logic                   room;

  assign keep_row      = active_q ? base_row_q : tail_q[PTR_W-1:POS_W];
  assign keep_seq      = active_q ? base_seq_q : ackd_seq_q + 1'b1;
  // Whole-row writes must never reach the row that holds the oldest TLP
  assign free_dws      = {keep_row, POS_W'(0)} + PTR_W'(BUF_DWS) - write_ptr;
  assign kept_tlps     = next_seq - keep_seq;
  assign room          = (free_dws >= PTR_W'(TLP_MAX_DWS)) && (kept_tlps < SEQ_W'(REPLAY_TLPS));

  assign store_ready_o = store_mid || room;

  // ===========================================================================
  // Reader
  // ===========================================================================

  logic               reader_index_req;
  logic [INDEX_W-1:0] reader_index_addr;
  logic               reader_ram_req;
  logic [  ROW_W-1:0] reader_ram_row;
  logic [ BEAT_W-1:0] ram_rdata;

  frp_replay_read #(
      .PTR_W  (PTR_W),
      .ROW_W  (ROW_W),
      .INDEX_W(INDEX_W)
  ) u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (ctm_i.clear),
      .active_i      (active_q),
      .start_i       (start),
      .stop_i        (stop),
      .start_ptr_i   (tail_q),
      .start_seq_i   (ackd_seq_q + 1'b1),
      .hold_start_i  (request_q),
      .stored_end_i  (stored_end),
      .next_seq_i    (next_seq),
      .write_row_i   (write_ptr[PTR_W-2:POS_W]),
      .stage_data_i  (stage_data),
      .pend_valid_i  (write_valid),
      .pend_row_i    (write_row),
      .pend_data_i   (write_data),
      .index_req_o   (reader_index_req),
      .index_addr_o  (reader_index_addr),
      .index_grant_i (!purge),
      .index_end_i   (index_rend),
      .ram_req_o     (reader_ram_req),
      .ram_row_o     (reader_ram_row),
      .ram_grant_i   (!write_valid),
      .ram_data_i    (ram_rdata),
      .replay_valid_o(replay_valid_o),
      .replay_ready_i(replay_ready_i),
      .replay_beat_o (replay_beat_o),
      .idle_o        (reader_idle),
      .boundary_o    (reader_boundary)
  );

  assign replay_active_o = active_q;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  // Row writes of new TLPs win the single port and replay reads wait
  frp_ram_sp #(
      .WIDTH(BEAT_W),
      .DEPTH(ROWS)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (write_valid || reader_ram_req),
      .we_i   (write_valid),
      .addr_i (write_valid ? write_row : reader_ram_row),
      .wdata_i(write_data),
      .rdata_o(ram_rdata)
  );

  // End pointer of each stored TLP, by sequence number. Purge reads win.
  // The write is staged in the wrapper, because the end pointer is a sum
  // that would otherwise drive the write data of every index tile.
  frp_ram_1r1w #(
      .WIDTH      (PTR_W),
      .DEPTH      (REPLAY_TLPS),
      .WRITE_STAGE(1'b1)
  ) u_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (index_we),
      .waddr_i(index_waddr),
      .wdata_i(index_wend),
      .re_i   (purge || reader_index_req),
      .raddr_i(purge ? rx_acknak_i.seq[INDEX_W-1:0] : reader_index_addr),
      .rdata_o(index_rend)
  );

  // ===========================================================================
  // Data link protocol errors
  // ===========================================================================

  // Each Ack or Nak of a beat must name an unacknowledged TLP or the last
  // acknowledged one, and may not go back from an earlier valid one of the
  // same beat. Comparing every pair of slots gives the same result as taking
  // them in order, without a chain through the slots.
  logic [SLOTS-1:0]            slot_known;
  logic [SLOTS-1:0]            slot_bad;
  logic [SLOTS-1:0][SEQ_W-1:0] slot_dist;

  always_comb begin
    for (int e = 0; e < SLOTS; e++) begin
      slot_dist[e]  = rx_acknak_slots_i[e].seq - ackd_seq_q;
      slot_known[e] = rx_acknak_slots_i[e].valid && (slot_dist[e] <= unacked);
    end
    for (int e = 0; e < SLOTS; e++) begin
      logic behind_earlier;
      behind_earlier = 1'b0;
      for (int j = 0; j < e; j++) begin
        behind_earlier = behind_earlier || (slot_known[j] && (slot_dist[e] < slot_dist[j]));
      end
      slot_bad[e] = rx_acknak_slots_i[e].valid && (dl_state_i == DL_ACTIVE) && !ctm_i.active
                 && (!slot_known[e] || behind_earlier);
    end
  end

  // ===========================================================================
  // Errors and status
  // ===========================================================================

  logic retrain_q;
  err_cnt_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_q <= 1'b0;
      err_q     <= '0;
    end else begin
      retrain_q              <= roll;
      err_q                  <= '0;
      err_q[ERR_REPLAY_TO]   <= ERR_CNT_W'(expire);
      err_q[ERR_REPLAY_ROLL] <= ERR_CNT_W'(roll);
      err_q[ERR_DLPE]        <= frp_err_count(RX_SLOTS'(slot_bad));
    end
  end

  assign retrain_req_o = retrain_q;
  assign ackd_seq_o    = ackd_seq_q;
  assign err_o         = err_q;
  assign drained_o     = (unacked == '0) && !active_q;

  // Every TLP stored when containment drops the buffer, and each one stored
  // after that, counts once
  discard_t discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else begin
      discard_q <= (ctm_i.active || ctm_i.clear) ? DISCARD_W'(unacked) : '0;
    end
  end

  assign discard_o = discard_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_store_hold, store_valid_i, store_ready_o, store_beat_i, clk_i,
                        rst_ni && !ctm_i.clear)
  `FRP_ASSERT(a_window, unacked <= SEQ_W'(REPLAY_TLPS))
  `FRP_ASSERT(a_unacked_count, unacked_q == SEQ_W'(next_seq - ackd_seq_q - 1'b1))
  `FRP_ASSERT(a_room_kept, free_dws <= PTR_W'(BUF_DWS))
  `FRP_ASSERT(a_no_start_empty, start |-> (unacked != '0))
  `FRP_ASSERT(a_replay_only_active, replay_active_o |-> $past(link_live))
  `FRP_ASSERT(a_tail_behind_write, (write_ptr - tail_q) <= PTR_W'(BUF_DWS))
  `FRP_ASSERT_KNOWN(a_ready_known, store_ready_o)

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // A replay that starts at or before 4095 and ends at or after 0
  logic [SEQ_W-1:0] last_seq;

  assign last_seq = next_seq - 1'b1;

  `FRP_COVER(cov_replay_seq_wrap, start && ((ackd_seq_q + 1'b1) > last_seq))
  `FRP_COVER(cov_replay_nak_mid, nak_replay && active_q)
  `FRP_COVER(cov_replay_num_roll, roll)
  `FRP_COVER(cov_replay_full, store_valid_i && !store_ready_o)
  `FRP_ASSERT_KNOWN(a_active_known, {replay_active_o, retrain_req_o, drained_o})

endmodule
