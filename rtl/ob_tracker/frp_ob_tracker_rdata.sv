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
    W_ERRLINES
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

  assign rd_index_o   = entry_q.index;
  assign walk_vc_o    = burst_q.vc;
  assign ring_rd_vc_o = burst_q.vc;
  assign entry_ok   = rd_done_i && ((rd_resp_i != AXI_OKAY) || rd_ones_i || rd_ordered_i);
  assign skip_resp  = force_err_q ? AXI_SLVERR : rd_resp_i;
  assign lines_resp = (burst_q.link || contain_i) ? AXI_SLVERR : burst_q.resp;

  always_comb begin
    state_d           = state_q;
    step              = '0;
    bl_pop            = 1'b0;
    el_pop            = 1'b0;
    emit_push         = 1'b0;
    rd_taken_o        = 1'b0;
    walk_rd_o         = 1'b0;
    walk_slot_o       = slot_q;
    consume_o         = 1'b0;
    consume_slot_o    = slot_q;
    ring_rd_o         = 1'b0;
    ring_rd_granule_o = ck_gran_q + (RING_PTR_W - 1)'(ck_off_q >> 2);

    unique case (state_q)
      W_IDLE: begin
        if (bl_valid && emit_ready) begin
          bl_pop    = 1'b1;
          emit_push = 1'b1;
          state_d   = (bl_head.link && !contain_i) ? W_ENTRY : W_ERRLINES;
        end
      end

      W_ENTRY: begin
        if (contain_i) begin
          state_d = W_ERRLINES;
        end else if (el_valid) begin
          el_pop  = 1'b1;
          state_d = el_head.cut ? W_ERRLINES : W_WAIT;
        end
      end

      W_WAIT: begin
        if (contain_i) begin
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
        end else if (meta_room && data_room) begin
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
        end else if (meta_room && (data_room || (skip_resp != AXI_OKAY))) begin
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
        if (drain_q && el_valid) begin
          el_pop = 1'b1;
        end
        if ((lines_left_q != '0) && meta_room) begin
          step.valid = 1'b1;
          step.err   = 1'b1;
          step.resp  = lines_resp;
          step.close = 1'b1;
        end
        // The next burst starts in the same cycle to keep one line a cycle
        if (((lines_left_q == '0) || ((lines_left_q == 9'd1) && meta_room))
            && (!drain_q || (el_valid && el_head.last))) begin
          state_d = W_IDLE;
          if (bl_valid && emit_ready) begin
            bl_pop    = 1'b1;
            emit_push = 1'b1;
            state_d   = (bl_head.link && !contain_i) ? W_ENTRY : W_ERRLINES;
          end
        end
      end

      default: state_d = W_IDLE;
    endcase
  end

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
    end else begin
      state_q <= state_d;

      if (bl_pop) begin
        lines_left_q <= bl_head.lines;
        lane_q       <= bl_head.addr[LINE_W-1:2];
        drain_q      <= bl_head.link;
      end else if (step.valid) begin
        if (step.close) begin
          lines_left_q <= lines_left_q - 1'b1;
        end
        lane_q <= lane_q + LANE_W'(take_now);
      end

      if (el_pop) begin
        entry_q <= el_head;
        if (el_head.last && !bl_pop) begin
          drain_q <= 1'b0;
        end
      end

      if ((state_q == W_ENTRY) && el_pop) begin
        dw_left_q <= dw_count_q[el_head.index];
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
    if (bl_pop) begin
      burst_q <= bl_head;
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

  assign em_in.id   = bl_head.id;
  assign em_in.vc   = bl_head.vc;
  assign em_in.size = bl_head.size;
  assign em_in.addr = bl_head.addr;
  assign em_in.len  = bl_head.len;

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
  assign s_axi_rdata  = data_head;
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

  assign fields_unused = ^{rot_wide[BEAT_W-1:0], entry_q.cut, burst_q.id, burst_q.size,
                           burst_q.addr, burst_q.len, burst_q.lines};

  assign idle_o = (state_q == W_IDLE) && bl_empty && !el_valid && !em_valid && !meta_valid
               && !p1_q.valid && !p2_q.valid;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_r_hs, s_axi_rvalid, s_axi_rready, {s_axi_rid, s_axi_rresp, s_axi_rlast})
  `FRP_ASSERT(a_meta_no_overflow, line_push |-> meta_ready)
  `FRP_ASSERT(a_data_no_overflow, (line_push && line_meta.has_data) |-> data_ready)
  `FRP_ASSERT(a_line_data_order, (meta_valid && meta_head.has_data) |-> data_valid)
  `FRP_ASSERT(a_step_in_line, step.valid |-> ((32'(step.lane) + 32'(step.take)) <= BEAT_DWS))
  `FRP_ASSERT(a_lines_match, (s_axi_rvalid && s_axi_rlast) |-> meta_valid)

`ifdef FRP_ASSERT_ON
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
