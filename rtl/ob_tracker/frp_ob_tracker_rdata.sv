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
    input  vc_cfg_t                    vc_cfg_i,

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
    W_MOVE
  } walk_e;

  typedef struct packed {
    logic              valid;
    logic              ring;
    logic              ones;
    logic              err;
    logic              close;
    logic              brk;
    axi_resp_e         resp;
    logic [LANE_W-1:0] lane;
    logic [LANE_W:0]   take;
    logic [1:0]        src_off;
  } step_t;

  typedef struct packed {
    logic      has_data;
    logic      brk;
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
  // Held reads
  // ===========================================================================

  // A burst that waits for an entry while something else could go ahead is
  // moved into a held slot, and its entries are linked behind it by tracker
  // index. Before its first line it joins the tail of its ID's list, or
  // goes back to the head if it was picked from there. After it has sent
  // lines it is set aside at a line boundary, with the rest of the burst as
  // a record of its own, at the head of that list. The held
  // bursts of each AXI ID thus stay in request order. Only the head of a
  // list can be picked, and any ID whose head is ready can be picked,
  // whatever waits elsewhere.
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned HELD_SLOTS = RBURSTS;
  localparam int unsigned SLOT_W = $clog2(HELD_SLOTS);
  localparam int unsigned STAGE_DEPTH = 4;

  typedef struct packed {
    rd_burst_t            burst;
    logic [TAG_IDX_W-1:0] first;
  } held_t;

  typedef enum logic [2:0] {
    P_IDLE,
    P_READ,
    P_DATA,
    P_LOOK,
    P_SET
  } probe_e;

  // Lowest set bit of a vector as a tree of pairs
  function automatic logic [SLOT_W:0] frp_lowest(input logic [HELD_SLOTS-1:0] bits);
    logic [HELD_SLOTS-1:0]             found;
    logic [HELD_SLOTS-1:0][SLOT_W-1:0] index;
    found = bits;
    for (int unsigned n = 0; n < HELD_SLOTS; n++) begin
      index[n] = SLOT_W'(n);
    end
    for (int unsigned width = HELD_SLOTS; width > 1; width = width >> 1) begin
      for (int unsigned pair = 0; pair < width / 2; pair++) begin
        index[pair] = found[2*pair] ? index[2*pair] : index[2*pair+1];
        found[pair] = found[2*pair] | found[2*pair+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Slots
  logic [HELD_SLOTS-1:0]             slot_free_q;
  logic [HELD_SLOTS-1:0][SLOT_W-1:0] slot_next_q;
  logic [HELD_SLOTS-1:0]             slot_next_plain_q;
  logic [    SLOT_W-1:0]             free_slot_q;
  logic                              free_any_q;
  logic [      SLOT_W:0]             free_all;
  logic [      SLOT_W:0]             free_other;
  logic                              link_pend_q;
  logic [    SLOT_W-1:0]             link_slot_q;
  logic [    SLOT_W-1:0]             link_to_q;
  logic                              link_plain_q;

  // ID lists
  logic [IDS-1:0]             id_held_q;
  logic [IDS-1:0]             id_ready_q;
  logic [IDS-1:0]             id_single_q;
  logic [IDS-1:0][SLOT_W-1:0] id_head_q;
  logic [IDS-1:0][SLOT_W-1:0] id_tail_q;

  // Hold requests
  logic                 hold;
  rd_burst_t            hold_burst;
  rd_burst_t            walk_burst;
  rd_burst_t            rest_burst;
  logic [TAG_IDX_W-1:0] hold_first;
  logic                 hold_join;
  logic                 hold_follow;
  logic                 wait_move;
  logic                 aside;
  (* keep *) logic      contain_q;
  (* keep *) logic      contain_busy_q;

  // IDs with a picked burst that may still be set aside
  logic [IDS-1:0]      id_flight_q;
  logic                leave;
  logic                leave_q;
  logic [AXI_ID_W-1:0] leave_id_q;

  // Choice of an ID with a ready head, one cycle ahead of its pick
  logic [     IDS-1:0] choose_ready;
  logic [     IDS-1:0] choose_busy;
  logic [     IDS-1:0] choose_mask_q;
  logic [    SLOT_W:0] choose_above;
  logic [    SLOT_W:0] choose_lowest;
  logic [AXI_ID_W-1:0] choose_id;
  logic                choose_any;
  logic                choose_go;

  // Pick of the chosen head
  logic                pick_q;
  logic [AXI_ID_W-1:0] pick_id_q;
  logic                pick_room;
  logic                pick_go;
  logic                pick_go_q;
  logic [  SLOT_W-1:0] pick_slot;
  logic [  SLOT_W-1:0] pick_slot_q;
  logic [  SLOT_W-1:0] pick_next;
  logic                pick_next_plain;
  logic                pick_single;

  // Picked bursts on their way to the walker
  held_t                            held_rdata;
  logic                             stage_valid;
  logic                             stage_ready;
  logic                             stage_pop;
  held_t                            stage_head;
  logic [$clog2(STAGE_DEPTH+1)-1:0] stage_count;
  logic                             held_busy;
  logic                             any_held;

  // Probe of list heads
  probe_e                 probe_q;
  logic   [      IDS-1:0] probe_want;
  logic   [      IDS-1:0] probe_mask_q;
  logic   [     SLOT_W:0] probe_above;
  logic   [     SLOT_W:0] probe_lowest;
  logic   [ AXI_ID_W-1:0] probe_pick;
  logic                   probe_any;
  logic                   probe_start;
  logic   [ AXI_ID_W-1:0] probe_id_q;
  logic   [   SLOT_W-1:0] probe_slot_q;
  logic   [TAG_IDX_W-1:0] probe_index_q;
  logic   [TAG_IDX_W-1:0] first_rdata;
  logic                   probe_ok_q;
  logic                   probe_cancel_q;
  logic                   probe_hit_head;
  logic                   probe_set;

  // Held entries, linked by tracker index
  logic [TAGS-1:0][TAG_IDX_W-1:0] link_next_q;
  logic [TAGS-1:0]                link_last_q;
  logic [TAGS-1:0]                link_cut_q;

  // Link ends of the walker
  logic [TAG_IDX_W-1:0] move_prev_q;
  logic [TAG_IDX_W-1:0] cur_index_q;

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
  logic                                  follow_q;
  logic                                  emitted_q;
  axi_resp_e                             skip_resp;
  axi_resp_e                             lines_resp;

  // Check and walk passes of a line with entries ending inside it
  logic                                  check_q;
  logic       [              LANE_W-1:0] check_lane_q;
  logic       [           TAG_IDX_W-1:0] line_first_q;
  logic       [           TAG_IDX_W-1:0] line_end_q;
  logic                                  walk_pass_q;
  logic                                  walked_q;
  logic                                  cut_q;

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
  // the links of its held slot
  logic       cur_links;
  logic       cur_valid;
  entry_ref_t cur_head;
  logic       cur_pop;

  assign cur_links      = src_held_q || walk_pass_q;
  assign cur_valid      = cur_links || el_valid;
  assign cur_head.index = cur_links ? cur_index_q : el_head.index;
  assign cur_head.last  = cur_links ? link_last_q[cur_index_q] : el_head.last;
  assign cur_head.cut   = cur_links ? link_cut_q[cur_index_q] : el_head.cut;

  // The lookup serves the probe in the states that do not look up their
  // own entry
  logic probe_state;

  assign probe_state = (state_q == W_IDLE) || (state_q == W_ENTRY) || (state_q == W_ERRLINES)
                    || (state_q == W_MOVE);

  assign rd_index_o   = probe_state ? probe_index_q : entry_q.index;
  assign walk_vc_o    = burst_q.vc;
  assign ring_rd_vc_o = burst_q.vc;
  assign entry_ok     = rd_done_i && ((rd_resp_i != AXI_OKAY) || rd_ones_i || rd_ordered_i);
  assign skip_resp    = force_err_q ? AXI_SLVERR : rd_resp_i;
  assign lines_resp   = (burst_q.link || contain_i) ? AXI_SLVERR : burst_q.resp;

  // ---------------------------------------------------------------------------
  // Check and walk passes
  // ---------------------------------------------------------------------------

  // An entry found ready that ends inside its line, other than the last of
  // the burst, is only noted, and the walker looks up the next entry. Once
  // the entry that closes the line or ends the burst is ready as well, the
  // walker goes back to the first entry of the line through the links and
  // walks the noted entries in the usual way. A line thus gets no data
  // while one of its entries can still wait, so a wait always finds the
  // burst at a line start, where it can be parked or set aside. Memory
  // reads end every entry but the last on a line boundary and are walked
  // without a check pass.
  logic [LANE_W-1:0] check_base;
  logic [  LANE_W:0] check_sum;
  logic              check_entry;
  logic              check_go;
  logic              walk_go;
  logic              walk_early;
  logic              cut_end;

  assign check_base  = check_q ? check_lane_q : lane_q;
  assign check_sum   = (LANE_W + 1)'(check_base) + (LANE_W + 1)'(dw_left_q[LANE_W-1:0]);
  assign check_entry = (dw_left_q[DWCNT_W-1:LANE_W] == '0) && !check_sum[LANE_W]
                    && !entry_q.last && !walked_q;
  assign check_go    = (state_q == W_WAIT) && entry_ok && !contain_i && !follow_q && check_entry;
  assign walk_go     = (state_q == W_WAIT) && entry_ok && !contain_i && !follow_q && !check_entry
                    && check_q;

  // The noted entries are walked at once when the next entry is a cut, or
  // when it has not been issued and the noted entries alone fill the VC0
  // share of the tracker entries. A cut ends the burst with its error lines
  // after them, so that each noted entry is still released. With the share
  // full the next entry can only get a tag that a noted entry frees. The
  // line is then walked as far as it goes, and a wait later in that line
  // keeps the walker until that entry has its outcome. Every other tag
  // frees without the walker, because no read is held while a burst with
  // entries still to issue is walked, so an entry that is only slow to
  // issue is waited for with nothing merged. Nothing else could be walked
  // meanwhile, since no younger read issues ahead of it.
  logic [LANE_W:0] noted_q;
  logic            share_full_q;
  logic            vc_fields_unused;

  assign vc_fields_unused = ^{vc_cfg_i.tc_map, vc_cfg_i.weight, vc_cfg_i.vc1_beats};

  assign walk_early = (state_q == W_ENTRY) && check_q && !contain_i
                   && (cut_q || (!cur_valid && share_full_q));
  assign cut_end    = cut_q && !check_q && !walk_pass_q;

  // ---------------------------------------------------------------------------
  // Burst choice
  // ---------------------------------------------------------------------------

  // A picked held burst goes first. Otherwise the head of the issue-order
  // list is taken, if its ID has nothing held. A burst with entries is taken
  // while something is held only once all its entries have been issued,
  // because one still waiting for ring space must not keep the walker from
  // held reads that free it.
  logic      pick_held;
  logic      main_follow;
  logic      pick_main;
  logic      pick_follow;
  logic      take;
  rd_burst_t take_burst;

  assign pick_held   = stage_valid;
  assign main_follow = id_held_q[bl_head.id];

  // A burst ending in W_ERRLINES may be draining its own last entry, which
  // is not one of the next burst's
  logic               next_issued;
  logic [TAG_IDX_W:0] lasts_own;

  assign lasts_own   = (TAG_IDX_W + 1)'((state_q == W_ERRLINES) && drain_q && !src_held_q);
  assign next_issued = (lasts_q > lasts_own);
  assign pick_main   = !held_busy && bl_valid
                    && (bl_head.link ? (!any_held || next_issued) : !main_follow);
  assign pick_follow = !held_busy && bl_valid && !bl_head.link && main_follow;
  assign take_burst  = pick_held ? stage_head.burst : bl_head;

  // A burst that follows a held one of its ID is walked to its parking
  // even during containment
  logic take_walk;

  assign take_walk = take_burst.link && (!contain_i || (!pick_held && main_follow));

  // ---------------------------------------------------------------------------
  // Parking
  // ---------------------------------------------------------------------------

  // A burst from the issue-order list that has sent nothing to the R side
  // and has all its entries issued can be parked. It is parked when it
  // follows a held burst of its ID, or when an entry of its first line
  // waits while something else could go ahead. A burst that has sent lines
  // is set aside on the same wait once its lines so far are closed and,
  // when it comes from the issue-order list, all its entries have been
  // issued. Its break goes to the R side as a line without beats. A held
  // burst that has sent nothing can wait in a check pass of its first line
  // on an entry after the one the probe found ready, and it is put back to
  // the head of its list unchanged.
  logic park;
  logic park_ok;
  logic aside_ok;
  logic front_move;
  logic front;
  logic requeue;

  assign park_ok    = src_held_q || entry_q.last || (lasts_q != '0);
  assign aside_ok   = (lane_q == '0) && meta_room
                   && (src_held_q || entry_q.last || (lasts_q != '0));
  assign wait_move  = (state_q == W_WAIT) && (emitted_q ? aside_ok : park_ok)
                   && (follow_q || (!entry_ok && !contain_i && (bl_valid || any_held)));
  assign front_move = emitted_q || src_held_q;
  assign park       = wait_move && !front_move;
  assign front      = wait_move && front_move;
  assign aside      = wait_move && emitted_q;
  assign requeue    = wait_move && src_held_q && !emitted_q;

  logic lines_done;

  assign lines_done = ((lines_left_q == '0) || ((lines_left_q == 9'd1) && meta_room && emit_ok))
                   && (!drain_q || (cur_valid && cur_head.last));

  // ---------------------------------------------------------------------------
  // Held slots and ID lists
  // ---------------------------------------------------------------------------

  // Parked and set aside bursts, which have entries, and error bursts that
  // follow a held one of their ID, which have none. The ID lookups are made
  // for all and selected by the walker state, ahead of the late decision.
  assign hold_follow = (state_q == W_IDLE) && pick_follow;
  assign hold        = wait_move || hold_follow;
  assign walk_burst  = emitted_q ? rest_burst : burst_q;
  assign hold_burst  = (state_q == W_WAIT) ? walk_burst : bl_head;
  assign hold_first  = line_first_q;

  // A parked burst joins the tail of its ID's list. Where a pick empties
  // that list in the same cycle, the burst starts the list afresh, and the
  // link it writes behind the freed slot is never read. A burst set aside
  // or put back goes to the head, since every held burst of its ID is
  // younger.
  assign hold_join   = (state_q == W_WAIT) ? id_held_q[burst_q.id] : main_follow;

  // The rest of a burst set aside starts on a line boundary and keeps the
  // lines still to come. Its beats run from there to the end of the burst,
  // whose offset in its last line is taken from the start and length.
  logic [  LINE_W-1:0] end_offset;
  logic [LINE_W+8:0]   rest_bytes;
  logic [LINE_W+8:0]   rest_beats;

  assign end_offset = (burst_q.addr & ~LINE_W'((1 << burst_q.size) - 1))
                    + LINE_W'((9'(burst_q.len) + 9'd1) << burst_q.size);
  assign rest_bytes = {lines_left_q - 9'(end_offset != '0), end_offset};
  assign rest_beats = rest_bytes >> burst_q.size;

  always_comb begin
    rest_burst       = burst_q;
    rest_burst.addr  = '0;
    rest_burst.len   = 8'(rest_beats - 1'b1);
    rest_burst.lines = lines_left_q;
    rest_burst.link  = 1'b1;
  end

  // Free slots. The lowest free slot is kept one cycle ahead, with the one
  // taken in this cycle left out.
  assign free_all   = frp_lowest(slot_free_q);
  assign free_other = frp_lowest(slot_free_q & ~(HELD_SLOTS'(1) << free_slot_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
      free_slot_q <= '0;
      free_any_q  <= 1'b1;
    end else if (clear_i) begin
      slot_free_q <= '1;
      free_slot_q <= '0;
      free_any_q  <= 1'b1;
    end else begin
      if (hold) begin
        slot_free_q[free_slot_q] <= 1'b0;
      end
      if (pick_go) begin
        slot_free_q[pick_slot] <= 1'b1;
      end
      free_slot_q <= hold ? free_other[SLOT_W-1:0] : free_all[SLOT_W-1:0];
      free_any_q  <= hold ? free_other[SLOT_W] : free_all[SLOT_W];
    end
  end

  // The link behind the tail is written one cycle late, which keeps the
  // walker's lookup off the slot registers. A pick in that cycle takes the
  // pending link.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_pend_q <= 1'b0;
    end else if (clear_i) begin
      link_pend_q <= 1'b0;
    end else begin
      link_pend_q <= (wait_move && id_held_q[burst_q.id]) || hold_follow;
    end
  end

  always_ff @(posedge clk_i) begin
    // A head set aside points at the old head, whose ready flag stands for
    // its plain flag, because a plain head is always ready and a ready one
    // stays so
    if (hold) begin
      if ((state_q == W_WAIT) && front_move) begin
        link_slot_q  <= free_slot_q;
        link_to_q    <= id_head_q[burst_q.id];
        link_plain_q <= id_ready_q[burst_q.id];
      end else begin
        link_slot_q  <= (state_q == W_WAIT) ? id_tail_q[burst_q.id] : id_tail_q[bl_head.id];
        link_to_q    <= free_slot_q;
        link_plain_q <= (state_q != W_WAIT);
      end
    end
    if (link_pend_q) begin
      slot_next_q[link_slot_q]       <= link_to_q;
      slot_next_plain_q[link_slot_q] <= link_plain_q;
    end
  end

  // Both RAMs take their write data through the row stage and their read
  // address from a register, because each spans eight tiles
  frp_ram_1r1w #(
      .WIDTH      ($bits(held_t)),
      .DEPTH      (HELD_SLOTS),
      .WRITE_STAGE(1'b1)
  ) u_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (hold),
      .waddr_i(free_slot_q),
      .wdata_i({hold_burst, hold_first}),
      .re_i   (pick_go),
      .raddr_i(pick_slot),
      .rdata_o(held_rdata)
  );

  // Entry each slot waits on, for the probe. A held record restarts at the
  // first entry of its line, but the probe must look up the entry that
  // kept it waiting, or a burst picked again would wait and move again.
  frp_ram_1r1w #(
      .WIDTH      (TAG_IDX_W),
      .DEPTH      (HELD_SLOTS),
      .WRITE_STAGE(1'b1)
  ) u_held_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (hold),
      .waddr_i(free_slot_q),
      .wdata_i(entry_q.index),
      .re_i   (probe_q == P_READ),
      .raddr_i(probe_slot_q),
      .rdata_o(first_rdata)
  );

  // Each ID whose list head is ready, or every held ID during containment,
  // can be chosen, in turn from the one after the last choice. The pick of
  // the chosen ID follows one cycle later. An ID being picked is left out
  // of the next choice if the pick empties its list, or outside containment,
  // where its next head still has to be found ready. Outside containment an
  // ID whose picked burst the walker has not yet left waits as well, and
  // that flag goes with the ready flag, away from the pick compare.
  // Containment is taken from a register here, which keeps the port off the
  // choice.
  assign choose_ready  = id_held_q & ((id_ready_q & ~id_flight_q) | {IDS{contain_q}})
                       & ~choose_busy;
  assign choose_above  = frp_lowest(HELD_SLOTS'(choose_ready & choose_mask_q));
  assign choose_lowest = frp_lowest(HELD_SLOTS'(choose_ready));
  assign choose_any    = choose_lowest[SLOT_W];
  assign choose_id     = AXI_ID_W'(choose_above[SLOT_W] ? choose_above[SLOT_W-1:0]
                                                       : choose_lowest[SLOT_W-1:0]);
  assign choose_go     = choose_any && (!pick_q || pick_room);

  assign pick_room       = (32'(stage_count) + 32'(pick_go_q)) < STAGE_DEPTH;
  assign pick_go         = pick_q && pick_room;
  assign pick_slot       = pick_slot_q;
  assign pick_single     = id_single_q[pick_id_q];
  assign pick_next       = (link_pend_q && (link_slot_q == pick_slot)) ? link_to_q
                                                                      : slot_next_q[pick_slot];
  assign pick_next_plain = (link_pend_q && (link_slot_q == pick_slot))
                         ? link_plain_q : slot_next_plain_q[pick_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choose_mask_q <= '0;
      pick_q        <= 1'b0;
      pick_id_q     <= '0;
      pick_go_q      <= 1'b0;
      contain_q      <= 1'b0;
      contain_busy_q <= 1'b0;
    end else if (clear_i) begin
      choose_mask_q  <= '0;
      pick_q         <= 1'b0;
      pick_id_q      <= '0;
      pick_go_q      <= 1'b0;
      contain_q      <= 1'b0;
      contain_busy_q <= 1'b0;
    end else begin
      contain_q      <= contain_i;
      contain_busy_q <= contain_i;
      if (choose_go) begin
        choose_mask_q <= ({IDS{1'b1}} << choose_id) << 1;
        pick_q        <= 1'b1;
        pick_id_q     <= choose_id;
      end else if (pick_go) begin
        pick_q <= 1'b0;
      end
      pick_go_q <= pick_go;
    end
  end

  // The head slot of the chosen ID, which is the next slot where that ID is
  // picked in the same cycle
  always_ff @(posedge clk_i) begin
    if (choose_go) begin
      pick_slot_q <= (pick_go && (pick_id_q == choose_id)) ? pick_next : id_head_q[choose_id];
    end
  end

  // The RAM word is read one cycle after the pick
  frp_fifo #(
      .WIDTH($bits(held_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (pick_go_q),
      .in_ready_o (stage_ready),
      .in_data_i  (held_rdata),
      .out_valid_o(stage_valid),
      .out_ready_i(stage_pop),
      .out_data_o (stage_head),
      .count_o    (stage_count)
  );

  assign stage_pop = take && pick_held;
  assign held_busy = stage_valid || pick_go_q;
  assign any_held  = held_busy || (id_held_q != '0);

  // A picked burst may be set aside or put back to the head of its list, so
  // outside containment its ID is not picked again until the walker has
  // left it. The flag is cleared one cycle after the walker leaves.
  assign leave = src_held_q && (state_q != W_IDLE) && ((state_d == W_IDLE) || take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_flight_q <= '0;
      leave_q     <= 1'b0;
    end else if (clear_i) begin
      id_flight_q <= '0;
      leave_q     <= 1'b0;
    end else begin
      leave_q <= leave;
      if (leave_q) begin
        id_flight_q[leave_id_q] <= 1'b0;
      end
      if (pick_go) begin
        id_flight_q[pick_id_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (leave) begin
      leave_id_q <= burst_q.id;
    end
  end

  // Each list keeps its head, tail and ready flag. A pick moves the head to
  // the next slot, whose ready flag is unknown unless it has no entries. A
  // burst set aside or put back becomes the head and is not ready.
  for (genvar id = 0; id < IDS; id++) begin : g_id
    logic hold_hit;
    logic front_hit;
    logic pick_hit;
    logic probe_hit;
    logic restart;

    assign hold_hit  = (wait_move && (burst_q.id == AXI_ID_W'(id)))
                    || (hold_follow && (bl_head.id == AXI_ID_W'(id)));
    assign front_hit = front && (burst_q.id == AXI_ID_W'(id));
    assign pick_hit  = pick_go && (pick_id_q == AXI_ID_W'(id));
    assign probe_hit = probe_set && (probe_id_q == AXI_ID_W'(id));
    assign restart   = hold_hit && (!id_held_q[id] || (pick_hit && id_single_q[id]));

    assign choose_busy[id] = pick_q && (pick_id_q == AXI_ID_W'(id))
                          && (id_single_q[id] || !contain_busy_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_held_q[id]   <= 1'b0;
        id_ready_q[id]  <= 1'b0;
        id_single_q[id] <= 1'b0;
      end else if (clear_i) begin
        id_held_q[id]   <= 1'b0;
        id_ready_q[id]  <= 1'b0;
        id_single_q[id] <= 1'b0;
      end else if (restart) begin
        id_held_q[id]   <= 1'b1;
        id_ready_q[id]  <= (state_q != W_WAIT);
        id_single_q[id] <= 1'b1;
      end else begin
        if (pick_hit) begin
          id_held_q[id]  <= !id_single_q[id];
          id_ready_q[id] <= pick_next_plain;
        end else if (front_hit) begin
          id_ready_q[id] <= 1'b0;
        end else if (probe_hit) begin
          id_ready_q[id] <= 1'b1;
        end
        if (hold_hit) begin
          id_single_q[id] <= 1'b0;
        end else if (pick_hit) begin
          id_single_q[id] <= (pick_next == id_tail_q[id]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (restart || front_hit) begin
        id_head_q[id] <= free_slot_q;
      end else if (pick_hit) begin
        id_head_q[id] <= pick_next;
      end
      if (restart || (hold_hit && !front_hit)) begin
        id_tail_q[id] <= free_slot_q;
      end
    end

    `FRP_ASSERT(a_single_flag,
                id_held_q[id] |-> (id_single_q[id] == (id_head_q[id] == id_tail_q[id])))
  end

  // ---------------------------------------------------------------------------
  // Probe
  // ---------------------------------------------------------------------------

  // One list head that is not known ready at a time, in turn. The entry it
  // waits on is read from the slot RAM and looked up in a cycle in which the
  // walker leaves the lookup free. A pick of that ID or a burst moved to its
  // head on the way cancels the result, because the head has changed.
  assign probe_want     = id_held_q & ~id_ready_q;
  assign probe_above    = frp_lowest(HELD_SLOTS'(probe_want & probe_mask_q));
  assign probe_lowest   = frp_lowest(HELD_SLOTS'(probe_want));
  assign probe_any      = probe_lowest[SLOT_W];
  assign probe_pick     = AXI_ID_W'(probe_above[SLOT_W] ? probe_above[SLOT_W-1:0]
                                                       : probe_lowest[SLOT_W-1:0]);
  assign probe_start    = ((probe_q == P_IDLE) || (probe_q == P_SET)) && probe_any && !contain_i;
  assign probe_hit_head = (pick_go && (pick_id_q == probe_id_q))
                       || (front && (burst_q.id == probe_id_q));
  assign probe_set      = (probe_q == P_SET) && probe_ok_q && !probe_cancel_q && !probe_hit_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q        <= P_IDLE;
      probe_mask_q   <= '0;
      probe_id_q     <= '0;
      probe_ok_q     <= 1'b0;
      probe_cancel_q <= 1'b0;
    end else if (clear_i) begin
      probe_q        <= P_IDLE;
      probe_mask_q   <= '0;
      probe_id_q     <= '0;
      probe_ok_q     <= 1'b0;
      probe_cancel_q <= 1'b0;
    end else begin
      unique case (probe_q)
        P_READ:  probe_q <= P_DATA;
        P_DATA:  probe_q <= P_LOOK;
        P_LOOK: begin
          if (probe_state) begin
            probe_q <= P_SET;
          end
        end
        default: probe_q <= probe_start ? P_READ : P_IDLE;
      endcase

      if (probe_start) begin
        probe_id_q     <= probe_pick;
        probe_mask_q   <= ({IDS{1'b1}} << probe_pick) << 1;
        probe_cancel_q <= (pick_go && (pick_id_q == probe_pick))
                       || (front && (burst_q.id == probe_pick));
      end else if (probe_hit_head) begin
        probe_cancel_q <= 1'b1;
      end
      probe_ok_q <= entry_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_start) begin
      probe_slot_q <= id_head_q[probe_pick];
    end
    if (probe_q == P_DATA) begin
      probe_index_q <= first_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry links
  // ---------------------------------------------------------------------------

  // Every entry in W_WAIT writes its own flags, so the entries of a check
  // pass are linked as they are looked up, those popped from the
  // issue-order list behind the one before. When the burst moves, the entry
  // it waits on is the last linked one, and W_MOVE links the rest behind it
  // from the list. A held burst writes its flags again unchanged. A cut
  // entry never reaches W_WAIT, so its index, which is no tag of the burst,
  // is written only by W_MOVE.
  logic       link_we;
  logic       link_check;
  entry_ref_t link_entry;

  assign link_we    = (state_q == W_WAIT) || ((state_q == W_MOVE) && el_valid);
  assign link_check = (state_q == W_ENTRY) && check_q && !src_held_q && el_valid;
  assign link_entry = (state_q == W_WAIT) ? entry_q : el_head;

  always_ff @(posedge clk_i) begin
    if (link_we) begin
      link_last_q[link_entry.index] <= link_entry.last;
      link_cut_q[link_entry.index]  <= link_entry.cut;
      move_prev_q                   <= link_entry.index;
    end
    if (((state_q == W_MOVE) && el_valid) || link_check) begin
      link_next_q[move_prev_q] <= el_head.index;
    end
    if (take && pick_held) begin
      cur_index_q <= stage_head.first;
    end else if (walk_go || walk_early) begin
      cur_index_q <= line_first_q;
    end else if (cur_pop && cur_links) begin
      cur_index_q <= link_next_q[cur_index_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d           = state_q;
    step              = '0;
    take              = 1'b0;
    bl_pop            = 1'b0;
    el_pop            = 1'b0;
    cur_pop           = 1'b0;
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
          bl_pop = 1'b1;
        end
      end

      W_ENTRY: begin
        if ((contain_i && !follow_q) || cut_end) begin
          state_d = W_ERRLINES;
        end else if (cur_valid && !(cut_q && check_q)) begin
          cur_pop = 1'b1;
          if (cur_head.cut && !follow_q) begin
            state_d = check_q ? W_ENTRY : W_ERRLINES;
          end else begin
            state_d = W_WAIT;
          end
        end
      end

      W_WAIT: begin
        if (wait_move) begin
          state_d = (src_held_q || entry_q.last) ? W_IDLE : W_MOVE;
          if (emitted_q) begin
            step.valid = 1'b1;
            step.err   = 1'b1;
            step.close = 1'b1;
            step.brk   = 1'b1;
          end
        end else if (contain_i) begin
          state_d = W_ERRLINES;
        end else if (entry_ok) begin
          if (check_entry || check_q) begin
            state_d = W_ENTRY;
          end else if (rd_resp_i != AXI_OKAY) begin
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
          el_pop = 1'b1;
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

    // The burst taken from the issue-order list leaves it
    if (take) begin
      bl_pop = !pick_held;
    end
    if (cur_pop) begin
      el_pop = !cur_links;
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
      follow_q      <= 1'b0;
      emitted_q     <= 1'b0;
      check_q       <= 1'b0;
      walk_pass_q   <= 1'b0;
      walked_q      <= 1'b0;
      cut_q         <= 1'b0;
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
      follow_q      <= 1'b0;
      emitted_q     <= 1'b0;
      check_q       <= 1'b0;
      walk_pass_q   <= 1'b0;
      walked_q      <= 1'b0;
      cut_q         <= 1'b0;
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
        follow_q      <= !pick_held && main_follow;
        emitted_q     <= 1'b0;
      end else if (emit_push) begin
        emitted_q <= 1'b1;
      end

      // Passes
      if (take || walk_go || walk_early || wait_move || contain_i) begin
        check_q <= 1'b0;
      end else if (check_go) begin
        check_q <= 1'b1;
      end

      if (take || contain_i) begin
        walk_pass_q <= 1'b0;
      end else if (walk_go || walk_early) begin
        walk_pass_q <= 1'b1;
      end else if (cur_pop && (cur_index_q == line_end_q)) begin
        walk_pass_q <= 1'b0;
      end

      if (take) begin
        walked_q <= 1'b0;
        cut_q    <= 1'b0;
      end else begin
        if (cur_pop) begin
          walked_q <= walk_pass_q;
        end
        if ((state_q == W_ENTRY) && cur_pop && cur_head.cut && check_q) begin
          cut_q <= 1'b1;
        end
      end
    end
  end

  // Entries noted in the check pass, against the VC0 share
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noted_q      <= '0;
      share_full_q <= 1'b0;
    end else if (clear_i) begin
      noted_q      <= '0;
      share_full_q <= 1'b0;
    end else begin
      if (take || walk_go || walk_early || wait_move || contain_i) begin
        noted_q <= '0;
      end else if (check_go) begin
        noted_q <= noted_q + 1'b1;
      end
      share_full_q <= vc_cfg_i.vc1_en && (burst_q.vc == VC0)
                   && ((SHARE_W + 1)'(noted_q) + (SHARE_W + 1)'(vc_cfg_i.vc1_entries)
                       >= (SHARE_W + 1)'(TAGS));
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_go) begin
      check_lane_q <= check_sum[LANE_W-1:0];
    end
    if (cur_pop && !check_q) begin
      line_first_q <= cur_head.index;
    end
    if (walk_go) begin
      line_end_q <= entry_q.index;
    end else if (walk_early) begin
      line_end_q <= move_prev_q;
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
  assign line_meta.brk      = p2_q.brk;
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
  logic                             brk_pop;
  logic                             burst_end;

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

  // The break of a burst set aside ends its record without a beat, and the
  // rest of the burst comes with a record of its own
  assign brk_pop      = em_valid && meta_valid && meta_head.brk;
  assign s_axi_rvalid = em_valid && meta_valid && !meta_head.brk
                     && (data_valid || !meta_head.has_data);
  assign s_axi_rid    = em_head.id;
  // An error line has no data FIFO word, and the head there may be written
  // by a later read while the beat waits, so error beats give zero
  assign s_axi_rdata  = meta_head.has_data ? data_head : '0;
  assign s_axi_rresp  = meta_head.resp;
  assign s_axi_rlast  = (beats_left == '0);
  assign beat_go      = s_axi_rvalid && s_axi_rready;
  assign r_beat_o[VC0] = beat_go && (em_head.vc == VC0);
  assign r_beat_o[VC1] = beat_go && (em_head.vc == VC1);
  assign meta_pop     = (beat_go && line_cross) || brk_pop;
  assign data_pop     = beat_go && line_cross && meta_head.has_data;
  assign burst_end    = beat_go && s_axi_rlast;
  assign em_pop       = burst_end || brk_pop;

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
    end else if (brk_pop) begin
      em_first_q <= 1'b1;
    end
  end

  logic fields_unused;

  assign fields_unused = ^{rot_wide[BEAT_W-1:0], entry_q.cut, burst_q.lines, stage_ready};

  assign idle_o = (state_q == W_IDLE) && bl_empty && !el_valid && !any_held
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
  `FRP_ASSERT(a_hold_free, hold |-> (free_any_q && slot_free_q[free_slot_q]))
  `FRP_ASSERT(a_hold_tail,
              (hold && hold_join && !pick_go) |-> !slot_free_q[id_tail_q[hold_burst.id]])
  `FRP_ASSERT(a_hold_link, hold |-> (hold_burst.link == wait_move))
  `FRP_ASSERT(a_pick_used, pick_go |-> (id_held_q[pick_id_q] && !slot_free_q[pick_slot]))
  `FRP_ASSERT(a_pick_ready, pick_q |-> (id_ready_q[pick_id_q] || contain_q))
  `FRP_ASSERT(a_pick_head, pick_q |-> (pick_slot_q == id_head_q[pick_id_q]))
  `FRP_ASSERT(a_stage_room, pick_go_q |-> stage_ready)
  `FRP_ASSERT(a_probe_held, probe_set |-> id_held_q[probe_id_q])
  `FRP_ASSERT(a_emit_before_end, (rd_taken_o && burst_last) |-> (emitted_q || emit_push))
  `FRP_ASSERT(a_park_first, park |-> !emitted_q)
  `FRP_ASSERT(a_follow_held, (take && !pick_held && main_follow) |-> bl_head.link)
  `FRP_ASSERT(a_main_after_held, (take && !pick_held) |-> !held_busy)
  `FRP_ASSERT(a_held_known, !$isunknown({hold, pick_go, stage_pop, probe_set}))
  `FRP_ASSERT(a_aside_line, aside |-> ((lane_q == '0) && (lines_left_q != '0)
                                      && (rest_beats != '0) && (32'(rest_beats) <= AXI_BURST_BEATS)))
  `FRP_ASSERT(a_aside_alone, front |-> !(pick_q && (pick_id_q == burst_q.id)))
  `FRP_ASSERT(a_aside_flight, (front && src_held_q) |-> id_flight_q[burst_q.id])
  `FRP_ASSERT(a_requeue_checked, requeue |-> check_q)
  `FRP_ASSERT(a_check_lane, (check_q && $past(check_q)) |-> $stable(lane_q))
  `FRP_ASSERT(a_line_first, ((state_q == W_WAIT) && !check_q) |-> (line_first_q == entry_q.index))
  `FRP_ASSERT(a_walk_ready, ((state_q == W_WAIT) && walked_q && !contain_i) |-> entry_ok)
  `FRP_ASSERT(a_taken_checked,
              (rd_taken_o && !burst_last && ((32'(lane_q) + 32'(dw_left_q)) < BEAT_DWS))
              |-> walked_q)
  `FRP_ASSERT(a_brk_started, brk_pop |-> !em_first_q)

  `FRP_COVER(cov_read_parked, park && !follow_q)
  `FRP_COVER(cov_read_follows, park && follow_q)
  `FRP_COVER(cov_error_follows, pick_follow && (state_q == W_IDLE))
  `FRP_COVER(cov_held_served, take && pick_held && stage_head.burst.link && !contain_i)
  `FRP_COVER(cov_held_passes_id, pick_go && !contain_i && ((id_held_q & ~id_ready_q) != '0))
  `FRP_COVER(cov_held_next_of_id, pick_go && !pick_single && !contain_i)
  `FRP_COVER(cov_probe_cancelled, (probe_q == P_SET) && probe_ok_q && !probe_set)
  `FRP_COVER(cov_pass_held, take && !pick_held && any_held && bl_head.link && !contain_i)
  `FRP_COVER(cov_read_aside, aside && !src_held_q)
  `FRP_COVER(cov_held_aside, aside && src_held_q)
  `FRP_COVER(cov_aside_before_held, aside && id_held_q[burst_q.id])
  `FRP_COVER(cov_aside_moves, aside && !src_held_q && !entry_q.last)
  `FRP_COVER(cov_walk_pass, walk_go)
  `FRP_COVER(cov_check_parked, park && check_q)
  `FRP_COVER(cov_check_aside, aside && check_q)
  `FRP_COVER(cov_held_requeued, requeue)
  `FRP_COVER(cov_brk_popped, brk_pop)

`ifdef FRP_ASSERT_ON
  // Per-ID order of R bursts. The length and start of the last eight bursts
  // taken on each ID are kept. The first beat of a burst must be that of
  // the oldest burst of its ID, and no other burst of the ID may start
  // until it ends. A record that starts while its ID has a burst open is
  // the rest of that burst after a break, and must start on a line and
  // hold exactly the beats still owed.
  localparam int unsigned ORDER_KEEP = 8;

  typedef struct packed {
    logic [7:0]        len;
    logic [LINE_W-1:0] addr;
  } order_t;

  order_t [IDS-1:0][ORDER_KEEP-1:0] order_q;
  logic   [IDS-1:0][SLOT_W:0]       order_in_q;
  logic   [IDS-1:0][SLOT_W:0]       order_out_q;
  logic   [IDS-1:0]                 order_open_q;
  logic   [IDS-1:0][8:0]            order_owed_q;
  order_t                           order_oldest;
  logic   [SLOT_W:0]                order_ahead;
  logic                             order_first;
  logic                             order_rest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_in_q   <= '0;
      order_out_q  <= '0;
      order_open_q <= '0;
    end else if (clear_i) begin
      order_in_q   <= '0;
      order_out_q  <= '0;
      order_open_q <= '0;
    end else begin
      if (burst_valid_i && burst_ready_o) begin
        order_q[burst_i.id][order_in_q[burst_i.id][2:0]] <= '{len: burst_i.len, addr: burst_i.addr};
        order_in_q[burst_i.id] <= order_in_q[burst_i.id] + 1'b1;
      end
      if (beat_go) begin
        order_open_q[em_head.id] <= !s_axi_rlast;
        order_owed_q[em_head.id] <= (order_first ? (9'(em_head.len) + 9'd1)
                                                 : order_owed_q[em_head.id]) - 9'd1;
      end
      if (burst_end) begin
        order_out_q[em_head.id] <= order_out_q[em_head.id] + 1'b1;
      end
    end
  end

  assign order_oldest = order_q[em_head.id][order_out_q[em_head.id][2:0]];
  assign order_ahead  = order_in_q[em_head.id] - order_out_q[em_head.id];
  assign order_first  = em_first_q && !order_open_q[em_head.id];
  assign order_rest   = em_first_q && order_open_q[em_head.id];

  `FRP_ASSERT(a_r_id_order, (beat_go && order_first && (32'(order_ahead) <= ORDER_KEEP))
              |-> ((order_oldest.len == em_head.len) && (order_oldest.addr == em_head.addr)))
  `FRP_ASSERT(a_r_id_some, beat_go |-> (order_ahead != '0))
  `FRP_ASSERT(a_r_rest, (beat_go && order_rest)
              |-> ((em_head.addr == '0) && ((9'(em_head.len) + 9'd1) == order_owed_q[em_head.id])))
  `FRP_ASSERT(a_r_brk_open, brk_pop |-> order_open_q[em_head.id])

  // A burst that has sent lines waits only at a line start, where it can be
  // set aside, unless its line was walked before its next entry was issued
  logic dry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dry_q <= 1'b0;
    end else if (clear_i || take || (step.valid && step.close)) begin
      dry_q <= 1'b0;
    end else if (walk_early && !cut_q) begin
      dry_q <= 1'b1;
    end
  end

  `FRP_ASSERT(a_wait_line,
              ((state_q == W_WAIT) && emitted_q && !walked_q && !dry_q) |-> (lane_q == '0))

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
