// =============================================================================
// frp_rx_buf_pread.sv : posted payload reader towards the bridge
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_pread
  import frp_pkg::*;
  import frp_rx_buf_pkg::*;
#(
    parameter int unsigned HELD = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        job_valid_i,
    output logic                        job_ready_o,
    input  job_t                        job_i,
    output logic                        rd_o,
    output logic          [P_PTR_W-2:0] rd_granule_o,
    input  logic          [ BEAT_W-1:0] rd_data_i,
    output logic                        done_o,
    output job_t                        done_job_o,
    output logic                        pqd_valid_o,
    input  logic                        pqd_ready_i,
    output payload_beat_t               pqd_o,
    output logic                        busy_o
);

  localparam int unsigned AHEAD = 4;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);
  localparam int unsigned BEAT_GRANS = BEAT_BYTES / GRANULE_BYTES;

  logic                      active_q;
  job_t                      job_q;
  logic [        GCNT_W-1:0] left_q;
  logic [       P_PTR_W-1:0] next_q;
  logic [               1:0] inflight_q;
  logic [               1:0] last_q;
  logic [       AHEAD_W-1:0] fifo_count;
  logic                      fifo_ready;
  logic                      issue;
  logic                      last_beat;

  // ===========================================================================
  // Jobs held ahead
  // ===========================================================================

  // Jobs are taken from the queue as soon as they arrive and held here, so
  // the containment flush of the job queue never reaches a write that the
  // bridge has already issued. HELD must be at least the bridge's write
  // descriptor depth, because a job still queued behind HELD held jobs and
  // the active one belongs to a TLP that the bridge has not issued.
  logic                      held_valid;
  logic                      held_ready;
  job_t                      held;
  /* verilator lint_off UNUSEDSIGNAL */  // the FIFO checks its own count
  logic [$clog2(HELD+1)-1:0] held_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      next_valid;
  job_t                      next_job;
  logic                      start;
  logic                      bypass;

  assign next_valid  = held_valid || job_valid_i;
  assign next_job    = held_valid ? held : job_i;
  assign start       = !active_q && next_valid;
  assign bypass      = start && !held_valid;
  assign job_ready_o = held_ready;

  frp_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(HELD)
  ) u_held (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (job_valid_i && !bypass),
      .in_ready_o (held_ready),
      .in_data_i  (job_i),
      .out_valid_o(held_valid),
      .out_ready_i(start),
      .out_data_o (held),
      .count_o    (held_count)
  );

  assign last_beat = (left_q <= GCNT_W'(BEAT_GRANS));
  assign issue       = active_q
                     && (AHEAD_W'(fifo_count) + AHEAD_W'(inflight_q[0]) + AHEAD_W'(inflight_q[1])
                         < AHEAD_W'(AHEAD));

  // ===========================================================================
  // Beat reads, eight granules each
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      left_q     <= '0;
      next_q     <= '0;
      inflight_q <= '0;
      last_q     <= '0;
    end else if (clear_i) begin
      active_q   <= 1'b0;
      left_q     <= '0;
      next_q     <= '0;
      inflight_q <= '0;
      last_q     <= '0;
    end else begin
      inflight_q <= {inflight_q[0], issue};
      last_q     <= {last_q[0], issue && last_beat};
      if (start) begin
        active_q <= 1'b1;
        left_q   <= next_job.granules;
        next_q   <= next_job.base;
      end else if (issue) begin
        active_q <= !last_beat;
        left_q   <= last_beat ? '0 : left_q - GCNT_W'(BEAT_GRANS);
        next_q   <= next_q + P_PTR_W'(BEAT_GRANS);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      job_q <= next_job;
    end
  end

  assign rd_o         = issue;
  assign rd_granule_o = next_q[P_PTR_W-2:0];
  assign done_o       = issue && last_beat;
  assign done_job_o   = job_q;

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  payload_beat_t read_beat;

  assign read_beat.data = rd_data_i;
  assign read_beat.last = last_q[1];

  frp_fifo #(
      .WIDTH($bits(payload_beat_t)),
      .DEPTH(AHEAD)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (inflight_q[1]),
      .in_ready_o (fifo_ready),
      .in_data_i  (read_beat),
      .out_valid_o(pqd_valid_o),
      .out_ready_i(pqd_ready_i),
      .out_data_o (pqd_o),
      .count_o    (fifo_count)
  );

  assign busy_o = active_q || held_valid || (inflight_q != '0) || pqd_valid_o;

  `FRP_ASSERT(a_pread_fifo_room, inflight_q[1] |-> fifo_ready)
  `FRP_ASSERT(a_pread_job_nonempty, (job_valid_i && job_ready_o) |-> (job_i.granules != '0))
  // Containment clear empties the queue under a waiting consumer
  `FRP_ASSERT(a_pread_pqd_hold,
              (pqd_valid_o && !pqd_ready_i && !clear_i) |=> (pqd_valid_o && $stable(pqd_o)))

endmodule
