// =============================================================================
// frp_ob_tracker_rdata.sv : read data gather and R channel
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_rdata
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic contain_i,

    // bursts and entries from the read issue
    input  logic                       burst_valid_i,
    output logic                       burst_ready_o,
    input  rd_burst_t                  burst_i,
    input  logic                       entry_valid_i,
    output logic                       entry_ready_o,
    input  entry_ref_t                 entry_i,
    input  logic                       alloc_i,
    input  logic       [TAG_IDX_W-1:0] alloc_index_i,
    input  logic       [  DWCNT_W-1:0] alloc_dw_count_i,

    // tracker lookup
    output logic      [TAG_IDX_W-1:0] rd_index_o,
    input  logic                      rd_done_i,
    input  axi_resp_e                 rd_resp_i,
    input  logic                      rd_ones_i,
    input  logic                      rd_ordered_i,
    input  logic      [  CHUNK_W-1:0] rd_chunk_head_i,
    input  logic      [          7:0] rd_chunks_i,
    output logic                      rd_taken_o,

    // chunk records, in the ring of walk_vc_o
    output vc_e                  walk_vc_o,
    output logic                 walk_rd_o,
    output logic   [CHUNK_W-1:0] walk_slot_o,
    input  chunk_t               walk_chunk_i,
    input  logic   [CHUNK_W-1:0] walk_next_i,
    output logic                 consume_o,
    output logic   [CHUNK_W-1:0] consume_slot_o,

    // completion ring
    output logic                  ring_rd_o,
    output vc_e                   ring_rd_vc_o,
    output logic [RING_PTR_W-2:0] ring_rd_granule_o,
    input  logic [    BEAT_W-1:0] ring_rd_data_i,

    // AXI read data
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [       VCS-1:0] r_beat_o,

    output logic idle_o
);

  localparam int unsigned META_DEPTH = 8;
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned EMIT_DEPTH = 8;

  typedef enum logic [3:0] {
    W_IDLE,
    W_ENTRY,
    W_WAIT,
    W_FETCH,
    W_LOAD,
    W_STEP,
    W_DISCARD,
    W_SKIP,
    W_ERRLINES,
    W_MOVE,
    W_ROTATE
  } walk_e;

  typedef struct packed {
    logic              valid;
    logic              ring;
    logic              ones;
    logic              err;
    logic              close;
    axi_resp_e         resp;
    logic [LANE_W-1:0] lane;
    logic [LANE_W:0]   take;
    logic [1:0]        src_off;
  } step_t;

  typedef struct packed {
    logic      has_data;
    axi_resp_e resp;
  } line_meta_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    vc_e                 vc;
    logic [2:0]          size;
    logic [LINE_W-1:0]   addr;
    logic [7:0]          len;
  } emit_t;

  // ===========================================================================
  // Lists
  // ===========================================================================

  logic                            bl_valid;
  logic                            bl_empty;
  logic                            bl_pop;
  rd_burst_t                       bl_head;
  logic                            el_valid;
  logic                            el_pop;
  entry_ref_t                      el_head;
  logic       [$clog2(TAGS+1)-1:0] entry_count_unused;

  // Entries with the last flag in the issue-order list. While one is there,
  // every entry of the burst at the head of the list has been issued.
  logic [TAG_IDX_W:0] lasts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lasts_q <= '0;
    end else if (clear_i) begin
      lasts_q <= '0;
    end else begin
      lasts_q <= lasts_q + (TAG_IDX_W + 1)'(entry_valid_i && entry_i.last)
                         - (TAG_IDX_W + 1)'(el_pop && el_head.last);
    end
  end

  // ===========================================================================
  // Held lists
  // ===========================================================================

  // The lists keep four words at their outputs, which lets them give one
  // a cycle while containment empties them.
  //
  // A burst whose first entry waits, with another burst behind it, is moved
  // with its entries to the held list of its VC, so that later reads can
  // pass it. A held burst is served when its first entry is ready. A burst
  // of an AXI ID that has a held burst follows it into the same list, which
  // keeps the order of each ID. A held head that is not ready and is the
  // only held burst of its ID goes to the back of its list with its
  // entries, so one read that never completes cannot stop the others.
  localparam int unsigned HELD_W = $clog2(RBURSTS + 1);

  logic       [VCS-1:0] hb_push;
  logic       [VCS-1:0] hb_pop;
  logic       [VCS-1:0] hb_valid;
  logic       [VCS-1:0] hb_empty;
  logic       [VCS-1:0] hb_room;
  rd_burst_t  [VCS-1:0] hb_head;
  rd_burst_t            hb_in;
  logic       [VCS-1:0] he_push;
  logic       [VCS-1:0] he_pop;
  logic       [VCS-1:0] he_valid;
  logic       [VCS-1:0] he_empty;
  logic       [VCS-1:0] he_room;
  entry_ref_t [VCS-1:0] he_head;
  entry_ref_t           he_in;
  logic                 any_held;

  for (genvar held = 0; held < VCS; held++) begin : g_held
    frp_ob_tracker_ramfifo #(
        .WIDTH    ($bits(rd_burst_t)),
        .DEPTH    (RBURSTS),
        .OUT_DEPTH(4)
    ) u_held_bursts (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (hb_push[held]),
        .in_ready_o (hb_room[held]),
        .in_data_i  (hb_in),
        .out_valid_o(hb_valid[held]),
        .out_ready_i(hb_pop[held]),
        .out_data_o (hb_head[held]),
        .empty_o    (hb_empty[held])
    );

    // Twice the entries, so that a list holding every entry still has room
    // to move its head to the back
    frp_ob_tracker_ramfifo #(
        .WIDTH    ($bits(entry_ref_t)),
        .DEPTH    (2 * TAGS),
        .OUT_DEPTH(4)
    ) u_held_entries (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (he_push[held]),
        .in_ready_o (he_room[held]),
        .in_data_i  (he_in),
        .out_valid_o(he_valid[held]),
        .out_ready_i(he_pop[held]),
        .out_data_o (he_head[held]),
        .empty_o    (he_empty[held])
    );
  end

  assign any_held = !(&hb_empty);

  // Bursts in each held list, so that a list of one is not turned round
  logic [VCS-1:0][HELD_W-1:0] hb_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hb_count_q <= '0;
    end else if (clear_i) begin
      hb_count_q <= '0;
    end else begin
      for (int list = 0; list < VCS; list++) begin
        hb_count_q[list] <= hb_count_q[list] + HELD_W'(hb_push[list]) - HELD_W'(hb_pop[list]);
      end
    end
  end

  // Held bursts of each AXI ID and the list that holds them
  logic [(1<<AXI_ID_W)-1:0][HELD_W-1:0] held_count_q;
  logic [(1<<AXI_ID_W)-1:0]             held_list_q;
  logic                                 hb_any_push;
  logic                                 hb_any_pop;
  vc_e                                  hb_push_list;
  logic [AXI_ID_W-1:0]                  hb_pop_id;

  assign hb_any_push  = |hb_push;
  assign hb_any_pop   = |hb_pop;
  assign hb_push_list = hb_push[VC1] ? VC1 : VC0;
  assign hb_pop_id    = hb_pop[VC1] ? hb_head[VC1].id : hb_head[VC0].id;

  frp_ob_tracker_ramfifo #(
      .WIDTH($bits(rd_burst_t)),
      .DEPTH(RBURSTS)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .in_data_i  (burst_i),
      .out_valid_o(bl_valid),
      .out_ready_i(bl_pop),
      .out_data_o (bl_head),
      .empty_o    (bl_empty)
  );

  frp_fifo #(
      .WIDTH($bits(entry_ref_t)),
      .DEPTH(TAGS)
  ) u_entries (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (entry_valid_i),
      .in_ready_o (entry_ready_o),
      .in_data_i  (entry_i),
      .out_valid_o(el_valid),
      .out_ready_i(el_pop),
      .out_data_o (el_head),
      .count_o    (entry_count_unused)
  );

  // Read size of every entry
  logic [TAGS-1:0][DWCNT_W-1:0] dw_count_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      dw_count_q[alloc_index_i] <= alloc_dw_count_i;
    end
  end

  // ===========================================================================
  // Walker state
  // ===========================================================================

  walk_e                                 state_q;
  walk_e                                 state_d;
  rd_burst_t                             burst_q;
  entry_ref_t                            entry_q;
  logic                                  drain_q;
  logic       [              LANE_W-1:0] lane_q;
  logic       [                     8:0] lines_left_q;
  logic       [             DWCNT_W-1:0] dw_left_q;
  logic       [             CHUNK_W-1:0] slot_q;
  logic       [                     7:0] chunks_left_q;
  logic       [          RING_PTR_W-2:0] ck_gran_q;
  logic       [             DWCNT_W-1:0] ck_off_q;
  logic       [             DWCNT_W-1:0] ck_left_q;
  logic                                  dis_pending_q;
  logic                                  force_err_q;
  logic       [             CHUNK_W-1:0] walk_next_q;
  logic                                  src_held_q;
  vc_e                                   src_list_q;
  logic                                  follow_q;
  vc_e                                   follow_list_q;
  vc_e                                   move_list_q;
  logic                                  emitted_q;
  vc_e                                   rotate_list_q;
  axi_resp_e                             skip_resp;
  axi_resp_e                             lines_resp;

  // Output capacity
  logic       [$clog2(META_DEPTH+1)-1:0] meta_count;
  logic       [$clog2(DATA_DEPTH+1)-1:0] data_count;
  logic                                  emit_ready;
  step_t                                 step;
  step_t                                 p1_q;
  step_t                                 p2_q;
  logic       [                     2:0] close_flight;
  logic       [                     2:0] data_flight;
  logic                                  meta_room;
  logic                                  data_room;

  assign close_flight = 3'(p1_q.valid && p1_q.close) + 3'(p2_q.valid && p2_q.close);
  assign data_flight  = 3'(p1_q.valid && p1_q.close && !p1_q.err)
                      + 3'(p2_q.valid && p2_q.close && !p2_q.err);
  assign meta_room = (32'(meta_count) + 32'(close_flight)) < META_DEPTH;
  assign data_room = (32'(data_count) + 32'(data_flight)) < DATA_DEPTH;

  // ===========================================================================
  // Step sizing
  // ===========================================================================

  logic [   LANE_W:0] lane_room;
  logic [   LANE_W:0] src_room;
  logic [DWCNT_W-1:0] take_data;
  logic [DWCNT_W-1:0] take_skip;
  logic               entry_end_data;
  logic               entry_end_skip;
  logic               chunk_end;
  logic               close_data;
  logic               close_skip;
  logic               burst_last;

  assign lane_room  = (LANE_W + 1)'(BEAT_DWS) - (LANE_W + 1)'(lane_q);
  assign src_room   = (LANE_W + 1)'(BEAT_DWS) - (LANE_W + 1)'(ck_off_q[1:0]);
  assign burst_last = entry_q.last;

  // The take is the least of four limits, and each end flag asks whether its
  // own limit is that least. The limits are compared in parallel from flops
  // and the take only selects the least, because the consume, the entry end
  // and the line close feed the ring marks and the walker counts in the
  // same cycle.
  logic [DWCNT_W-1:0] lane_limit;
  logic [DWCNT_W-1:0] src_limit;
  logic               lane_least;

  assign lane_limit     = DWCNT_W'(lane_room);
  assign src_limit      = DWCNT_W'(src_room);
  assign chunk_end      = (ck_left_q <= lane_limit) && (ck_left_q <= src_limit)
                       && (ck_left_q <= dw_left_q);
  assign lane_least     = (lane_limit <= ck_left_q) && (lane_limit <= src_limit)
                       && (lane_limit <= dw_left_q);
  assign entry_end_data = (dw_left_q <= ck_left_q) && (dw_left_q <= lane_limit)
                       && (dw_left_q <= src_limit);
  assign entry_end_skip = (dw_left_q <= lane_limit);

  always_comb begin
    if (chunk_end) begin
      take_data = ck_left_q;
    end else if (lane_least) begin
      take_data = lane_limit;
    end else if (entry_end_data) begin
      take_data = dw_left_q;
    end else begin
      take_data = src_limit;
    end
    take_skip = entry_end_skip ? dw_left_q : lane_limit;
  end

  assign close_data = lane_least || (entry_end_data && burst_last);
  assign close_skip = (lane_limit <= dw_left_q) || (entry_end_skip && burst_last);

  // ===========================================================================
  // Walker
  // ===========================================================================

  logic entry_ok;
  logic emit_push;
  logic emit_ok;

  // Entries of the burst being walked, from the issue-order list or from
  // the held list it was served from
  logic       cur_valid;
  entry_ref_t cur_head;
  logic       cur_pop;

  assign cur_valid = src_held_q ? he_valid[src_list_q] : el_valid;
  assign cur_head  = src_held_q ? he_head[src_list_q] : el_head;

  // ---------------------------------------------------------------------------
  // Held list probe
  // ---------------------------------------------------------------------------

  // In the states that do not look up their own entry, the lookup reads the
  // first entry of a held burst, one list a cycle in turn. The result is
  // registered, and it stands only while that burst stays at the head.
  logic probe_state;
  vc_e  probe_list;
  logic probe_turn_q;
  logic probe_ok_q;
  vc_e  probe_for_q;
  logic probe_fresh_q;

  assign probe_state = (state_q == W_IDLE) || (state_q == W_ENTRY) || (state_q == W_ERRLINES)
                    || (state_q == W_MOVE) || (state_q == W_ROTATE);
  assign probe_list  = (hb_valid[VC1] && (!hb_valid[VC0] || probe_turn_q)) ? VC1 : VC0;

  assign rd_index_o   = probe_state ? he_head[probe_list].index : entry_q.index;
  assign walk_vc_o    = burst_q.vc;
  assign ring_rd_vc_o = burst_q.vc;
  assign entry_ok     = rd_done_i && ((rd_resp_i != AXI_OKAY) || rd_ones_i || rd_ordered_i);
  assign skip_resp    = force_err_q ? AXI_SLVERR : rd_resp_i;
  assign lines_resp   = (burst_q.link || contain_i) ? AXI_SLVERR : burst_q.resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_turn_q  <= 1'b0;
      probe_ok_q    <= 1'b0;
      probe_for_q   <= VC0;
      probe_fresh_q <= 1'b0;
    end else if (clear_i) begin
      probe_turn_q  <= 1'b0;
      probe_ok_q    <= 1'b0;
      probe_for_q   <= VC0;
      probe_fresh_q <= 1'b0;
    end else begin
      probe_turn_q  <= !probe_turn_q;
      probe_ok_q    <= entry_ok;
      probe_for_q   <= probe_list;
      probe_fresh_q <= probe_state && hb_valid[probe_list] && hb_head[probe_list].link
                    && he_valid[probe_list] && !hb_pop[probe_list] && !he_pop[probe_list];
    end
  end

  // ---------------------------------------------------------------------------
  // Burst choice
  // ---------------------------------------------------------------------------

  // A held burst is ready when it has no entries, during containment, or
  // when the probe found its first entry ready. Otherwise the head of the
  // issue-order list is taken, if its ID has nothing held. A burst with
  // entries is taken while something is held only once all its entries
  // have been issued, because one still waiting for ring space must not
  // keep the walker from held reads that free it.
  logic      [VCS-1:0] held_ready;
  logic                pick_held;
  vc_e                 pick_list;
  logic                main_follow;
  vc_e                 main_list;
  logic                pick_main;
  logic                pick_follow;
  logic                take;
  rd_burst_t           take_burst;

  always_comb begin
    for (int list = 0; list < VCS; list++) begin
      held_ready[list] = hb_valid[list] && (!hb_head[list].link || contain_i
                      || (probe_ok_q && probe_fresh_q && (probe_for_q == vc_e'(list))));
    end
  end

  assign pick_held   = |held_ready;
  assign pick_list   = held_ready[VC0] ? VC0 : VC1;
  assign main_follow = (held_count_q[bl_head.id] != '0);
  assign main_list   = vc_e'(held_list_q[bl_head.id]);
  // A burst ending in W_ERRLINES may be draining its own last entry, which
  // is not one of the next burst's
  logic               next_issued;
  logic [TAG_IDX_W:0] lasts_own;

  assign lasts_own   = (TAG_IDX_W + 1)'((state_q == W_ERRLINES) && drain_q && !src_held_q);
  assign next_issued = (lasts_q > lasts_own);
  assign pick_main   = !pick_held && bl_valid
                    && (bl_head.link ? (!any_held || next_issued) : !main_follow);
  assign pick_follow = !pick_held && bl_valid && !bl_head.link && main_follow;
  assign take_burst  = pick_held ? hb_head[pick_list] : bl_head;

  // A burst that follows a held one of its ID is walked to its parking
  // even during containment
  logic take_walk;

  assign take_walk = take_burst.link && (!contain_i || (!pick_held && main_follow));

  // Held head to move to the back of its list
  logic rotate;
  logic rotate_alone;

  assign rotate_alone = (held_count_q[hb_head[probe_for_q].id] == HELD_W'(1));
  assign rotate       = !pick_held && !pick_main && !pick_follow && !contain_i && probe_fresh_q
                     && !probe_ok_q && rotate_alone && (hb_count_q[probe_for_q] > HELD_W'(1));

  // ---------------------------------------------------------------------------
  // Parking
  // ---------------------------------------------------------------------------

  // Only a burst from the issue-order list that has sent nothing to the R
  // side and has all its entries issued can be parked. It is parked when it
  // follows a held burst of its ID, or when its first entry waits while
  // something else could go ahead.
  logic park;
  vc_e  park_list;

  assign park      = (state_q == W_WAIT) && !src_held_q && !emitted_q
                  && (entry_q.last || (lasts_q != '0))
                  && (follow_q || (!entry_ok && !contain_i && (bl_valid || any_held)));
  assign park_list = follow_q ? follow_list_q : burst_q.vc;

  // Ends of W_ROTATE and W_ERRLINES
  logic rotate_done;
  logic lines_done;

  assign rotate_done = he_valid[rotate_list_q] && he_head[rotate_list_q].last;
  assign lines_done  = ((lines_left_q == '0) || ((lines_left_q == 9'd1) && meta_room && emit_ok))
                    && (!drain_q || (cur_valid && cur_head.last));

  // ---------------------------------------------------------------------------
  // Held counts
  // ---------------------------------------------------------------------------

  // The counts are updated from the three events that change them, each
  // decoded per ID, and not from the list pushes and pops. A rotation pops
  // and pushes the same ID, so it is left out. This keeps the count lookups
  // of the burst choice and the adder off the path into the counts.
  logic held_follow;
  logic held_take;

  assign held_follow = (state_q == W_IDLE) && !pick_held && bl_valid && !bl_head.link;
  assign held_take   = pick_held && ((state_q == W_IDLE) || ((state_q == W_ROTATE) && rotate_done)
                                  || ((state_q == W_ERRLINES) && lines_done));

  for (genvar id = 0; id < (1 << AXI_ID_W); id++) begin : g_held_id
    logic              push_hit;
    logic              pop_hit;
    logic              count_up;
    logic              count_down;
    logic [HELD_W-1:0] count_inc;
    logic [HELD_W-1:0] count_dec;
    logic [HELD_W-1:0] count_d;

    assign push_hit = hb_any_push && (hb_in.id == AXI_ID_W'(id));
    assign pop_hit  = hb_any_pop && (hb_pop_id == AXI_ID_W'(id));

    // A burst follows only onto an ID with a held burst, which each ID
    // reads from its own count rather than through main_follow
    assign count_up   = (held_follow && (bl_head.id == AXI_ID_W'(id)) && (held_count_q[id] != '0))
                     || (park && (burst_q.id == AXI_ID_W'(id)));
    assign count_down = held_take && (held_ready[VC0] ? (hb_head[VC0].id == AXI_ID_W'(id))
                                                      : (hb_head[VC1].id == AXI_ID_W'(id)));
    assign count_inc  = held_count_q[id] + 1'b1;
    assign count_dec  = held_count_q[id] - 1'b1;

    always_comb begin
      count_d = held_count_q[id];
      if (count_up && !count_down) begin
        count_d = count_inc;
      end else if (count_down && !count_up) begin
        count_d = count_dec;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_count_q[id] <= '0;
        held_list_q[id]  <= 1'b0;
      end else if (clear_i) begin
        held_count_q[id] <= '0;
        held_list_q[id]  <= 1'b0;
      end else begin
        held_count_q[id] <= count_d;
        if (push_hit) begin
          held_list_q[id] <= hb_push_list;
        end
      end
    end

    `FRP_ASSERT(a_held_count_step,
                count_d == (held_count_q[id] + HELD_W'(push_hit) - HELD_W'(pop_hit)))
  end

  always_comb begin
    state_d           = state_q;
    step              = '0;
    take              = 1'b0;
    bl_pop            = 1'b0;
    el_pop            = 1'b0;
    cur_pop           = 1'b0;
    hb_push           = '0;
    hb_pop            = '0;
    hb_in             = burst_q;
    he_push           = '0;
    he_pop            = '0;
    he_in             = entry_q;
    rd_taken_o        = 1'b0;
    walk_rd_o         = 1'b0;
    walk_slot_o       = slot_q;
    consume_o         = 1'b0;
    consume_slot_o    = slot_q;
    ring_rd_o         = 1'b0;
    ring_rd_granule_o = ck_gran_q + (RING_PTR_W - 1)'(ck_off_q >> 2);

    unique case (state_q)
      W_IDLE: begin
        if (pick_held || pick_main) begin
          take    = 1'b1;
          state_d = take_walk ? W_ENTRY : W_ERRLINES;
        end else if (pick_follow) begin
          bl_pop             = 1'b1;
          hb_in              = bl_head;
          hb_push[main_list] = 1'b1;
        end else if (rotate) begin
          hb_in                = hb_head[probe_for_q];
          hb_pop[probe_for_q]  = 1'b1;
          hb_push[probe_for_q] = 1'b1;
          state_d              = W_ROTATE;
        end
      end

      W_ROTATE: begin
        if (he_valid[rotate_list_q]) begin
          he_in                  = he_head[rotate_list_q];
          he_pop[rotate_list_q]  = 1'b1;
          he_push[rotate_list_q] = 1'b1;
          if (rotate_done) begin
            state_d = W_IDLE;
            if (pick_held || pick_main) begin
              take    = 1'b1;
              state_d = take_walk ? W_ENTRY : W_ERRLINES;
            end
          end
        end
      end

      W_ENTRY: begin
        if (contain_i && !follow_q) begin
          state_d = W_ERRLINES;
        end else if (cur_valid) begin
          cur_pop = 1'b1;
          state_d = (cur_head.cut && !follow_q) ? W_ERRLINES : W_WAIT;
        end
      end

      W_WAIT: begin
        if (park) begin
          hb_push[park_list] = 1'b1;
          he_push[park_list] = 1'b1;
          state_d            = entry_q.last ? W_IDLE : W_MOVE;
        end else if (contain_i) begin
          state_d = W_ERRLINES;
        end else if (entry_ok) begin
          if (rd_resp_i != AXI_OKAY) begin
            state_d = (rd_chunks_i != '0) ? W_DISCARD : W_SKIP;
          end else if (rd_ones_i || (rd_chunks_i == '0)) begin
            state_d = W_SKIP;
          end else begin
            state_d = W_FETCH;
          end
        end
      end

      W_MOVE: begin
        if (el_valid) begin
          el_pop               = 1'b1;
          he_in                = el_head;
          he_push[move_list_q] = 1'b1;
          if (el_head.last) begin
            state_d = W_IDLE;
          end
        end
      end

      W_FETCH: begin
        walk_rd_o = 1'b1;
        state_d   = contain_i ? W_ERRLINES : W_LOAD;
      end

      W_LOAD: begin
        state_d = contain_i ? W_ERRLINES : W_STEP;
      end

      W_STEP: begin
        if (contain_i) begin
          state_d = W_ERRLINES;
        end else if (meta_room && data_room && emit_ok) begin
          step.valid   = 1'b1;
          step.ring    = 1'b1;
          step.close   = close_data;
          step.lane    = lane_q;
          step.take    = (LANE_W + 1)'(take_data);
          step.src_off = ck_off_q[1:0];
          ring_rd_o    = 1'b1;
          if (chunk_end) begin
            consume_o = 1'b1;
          end
          if (entry_end_data) begin
            rd_taken_o = 1'b1;
            state_d    = burst_last ? W_IDLE : W_ENTRY;
          end else if (chunk_end) begin
            state_d = (chunks_left_q != '0) ? W_FETCH : W_SKIP;
          end
        end
      end

      W_DISCARD: begin
        if (contain_i) begin
          state_d = W_ERRLINES;
        end else begin
          walk_rd_o   = (chunks_left_q != '0);
          walk_slot_o = dis_pending_q ? walk_next_i : slot_q;
          if (dis_pending_q) begin
            consume_o = 1'b1;
          end
          if (chunks_left_q == '0 && dis_pending_q) begin
            state_d = W_SKIP;
          end
        end
      end

      W_SKIP: begin
        if (contain_i) begin
          state_d = W_ERRLINES;
        end else if (meta_room && (data_room || (skip_resp != AXI_OKAY)) && emit_ok) begin
          step.valid = 1'b1;
          step.ones  = rd_ones_i;
          step.err   = (skip_resp != AXI_OKAY);
          step.resp  = skip_resp;
          step.close = close_skip;
          step.lane  = lane_q;
          step.take  = (LANE_W + 1)'(take_skip);
          if (entry_end_skip) begin
            rd_taken_o = 1'b1;
            state_d    = burst_last ? W_IDLE : W_ENTRY;
          end
        end
      end

      W_ERRLINES: begin
        if (drain_q && cur_valid) begin
          cur_pop = 1'b1;
        end
        if ((lines_left_q != '0) && meta_room && emit_ok) begin
          step.valid = 1'b1;
          step.err   = 1'b1;
          step.resp  = lines_resp;
          step.close = 1'b1;
        end
        // The next burst starts in the same cycle to keep one line a cycle
        if (lines_done) begin
          state_d = W_IDLE;
          if (pick_held || pick_main) begin
            take    = 1'b1;
            state_d = take_walk ? W_ENTRY : W_ERRLINES;
          end
        end
      end

      default: state_d = W_IDLE;
    endcase

    // The burst taken leaves its list
    if (take) begin
      bl_pop            = !pick_held;
      hb_pop[pick_list] = pick_held;
    end
    if (cur_pop) begin
      el_pop              = !src_held_q;
      he_pop[src_list_q]  = src_held_q;
    end
  end

  // The R side record of a burst is queued with its first line, so a burst
  // that is parked has none
  assign emit_ok   = emitted_q || emit_ready;
  assign emit_push = step.valid && !emitted_q;

  // Walker registers
  logic [DWCNT_W-1:0] take_now;

  assign take_now = step.ring ? take_data : take_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= W_IDLE;
      drain_q       <= 1'b0;
      lines_left_q  <= '0;
      lane_q        <= '0;
      dw_left_q     <= '0;
      chunks_left_q <= '0;
      dis_pending_q <= 1'b0;
      force_err_q   <= 1'b0;
      entry_q       <= '0;
      src_held_q    <= 1'b0;
      src_list_q    <= VC0;
      follow_q      <= 1'b0;
      follow_list_q <= VC0;
      move_list_q   <= VC0;
      rotate_list_q <= VC0;
      emitted_q     <= 1'b0;
    end else if (clear_i) begin
      state_q       <= W_IDLE;
      drain_q       <= 1'b0;
      lines_left_q  <= '0;
      lane_q        <= '0;
      dw_left_q     <= '0;
      chunks_left_q <= '0;
      dis_pending_q <= 1'b0;
      force_err_q   <= 1'b0;
      entry_q       <= '0;
      src_held_q    <= 1'b0;
      src_list_q    <= VC0;
      follow_q      <= 1'b0;
      follow_list_q <= VC0;
      move_list_q   <= VC0;
      rotate_list_q <= VC0;
      emitted_q     <= 1'b0;
    end else begin
      state_q <= state_d;

      if (take) begin
        lines_left_q <= take_burst.lines;
        lane_q       <= take_burst.addr[LINE_W-1:2];
        drain_q      <= take_burst.link;
      end else if (step.valid) begin
        if (step.close) begin
          lines_left_q <= lines_left_q - 1'b1;
        end
        lane_q <= lane_q + LANE_W'(take_now);
      end

      if (cur_pop) begin
        entry_q <= cur_head;
        if (cur_head.last && !take) begin
          drain_q <= 1'b0;
        end
      end

      if ((state_q == W_ENTRY) && cur_pop) begin
        dw_left_q <= dw_count_q[cur_head.index];
      end else if (step.valid && ((state_q == W_STEP) || (state_q == W_SKIP))) begin
        dw_left_q <= dw_left_q - take_now;
      end

      // A chunk list shorter than the entry leaves DWs with no data
      if (state_q == W_WAIT) begin
        force_err_q <= 1'b0;
      end else if ((state_q == W_STEP) && step.valid && chunk_end && !entry_end_data
                   && (chunks_left_q == '0)) begin
        force_err_q <= 1'b1;
      end

      if ((state_q == W_WAIT) && entry_ok) begin
        chunks_left_q <= rd_chunks_i;
      end else if ((state_q == W_FETCH) || (state_q == W_DISCARD && walk_rd_o)) begin
        chunks_left_q <= chunks_left_q - 1'b1;
      end

      dis_pending_q <= (state_q == W_DISCARD) && walk_rd_o && !contain_i;

      if (take) begin
        src_held_q    <= pick_held;
        src_list_q    <= pick_list;
        follow_q      <= !pick_held && main_follow;
        follow_list_q <= main_list;
        emitted_q     <= 1'b0;
      end else if (emit_push) begin
        emitted_q <= 1'b1;
      end
      if (park) begin
        move_list_q <= park_list;
      end
      if ((state_q == W_IDLE) && rotate) begin
        rotate_list_q <= probe_for_q;
      end
    end
  end

  // The slot loads without looking at containment, which sends the walker
  // to W_ERRLINES, and every later walk loads it again in W_WAIT
  always_ff @(posedge clk_i) begin
    if ((state_q == W_WAIT) && entry_ok) begin
      slot_q <= rd_chunk_head_i;
    end else if ((state_q == W_STEP) && meta_room && data_room && chunk_end) begin
      slot_q <= walk_next_q;
    end else if ((state_q == W_DISCARD) && (chunks_left_q != '0) && dis_pending_q) begin
      slot_q <= walk_next_i;
    end

    if (state_q == W_LOAD) begin
      ck_gran_q   <= walk_chunk_i.granule;
      ck_left_q   <= walk_chunk_i.dw_count;
      ck_off_q    <= '0;
      walk_next_q <= walk_next_i;
    end else if ((state_q == W_STEP) && step.valid) begin
      ck_left_q <= ck_left_q - take_data;
      ck_off_q  <= ck_off_q + take_data;
    end
  end

  // ===========================================================================
  // Ring read pipeline and line assembly
  // ===========================================================================

  logic       [  BEAT_W-1:0] line_q;
  logic                      line_err_q;
  logic       [2*BEAT_W-1:0] rot_wide;
  logic       [  BEAT_W-1:0] rotated;
  logic       [  LANE_W-1:0] shift;
  logic       [BEAT_DWS-1:0] dw_mask;
  logic       [  BEAT_W-1:0] line_d;
  logic                      line_push;
  line_meta_t                line_meta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q <= '0;
      p2_q <= '0;
    end else if (clear_i) begin
      p1_q <= '0;
      p2_q <= '0;
    end else begin
      p1_q <= step;
      p2_q <= p1_q;
    end
  end

  // Chunk DW src_off+j lands on lane lane+j
  assign shift    = p2_q.lane - LANE_W'(p2_q.src_off);
  assign rot_wide = {ring_rd_data_i, ring_rd_data_i} << (32'(shift) * DW_W);
  assign rotated  = rot_wide[2*BEAT_W-1:BEAT_W];

  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      dw_mask[dw] = (dw >= 32'(p2_q.lane)) && (dw < 32'(p2_q.lane) + 32'(p2_q.take));
    end
    line_d = line_q;
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      if (p2_q.valid && dw_mask[dw] && p2_q.ring) begin
        line_d[dw*DW_W+:DW_W] = rotated[dw*DW_W+:DW_W];
      end else if (p2_q.valid && dw_mask[dw] && p2_q.ones) begin
        line_d[dw*DW_W+:DW_W] = '1;
      end
    end
  end

  // A line takes the response of its last error step
  axi_resp_e line_resp_q;

  assign line_push          = p2_q.valid && p2_q.close;
  assign line_meta.has_data = !(line_err_q || p2_q.err);
  assign line_meta.resp     = p2_q.err ? p2_q.resp : (line_err_q ? line_resp_q : AXI_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_err_q  <= 1'b0;
      line_resp_q <= AXI_OKAY;
    end else if (clear_i) begin
      line_err_q  <= 1'b0;
      line_resp_q <= AXI_OKAY;
    end else if (p2_q.valid) begin
      line_err_q <= !p2_q.close && (line_err_q || p2_q.err);
      if (p2_q.err) begin
        line_resp_q <= p2_q.resp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_q.valid) begin
      line_q <= line_d;
    end
    if (take) begin
      burst_q <= take_burst;
    end
  end

  // ===========================================================================
  // Line FIFOs
  // ===========================================================================

  logic                    meta_ready;
  logic                    data_ready;
  logic                    meta_valid;
  logic                    meta_pop;
  line_meta_t              meta_head;
  logic                    data_valid;
  logic                    data_pop;
  logic       [BEAT_W-1:0] data_head;

  frp_fifo #(
      .WIDTH($bits(line_meta_t)),
      .DEPTH(META_DEPTH)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (line_push),
      .in_ready_o (meta_ready),
      .in_data_i  (line_meta),
      .out_valid_o(meta_valid),
      .out_ready_i(meta_pop),
      .out_data_o (meta_head),
      .count_o    (meta_count)
  );

  frp_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (line_push && line_meta.has_data),
      .in_ready_o (data_ready),
      .in_data_i  (line_d),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_head),
      .count_o    (data_count)
  );

  // ===========================================================================
  // Beat emitter
  // ===========================================================================

  logic  [$clog2(EMIT_DEPTH+1)-1:0] emit_count_unused;
  logic                             em_valid;
  logic                             em_pop;
  emit_t                            em_head;
  emit_t                            em_in;
  logic                             em_first_q;
  logic  [              LINE_W-1:0] beat_addr_q;
  logic  [                     7:0] beats_left_q;
  logic  [              LINE_W-1:0] beat_addr;
  logic  [                     7:0] beats_left;
  logic  [              LINE_W-1:0] beat_base;
  logic  [                LINE_W:0] next_addr;
  logic                             beat_go;
  logic                             line_cross;

  assign em_in.id   = burst_q.id;
  assign em_in.vc   = burst_q.vc;
  assign em_in.size = burst_q.size;
  assign em_in.addr = burst_q.addr;
  assign em_in.len  = burst_q.len;

  frp_fifo #(
      .WIDTH($bits(emit_t)),
      .DEPTH(EMIT_DEPTH)
  ) u_emit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (emit_push),
      .in_ready_o (emit_ready),
      .in_data_i  (em_in),
      .out_valid_o(em_valid),
      .out_ready_i(em_pop),
      .out_data_o (em_head),
      .count_o    (emit_count_unused)
  );

  assign beat_addr    = em_first_q ? em_head.addr : beat_addr_q;
  assign beats_left   = em_first_q ? em_head.len : beats_left_q;
  assign beat_base    = beat_addr & ~LINE_W'((1 << em_head.size) - 1);
  assign next_addr    = {1'b0, beat_base} + ((LINE_W + 1)'(1) << em_head.size);
  assign line_cross   = next_addr[LINE_W] || (beats_left == '0);

  assign s_axi_rvalid = em_valid && meta_valid && (data_valid || !meta_head.has_data);
  assign s_axi_rid    = em_head.id;
  // An error line has no data FIFO word, and the head there may be written
  // by a later read while the beat waits, so error beats give zero
  assign s_axi_rdata  = meta_head.has_data ? data_head : '0;
  assign s_axi_rresp  = meta_head.resp;
  assign s_axi_rlast  = (beats_left == '0);
  assign beat_go      = s_axi_rvalid && s_axi_rready;
  assign r_beat_o[VC0] = beat_go && (em_head.vc == VC0);
  assign r_beat_o[VC1] = beat_go && (em_head.vc == VC1);
  assign meta_pop     = beat_go && line_cross;
  assign data_pop     = meta_pop && meta_head.has_data;
  assign em_pop       = beat_go && s_axi_rlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      em_first_q   <= 1'b1;
      beat_addr_q  <= '0;
      beats_left_q <= '0;
    end else if (clear_i) begin
      em_first_q   <= 1'b1;
      beat_addr_q  <= '0;
      beats_left_q <= '0;
    end else if (beat_go) begin
      em_first_q   <= s_axi_rlast;
      beat_addr_q  <= next_addr[LINE_W-1:0];
      beats_left_q <= beats_left - 1'b1;
    end
  end

  logic fields_unused;

  assign fields_unused = ^{rot_wide[BEAT_W-1:0], entry_q.cut, burst_q.lines, hb_room, he_room};

  assign idle_o = (state_q == W_IDLE) && bl_empty && !el_valid && (&hb_empty) && (&he_empty)
               && !em_valid && !meta_valid && !p1_q.valid && !p2_q.valid;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_r_hs, s_axi_rvalid, s_axi_rready,
                        {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  `FRP_ASSERT(a_meta_no_overflow, line_push |-> meta_ready)
  `FRP_ASSERT(a_data_no_overflow, (line_push && line_meta.has_data) |-> data_ready)
  `FRP_ASSERT(a_line_data_order, (meta_valid && meta_head.has_data) |-> data_valid)
  `FRP_ASSERT(a_step_in_line, step.valid |-> ((32'(step.lane) + 32'(step.take)) <= BEAT_DWS))
  `FRP_ASSERT(a_lines_match, (s_axi_rvalid && s_axi_rlast) |-> meta_valid)
  `FRP_ASSERT(a_held_burst_room, (hb_push & ~hb_room) == '0)
  `FRP_ASSERT(a_held_entry_room, (he_push & ~he_room) == '0)
  `FRP_ASSERT(a_one_held_push, $onehot0(hb_push) && $onehot0(hb_pop))
  `FRP_ASSERT(a_held_count, (hb_empty[VC0] == (hb_count_q[VC0] == '0))
              && (hb_empty[VC1] == (hb_count_q[VC1] == '0)))
  `FRP_ASSERT(a_rotate_alone, ((state_q == W_IDLE) && rotate) |-> hb_head[probe_for_q].link)
  `FRP_ASSERT(a_emit_before_end, (rd_taken_o && burst_last) |-> (emitted_q || emit_push))
  `FRP_ASSERT(a_park_first, park |-> !emitted_q)
  `FRP_ASSERT(a_follow_held, (take && !pick_held && main_follow) |-> bl_head.link)
  `FRP_ASSERT(a_held_take, held_take == (take && pick_held))
  `FRP_ASSERT(a_held_known, !$isunknown({hb_push, hb_pop, he_push, he_pop}))

  `FRP_COVER(cov_read_parked, park && !follow_q)
  `FRP_COVER(cov_read_follows, park && follow_q)
  `FRP_COVER(cov_error_follows, pick_follow && (state_q == W_IDLE))
  `FRP_COVER(cov_held_served, take && pick_held && hb_head[pick_list].link && !contain_i)
  `FRP_COVER(cov_held_rotated, (state_q == W_IDLE) && rotate)
  `FRP_COVER(cov_pass_held, take && !pick_held && any_held && bl_head.link && !contain_i)

`ifdef FRP_ASSERT_ON
  // Per-ID order of R bursts. The length and start of the last eight bursts
  // taken on each ID are kept, and every burst that ends on R must be the
  // oldest of its ID.
  localparam int unsigned ORDER_KEEP = 8;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  typedef struct packed {
    logic [7:0]        len;
    logic [LINE_W-1:0] addr;
  } order_t;

  order_t [IDS-1:0][ORDER_KEEP-1:0] order_q;
  logic   [IDS-1:0][HELD_W:0]       order_in_q;
  logic   [IDS-1:0][HELD_W:0]       order_out_q;
  order_t                           order_oldest;
  logic   [HELD_W:0]                order_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_in_q  <= '0;
      order_out_q <= '0;
    end else if (clear_i) begin
      order_in_q  <= '0;
      order_out_q <= '0;
    end else begin
      if (burst_valid_i && burst_ready_o) begin
        order_q[burst_i.id][order_in_q[burst_i.id][2:0]] <= '{len: burst_i.len, addr: burst_i.addr};
        order_in_q[burst_i.id] <= order_in_q[burst_i.id] + 1'b1;
      end
      if (em_pop) begin
        order_out_q[em_head.id] <= order_out_q[em_head.id] + 1'b1;
      end
    end
  end

  assign order_oldest = order_q[em_head.id][order_out_q[em_head.id][2:0]];
  assign order_ahead  = order_in_q[em_head.id] - order_out_q[em_head.id];

  `FRP_ASSERT(a_r_id_order, (em_pop && (32'(order_ahead) <= ORDER_KEEP))
              |-> ((order_oldest.len == em_head.len) && (order_oldest.addr == em_head.addr)))
  `FRP_ASSERT(a_r_id_some, em_pop |-> (order_ahead != '0))

  // Step sizes as a chain of limits
  logic [DWCNT_W-1:0] check_take;

  always_comb begin
    check_take = ck_left_q;
    if (check_take > lane_limit) begin
      check_take = lane_limit;
    end
    if (check_take > src_limit) begin
      check_take = src_limit;
    end
    if (check_take > dw_left_q) begin
      check_take = dw_left_q;
    end
  end

  `FRP_ASSERT(a_walk_take, (take_data == check_take)
              && (take_skip == ((dw_left_q > lane_limit) ? lane_limit : dw_left_q)))
  `FRP_ASSERT(a_walk_ends, (chunk_end == (check_take == ck_left_q))
              && (entry_end_data == (check_take == dw_left_q))
              && (entry_end_skip == (take_skip == dw_left_q)))
  `FRP_ASSERT(a_walk_close,
              (close_data == ((DWCNT_W'(lane_q) + check_take == DWCNT_W'(BEAT_DWS))
                              || (entry_end_data && burst_last)))
              && (close_skip == ((DWCNT_W'(lane_q) + take_skip == DWCNT_W'(BEAT_DWS))
                                 || (entry_end_skip && burst_last))))
`endif

endmodule
