// =============================================================================
// frp_replay_read.sv : reads stored TLPs back as an aligned stream
// =============================================================================

`include "frp_assert.svh"

module frp_replay_read
  import frp_pkg::*;
#(
    parameter int unsigned PTR_W   = 14,
    parameter int unsigned ROW_W   = 8,
    parameter int unsigned INDEX_W = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // (re)start from the oldest unacknowledged TLP
    input logic             active_i,
    input logic             start_i,
    input logic             stop_i,
    input logic [PTR_W-1:0] start_ptr_i,
    input logic [SEQ_W-1:0] start_seq_i,
    input logic             hold_start_i,

    input logic [ PTR_W-1:0] stored_end_i,
    input logic [ SEQ_W-1:0] next_seq_i,
    input logic [ ROW_W-1:0] write_row_i,
    input logic [BEAT_W-1:0] stage_data_i,
    input logic              pend_valid_i,
    input logic [ ROW_W-1:0] pend_row_i,
    input logic [BEAT_W-1:0] pend_data_i,

    output logic               index_req_o,
    output logic [INDEX_W-1:0] index_addr_o,
    input  logic               index_grant_i,
    input  logic [  PTR_W-1:0] index_end_i,

    output logic              ram_req_o,
    output logic [ ROW_W-1:0] ram_row_o,
    input  logic              ram_grant_i,
    input  logic [BEAT_W-1:0] ram_data_i,

    output logic         replay_valid_o,
    input  logic         replay_ready_i,
    output tx_tlp_beat_t replay_beat_o,

    output logic idle_o,
    output logic boundary_o
);

  localparam int unsigned SLOTS_ROW = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS_ROW);
  localparam int unsigned DESC_N = 4;
  localparam int unsigned DESC_CNT_W = $clog2(DESC_N + 1);
  localparam int unsigned ROWPTR_W = PTR_W - POS_W;

  typedef logic [BEAT_DWS-1:0][DW_W-1:0] beat_dws_t;

  // Each TLP's length is worked out as its end pointer is read, so the
  // realign stage counts down from a register instead of subtracting its
  // read pointer from the end
  typedef struct packed {
    logic [PTR_W-1:0] end_ptr;
    logic [PTR_W-1:0] length;
    logic             one_beat;
  } desc_t;

  logic run;

  // A start or stop takes priority in every register below, so the enables
  // need not see it. Keeping it out takes the Ack compare and the sequence
  // subtract off the fetch and slot count paths. The only effect is a spare
  // index or buffer read in that cycle, whose data is dropped.
  assign run = active_i && !clear_i;

  // ===========================================================================
  // End pointers from the index
  // ===========================================================================

  logic [     SEQ_W-1:0] desc_seq_q;
  logic                  desc_wait_q;
  logic [     PTR_W-1:0] desc_last_q;
  logic                  desc_push;
  logic                  desc_in_ready;
  logic                  desc_valid;
  logic                  desc_pop;
  desc_t                 desc_in;
  desc_t                 desc;
  logic [DESC_CNT_W-1:0] desc_count;
  logic                  desc_flush;

  assign desc_flush = clear_i || start_i || stop_i;
  assign index_req_o = run && (desc_seq_q != next_seq_i)
                    && ((desc_count + DESC_CNT_W'(desc_wait_q)) < DESC_CNT_W'(DESC_N));
  assign index_addr_o = desc_seq_q[INDEX_W-1:0];
  assign desc_push = desc_wait_q && !desc_flush;

  // The TLPs are read in order, so each one starts at the end of the one
  // before, and the first at the start pointer
  assign desc_in.end_ptr  = index_end_i;
  assign desc_in.length   = index_end_i - desc_last_q;
  assign desc_in.one_beat = desc_in.length <= PTR_W'(BEAT_DWS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_seq_q  <= '0;
      desc_wait_q <= 1'b0;
      desc_last_q <= '0;
    end else if (clear_i) begin
      desc_seq_q  <= '0;
      desc_wait_q <= 1'b0;
      desc_last_q <= '0;
    end else if (start_i || stop_i) begin
      desc_seq_q  <= start_seq_i;
      desc_wait_q <= 1'b0;
      desc_last_q <= start_ptr_i;
    end else begin
      desc_wait_q <= index_req_o && index_grant_i;
      if (index_req_o && index_grant_i) begin
        desc_seq_q <= desc_seq_q + 1'b1;
      end
      if (desc_push) begin
        desc_last_q <= index_end_i;
      end
    end
  end

  frp_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_N)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (desc_flush),
      // A flush clears the pointers ahead of a push, so the push need not
      // wait for it. The entry it writes is never read.
      .in_valid_i (desc_wait_q),
      .in_ready_o (desc_in_ready),
      .in_data_i  (desc_in),
      .out_valid_o(desc_valid),
      .out_ready_i(desc_pop),
      .out_data_o (desc),
      .count_o    (desc_count)
  );

  // ===========================================================================
  // Row fetch
  // ===========================================================================

  logic [   SLOT_W-1:0]             head_slot_q;
  logic [SLOTS_ROW-1:0][BEAT_W-1:0] slot_q;
  logic [SLOTS_ROW-1:0]             slot_valid_q;
  logic [     SLOT_W:0]             slots_used_q;
  logic [   SLOT_W-1:0]             fill_slot_q;
  logic [ ROWPTR_W-1:0]             fetch_row_q;
  logic                             read_wait_q;
  logic [   SLOT_W-1:0]             read_slot_q;
  logic                             live_q;
  logic [   SLOT_W-1:0]             live_slot_q;
  logic [    ROW_W-1:0]             live_row_q;

  logic [    PTR_W-1:0]             fetch_gap;
  logic                             fetch_due;
  logic                             fetch_stage;
  logic                             fetch_blocked;
  logic                             fetch_go;
  logic                             fetch_fire;
  logic                             retire;
  logic                             live_stage;
  logic                             live_pend;

  // A row is due while it still holds DWs of complete stored TLPs
  assign fetch_gap = stored_end_i - {fetch_row_q, POS_W'(0)};
  assign fetch_due = (fetch_gap != '0) && ((fetch_gap - 1'b1) < PTR_W'(REPLAY_BYTES / 4));
  assign fetch_stage = fetch_row_q[ROW_W-1:0] == write_row_i;
  assign fetch_blocked = pend_valid_i && (fetch_row_q[ROW_W-1:0] == pend_row_i);
  assign fetch_go = run && fetch_due && (slots_used_q < (SLOT_W + 1)'(SLOTS_ROW)) && !fetch_blocked;
  assign ram_req_o = fetch_go && !fetch_stage;
  assign ram_row_o = fetch_row_q[ROW_W-1:0];

  assign fetch_fire = fetch_go && (fetch_stage || ram_grant_i);

  // A row copied from the staging register can still gain TLPs, for one the
  // transmit data link stores while the replay runs. Its slot follows the
  // staging register, then takes the whole row from the write register.
  assign live_stage = live_q && (live_row_q == write_row_i);
  assign live_pend = live_q && !live_stage && pend_valid_i && (live_row_q == pend_row_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slots_used_q <= '0;
      fill_slot_q  <= '0;
      fetch_row_q  <= '0;
      read_wait_q  <= 1'b0;
      read_slot_q  <= '0;
      live_q       <= 1'b0;
      live_slot_q  <= '0;
      live_row_q   <= '0;
    end else if (clear_i) begin
      slot_valid_q <= '0;
      slots_used_q <= '0;
      fill_slot_q  <= '0;
      fetch_row_q  <= '0;
      read_wait_q  <= 1'b0;
      read_slot_q  <= '0;
      live_q       <= 1'b0;
      live_slot_q  <= '0;
      live_row_q   <= '0;
    end else if (start_i || stop_i) begin
      slot_valid_q <= '0;
      slots_used_q <= '0;
      fill_slot_q  <= '0;
      fetch_row_q  <= start_ptr_i[PTR_W-1:POS_W];
      read_wait_q  <= 1'b0;
      read_slot_q  <= '0;
      live_q       <= 1'b0;
    end else begin
      read_wait_q <= fetch_fire && !fetch_stage;

      // Staged row copy
      if (fetch_fire && fetch_stage) begin
        live_q      <= 1'b1;
        live_slot_q <= fill_slot_q;
        live_row_q  <= fetch_row_q[ROW_W-1:0];
      end else if (!live_stage) begin
        live_q <= 1'b0;
      end

      if (fetch_fire) begin
        fetch_row_q <= fetch_row_q + 1'b1;
        fill_slot_q <= fill_slot_q + 1'b1;
        read_slot_q <= fill_slot_q;
        if (fetch_stage) begin
          slot_valid_q[fill_slot_q] <= 1'b1;
        end
      end
      if (read_wait_q) begin
        slot_valid_q[read_slot_q] <= 1'b1;
      end
      if (retire) begin
        slot_valid_q[head_slot_q] <= 1'b0;
      end
      slots_used_q <= slots_used_q + (SLOT_W + 1)'(fetch_fire) - (SLOT_W + 1)'(retire);
    end
  end

  // Slot data
  always_ff @(posedge clk_i) begin
    if (fetch_fire && fetch_stage) begin
      slot_q[fill_slot_q] <= stage_data_i;
    end
    if (read_wait_q) begin
      slot_q[read_slot_q] <= ram_data_i;
    end
    if (live_stage) begin
      slot_q[live_slot_q] <= stage_data_i;
    end else if (live_pend) begin
      slot_q[live_slot_q] <= pend_data_i;
    end
  end

  // ===========================================================================
  // Realign
  // ===========================================================================

  logic      [ PTR_W-1:0] read_ptr_q;
  logic                   at_start_q;
  logic      [ PTR_W-1:0] remain_q;
  logic                   remain_short_q;
  logic      [ PTR_W-1:0] remain;
  logic      [ PTR_W-1:0] remain_after;
  logic                   last_beat;
  logic      [   POS_W:0] take;
  logic      [ POS_W-1:0] offset;
  logic      [ POS_W+1:0] reach;
  logic                   two_rows;
  logic                   rows_ready;
  logic                   out_free;
  logic                   advance;
  logic      [SLOT_W-1:0] next_slot;
  beat_dws_t              low_row;
  beat_dws_t              high_row;
  beat_dws_t              aligned;

  logic                   out_valid_q;
  logic                   out_sop_q;
  logic                   out_eop_q;
  logic      [ POS_W-1:0] out_pos_q;
  logic      [BEAT_W-1:0] out_data_q;

  // DWs of the current TLP from the read pointer on
  assign remain       = at_start_q ? desc.length : remain_q;
  assign last_beat    = at_start_q ? desc.one_beat : remain_short_q;
  assign remain_after = remain - PTR_W'(BEAT_DWS);
  assign take       = last_beat ? remain[POS_W:0] : (POS_W + 1)'(BEAT_DWS);
  assign offset     = read_ptr_q[POS_W-1:0];
  assign reach      = (POS_W + 2)'(offset) + (POS_W + 2)'(take);
  assign two_rows   = reach > (POS_W + 2)'(BEAT_DWS);
  assign next_slot  = head_slot_q + 1'b1;
  assign rows_ready = slot_valid_q[head_slot_q] && (!two_rows || slot_valid_q[next_slot]);
  assign out_free   = !out_valid_q || replay_ready_i;
  // A pending restart lets the TLP in progress finish but starts no other
  assign advance    = run && desc_valid && rows_ready && out_free && !(hold_start_i && at_start_q);
  assign retire     = advance && (reach >= (POS_W + 2)'(BEAT_DWS));
  assign desc_pop   = advance && last_beat;

  assign low_row    = slot_q[head_slot_q];
  assign high_row   = slot_q[next_slot];

  // Funnel shift across the head row and the one after it
  always_comb begin
    logic [2*BEAT_W-1:0] both;
    both    = {high_row, low_row};
    aligned = beat_dws_t'(both >> (offset * DW_W));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_slot_q    <= '0;
      read_ptr_q     <= '0;
      at_start_q     <= 1'b1;
      remain_q       <= '0;
      remain_short_q <= 1'b0;
      out_valid_q    <= 1'b0;
      out_sop_q      <= 1'b0;
      out_eop_q      <= 1'b0;
      out_pos_q      <= '0;
    end else if (clear_i) begin
      head_slot_q    <= '0;
      read_ptr_q     <= '0;
      at_start_q     <= 1'b1;
      remain_q       <= '0;
      remain_short_q <= 1'b0;
      out_valid_q    <= 1'b0;
      out_sop_q      <= 1'b0;
      out_eop_q      <= 1'b0;
      out_pos_q      <= '0;
    end else if (start_i || stop_i) begin
      head_slot_q <= '0;
      read_ptr_q  <= start_ptr_i;
      at_start_q  <= 1'b1;
      out_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= advance;
      end
      if (advance) begin
        read_ptr_q     <= read_ptr_q + PTR_W'(take);
        remain_q       <= remain_after;
        remain_short_q <= remain_after <= PTR_W'(BEAT_DWS);
        at_start_q     <= last_beat;
        out_sop_q      <= at_start_q;
        out_eop_q      <= last_beat;
        out_pos_q      <= last_beat ? POS_W'(take - 1'b1) : POS_W'(BEAT_DWS - 1);
      end
      if (retire) begin
        head_slot_q <= next_slot;
      end
    end
  end

  // The data register loads whenever the output is free, which keeps the
  // late advance decision off the enable of its 1,024 flops. Data loaded
  // without advance is never valid.
  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= aligned;
    end
  end

  assign replay_valid_o = out_valid_q;
  assign replay_beat_o.data = out_data_q;
  assign replay_beat_o.sop = out_sop_q;
  assign replay_beat_o.eop = out_eop_q;
  assign replay_beat_o.eop_pos = out_pos_q;

  // Nothing left to send: every complete TLP read and handed over
  assign idle_o     = (desc_seq_q == next_seq_i) && !desc_wait_q && !desc_valid && at_start_q
                   && !out_valid_q;
  assign boundary_o = at_start_q && !out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_replay_hold, replay_valid_o, replay_ready_i, replay_beat_o, clk_i,
                        rst_ni && !clear_i && !start_i && !stop_i)
  `FRP_ASSERT(a_desc_room, desc_push |-> desc_in_ready)
  `FRP_ASSERT(a_slots_range, slots_used_q <= (SLOT_W + 1)'(SLOTS_ROW))
  `FRP_ASSERT(a_tlp_length, (advance && at_start_q) |-> (remain > PTR_W'(2)))
  `FRP_ASSERT(a_remain_same, desc_valid |-> (remain == desc.end_ptr - read_ptr_q))
  `FRP_ASSERT(a_last_beat_same, desc_valid |-> (last_beat == (remain <= PTR_W'(BEAT_DWS))))
  `FRP_ASSERT(a_slot_free, (fetch_fire && fetch_stage) |-> !slot_valid_q[fill_slot_q])
  // A staged row leaves the staging register only through the write register
  `FRP_ASSERT(a_live_to_pend, (live_q && !live_stage) |-> live_pend)
  `FRP_ASSERT(a_live_held, live_q |-> slot_valid_q[live_slot_q])
  `FRP_ASSERT(a_live_one_writer, live_q |-> !(read_wait_q && (read_slot_q == live_slot_q)))
  `FRP_ASSERT_KNOWN(a_replay_valid_known, replay_valid_o)
  `FRP_ASSERT_KNOWN(
      a_replay_ctrl_known,
      replay_valid_o ? {replay_beat_o.sop, replay_beat_o.eop, replay_beat_o.eop_pos} : '0)

endmodule
