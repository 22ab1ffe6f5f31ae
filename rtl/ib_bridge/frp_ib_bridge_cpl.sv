// =============================================================================
// frp_ib_bridge_cpl.sv : completion former for inbound reads
// =============================================================================

`include "frp_assert.svh"

module frp_ib_bridge_cpl
  import frp_pkg::*;
  import frp_ib_bridge_pkg::*;
#(
    parameter vc_e VC = VC0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        flush_i,
    input logic        block_i,
    input logic [15:0] root_id_i,

    // descriptors in request order
    input  logic     desc_valid_i,
    output logic     desc_ready_o,
    input  np_desc_t desc_i,

    // R channel
    input  logic [  AXI_ID_W-1:0] rid_i,
    input  logic [AXI_DATA_W-1:0] rdata_i,
    input  logic [           1:0] rresp_i,
    /* verilator lint_off UNUSEDSIGNAL */  // burst ends are known from the descriptor
    input  logic                  rlast_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  rvalid_i,
    output logic                  rready_o,

    // completions
    output logic          cpl_valid_o,
    input  logic          cpl_ready_i,
    output tx_req_t       cpl_o,
    output logic          cd_valid_o,
    input  logic          cd_ready_i,
    output payload_beat_t cd_o,

    output logic err_axi_o,
    output logic idle_o
);

  localparam int unsigned SLOTS_R = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS_R);
  localparam int unsigned RCNT_W = $clog2(SLOTS_R + 1);

  typedef enum logic [1:0] {
    F_IDLE    = 2'd0,
    F_WAIT    = 2'd1,
    F_STREAM  = 2'd2,
    F_DISCARD = 2'd3
  } former_e;

  // ===========================================================================
  // R beat buffer
  // ===========================================================================

  // A completion covers at most four R beats, because it never crosses an
  // address aligned to its payload limit. Its beats are all held before its header is sent,
  // so an error response on any of them turns the whole completion into
  // CA or UR. rready is held low while the buffer is full.
  logic [SLOTS_R-1:0][BEAT_W-1:0] buf_data_q;
  logic [SLOTS_R-1:0][       1:0] buf_resp_q;
  logic [ SLOT_W-1:0]             buf_rd_q;
  logic [ SLOT_W-1:0]             buf_wr_q;
  logic [ RCNT_W-1:0]             buf_count_q;
  logic                           buf_push;
  logic [        1:0]             buf_pop;

  // rready also waits for the cycle after reset releases
  logic                           live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign rready_o = live_q && (buf_count_q != RCNT_W'(SLOTS_R));
  assign buf_push = rvalid_i && rready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_rd_q    <= '0;
      buf_wr_q    <= '0;
      buf_count_q <= '0;
    end else if (flush_i) begin
      buf_rd_q    <= '0;
      buf_wr_q    <= '0;
      buf_count_q <= '0;
    end else begin
      buf_rd_q    <= buf_rd_q + SLOT_W'(buf_pop);
      buf_wr_q    <= buf_wr_q + SLOT_W'(buf_push);
      buf_count_q <= buf_count_q + RCNT_W'(buf_push) - RCNT_W'(buf_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_push) begin
      buf_data_q[buf_wr_q] <= rdata_i;
      buf_resp_q[buf_wr_q] <= rresp_i;
    end
  end

  // ===========================================================================
  // Former state
  // ===========================================================================

  former_e               state_q;
  logic    [DWLEN_W-1:0] rem_dw_q;
  logic    [DWLEN_W-1:0] rem_after_q;
  logic    [BYTES_W-1:0] rem_bytes_q;
  logic    [        6:0] lower_q;
  logic    [BEATS_W-1:0] beats_left_q;
  logic    [ MPS_DW_W:0] cur_dws_q;
  logic    [        2:0] cur_in_q;
  logic    [        2:0] cur_out_q;
  logic    [ LANE_W-1:0] cur_lane_q;
  logic    [BYTES_W-1:0] cur_bytes_q;
  logic    [        1:0] beat_q;

  logic                  cpl_free;
  logic                  cd_free;
  logic                  window_ready;
  logic                  window_slverr;
  logic                  window_error;
  logic                  last_beat;
  logic    [ MPS_DW_W:0] limit;
  logic    [ MPS_DW_W:0] next_dws;
  logic    [        2:0] next_beats;

  assign cpl_free     = !cpl_valid_o || cpl_ready_i;
  assign cd_free      = !cd_valid_o || cd_ready_i;
  assign window_ready = (buf_count_q >= RCNT_W'(cur_in_q));
  assign last_beat    = (3'(beat_q) == cur_out_q - 1'b1);

  always_comb begin
    window_slverr = 1'b0;
    window_error  = 1'b0;
    for (int i = 0; i < SLOTS_R; i++) begin
      if (i < 32'(cur_in_q)) begin
        window_error = window_error || buf_resp_q[SLOT_W'(buf_rd_q+SLOT_W'(i))][1];
        window_slverr = window_slverr || (buf_resp_q[SLOT_W'(buf_rd_q+SLOT_W'(i))] == AXI_SLVERR);
      end
    end
  end

  // Completions after the first start limit-aligned and carry up to the
  // limit that the read sampled
  assign limit      = limit_dws(desc_i.mps);
  assign next_dws   = (rem_after_q > DWLEN_W'(limit)) ? limit : (MPS_DW_W + 1)'(rem_after_q);
  assign next_beats = 3'((next_dws - 1'b1) >> LANE_W) + 1'b1;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic    load_cpl;
  logic    load_cd;
  tx_req_t cpl_next;
  logic    err_pulse;

  always_comb begin
    load_cpl     = 1'b0;
    load_cd      = 1'b0;
    buf_pop      = 2'd0;
    desc_ready_o = 1'b0;
    err_pulse    = 1'b0;
    cpl_next     = '0;
    cpl_next.vc  = VC;

    unique case (state_q)
      F_IDLE: begin
        if (desc_valid_i && !desc_i.read && (block_i || cpl_free)) begin
          load_cpl = !block_i;
          desc_ready_o = 1'b1;
          cpl_next.hdr = cpl_header(desc_i, root_id_i, CPL_UR, 1'b0, '0,
                                    desc_i.byte_count[BCNT_W-1:0], desc_i.lower_addr);
        end
      end

      F_WAIT: begin
        if (!block_i && window_ready && cpl_free) begin
          load_cpl  = 1'b1;
          err_pulse = window_error;
          if (window_error) begin
            cpl_next.hdr = cpl_header(
              desc_i,
              root_id_i,
              window_slverr ? CPL_CA : CPL_UR,
              1'b0,
              '0,
              rem_bytes_q[BCNT_W-1:0],
              lower_q
            );
          end else begin
            cpl_next.hdr = cpl_header(desc_i, root_id_i, CPL_SC, 1'b1, cur_dws_q,
                                      rem_bytes_q[BCNT_W-1:0], lower_q);
          end
        end
      end

      F_STREAM: begin
        if (!block_i && cd_free) begin
          load_cd = 1'b1;
          buf_pop = last_beat ? 2'(cur_in_q - 3'(beat_q)) : 2'd1;
          if (last_beat && (rem_after_q == '0)) begin
            desc_ready_o = 1'b1;
          end
        end
      end

      F_DISCARD: begin
        if (beats_left_q == '0) begin
          desc_ready_o = 1'b1;
        end else if (buf_count_q != '0) begin
          buf_pop = 2'd1;
        end
      end

      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= F_IDLE;
      beats_left_q <= '0;
      beat_q       <= '0;
    end else if (flush_i) begin
      state_q      <= F_IDLE;
      beats_left_q <= '0;
      beat_q       <= '0;
    end else begin
      beats_left_q <= beats_left_q - BEATS_W'(buf_pop);

      unique case (state_q)
        F_IDLE: begin
          if (desc_valid_i && desc_i.read) begin
            beats_left_q <= desc_i.beats;
            state_q      <= block_i ? F_DISCARD : F_WAIT;
          end
        end

        F_WAIT: begin
          beat_q <= '0;
          if (block_i || (load_cpl && window_error)) begin
            state_q <= F_DISCARD;
          end else if (load_cpl) begin
            state_q <= F_STREAM;
          end
        end

        F_STREAM: begin
          if (block_i) begin
            state_q <= F_DISCARD;
          end else if (load_cd && last_beat) begin
            state_q <= (rem_after_q == '0) ? F_IDLE : F_WAIT;
          end else if (load_cd) begin
            beat_q <= beat_q + 1'b1;
          end
        end

        F_DISCARD: begin
          if (desc_ready_o) begin
            state_q <= F_IDLE;
          end
        end

        default: begin
          state_q <= F_IDLE;
        end
      endcase
    end
  end

  // Per-request and per-completion plan
  always_ff @(posedge clk_i) begin
    if (state_q == F_IDLE && desc_valid_i && desc_i.read) begin
      rem_dw_q    <= desc_i.length;
      rem_bytes_q <= desc_i.byte_count;
      lower_q     <= desc_i.lower_addr;
      cur_dws_q   <= desc_i.first_dws;
      cur_in_q    <= desc_i.first_in;
      cur_out_q   <= desc_i.first_out;
      cur_lane_q  <= desc_i.lane;
      cur_bytes_q <= BYTES_W'({desc_i.first_dws, 2'b00}) - BYTES_W'(desc_i.lead_bytes);
    end else if (state_q == F_WAIT && load_cpl) begin
      rem_after_q <= rem_dw_q - DWLEN_W'(cur_dws_q);
    end else if (state_q == F_STREAM && load_cd && last_beat) begin
      rem_dw_q    <= rem_after_q;
      rem_bytes_q <= rem_bytes_q - cur_bytes_q;
      lower_q     <= '0;
      cur_dws_q   <= next_dws;
      cur_in_q    <= next_beats;
      cur_out_q   <= next_beats;
      cur_lane_q  <= '0;
      cur_bytes_q <= BYTES_W'({next_dws, 2'b00});
    end
  end

  // ===========================================================================
  // Payload rotation
  // ===========================================================================

  logic [2*BEAT_W-1:0] joined;
  logic [  BEAT_W-1:0] rotated;

  assign joined  = {buf_data_q[SLOT_W'(buf_rd_q+1'b1)], buf_data_q[buf_rd_q]};
  assign rotated = BEAT_W'(joined >> (DW_W * 32'(cur_lane_q)));

  // ===========================================================================
  // Output registers
  // ===========================================================================

  // Containment drops a completion that is waiting on the transmit queue,
  // because that queue is flushed too.
  logic cpl_valid_q;
  logic cd_valid_q;
  logic err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cd_valid_q  <= 1'b0;
      err_q       <= 1'b0;
    end else if (flush_i || block_i) begin
      cpl_valid_q <= 1'b0;
      cd_valid_q  <= 1'b0;
      err_q       <= 1'b0;
    end else begin
      if (cpl_free) begin
        cpl_valid_q <= load_cpl;
      end
      if (cd_free) begin
        cd_valid_q <= load_cd;
      end
      err_q <= err_pulse;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_cpl) begin
      cpl_o <= cpl_next;
    end
    if (load_cd) begin
      cd_o.data <= rotated;
      cd_o.last <= last_beat;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cd_valid_o = cd_valid_q;
  assign err_axi_o = err_q;
  assign idle_o      = (state_q == F_IDLE) && !desc_valid_i && (buf_count_q == '0)
                    && !cpl_valid_q && !cd_valid_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT_HANDSHAKE(a_cpl_hdr_hold, cpl_valid_o, cpl_ready_i, cpl_o, clk_i,
                        rst_ni && !block_i && !flush_i)
  `FRP_ASSERT_HANDSHAKE(a_cpl_data_hold, cd_valid_o, cd_ready_i, cd_o, clk_i,
                        rst_ni && !block_i && !flush_i)
  `FRP_ASSERT(a_cpl_r_id, rvalid_i |-> (rid_i == AXI_ID_W'(VC)))
  `FRP_ASSERT(a_cpl_pop_avail, 32'(buf_pop) <= 32'(buf_count_q))
  `FRP_ASSERT(a_cpl_beats_owed, 32'(buf_pop) <= 32'(beats_left_q))
  `FRP_ASSERT(a_cpl_read_exact,
              (desc_ready_o && (state_q == F_STREAM)) |-> (32'(beats_left_q) == 32'(buf_pop)))
  `FRP_ASSERT_KNOWN(a_cpl_known, {cpl_valid_o, cd_valid_o, rready_o, desc_ready_o})

  // Payload limit and read completion boundary of every completion with data
  logic sc_load;

  assign sc_load = (state_q == F_WAIT) && load_cpl && !window_error;

  `FRP_ASSERT(a_cpl_payload_limit, sc_load |-> (cur_dws_q <= limit))
  `FRP_ASSERT(a_cpl_rcb_end,
              (sc_load && (rem_dw_q != DWLEN_W'(cur_dws_q))) |-> (4'(cur_lane_q + cur_dws_q) == '0))
  `FRP_COVER(cov_cpl_split_128, sc_load && (desc_i.mps == MPS_128) && (rem_dw_q > DWLEN_W'(cur_dws_q)))
  `FRP_COVER(cov_cpl_split_256, sc_load && (desc_i.mps == MPS_256) && (rem_dw_q > DWLEN_W'(cur_dws_q)))

endmodule
