// =============================================================================
// frp_ob_tracker_ring.sv : completion ring chunks, release and space
// =============================================================================

`include "frp_assert.svh"

module frp_ob_tracker_ring
  import frp_pkg::*;
  import frp_ob_tracker_pkg::*;
#(
    parameter int unsigned RING_GRANULES = frp_pkg::RING_GRANULES,
    parameter int unsigned CHUNK_SLOTS   = CHUNKS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // chunks from the completion stage, in arrival order
    input  logic                 claim_i,
    input  logic                 push_i,
    input  chunk_t               chunk_i,
    input  logic                 garbage_i,
    input  logic                 link_i,
    input  logic   [CHUNK_W-1:0] link_from_i,
    output logic   [CHUNK_W-1:0] slot_o,
    output logic                 full_o,

    // space accounting
    input  logic                       admit_i,
    input  logic        [  RESV_W-1:0] admit_granules_i,
    input  logic        [CPL_GRAN_W:0] resv_return_i,
    output logic signed [CREDIT_W-1:0] credit_o,

    // R side walk
    input  logic                 walk_rd_i,
    input  logic   [CHUNK_W-1:0] walk_slot_i,
    output chunk_t               walk_chunk_o,
    output logic   [CHUNK_W-1:0] walk_next_o,
    input  logic                 consume_i,
    input  logic   [CHUNK_W-1:0] consume_slot_i,

    output logic [RING_PTR_W-1:0] release_o
);

  localparam int unsigned END_W = RING_PTR_W + RESV_W;
  localparam int unsigned CHUNK_SLOT_W = $clog2(CHUNK_SLOTS);

  if ((CHUNK_SLOTS != 2 ** CHUNK_SLOT_W) || (CHUNK_SLOTS > CHUNKS) || (CHUNK_SLOTS < RING_GRANULES)) begin : g_bad_slots
    $error("frp_ob_tracker_ring: CHUNK_SLOTS %0d is not a power of two from %0d to %0d", CHUNK_SLOTS,
           RING_GRANULES, CHUNKS);
  end

  // Slots of the ports in this ring's own width
  logic [CHUNK_SLOT_W-1:0] link_from;
  logic [CHUNK_SLOT_W-1:0] walk_slot;
  logic [CHUNK_SLOT_W-1:0] consume_slot;
  logic [CHUNK_SLOT_W-1:0] walk_next;

  assign link_from    = link_from_i[CHUNK_SLOT_W-1:0];
  assign walk_slot    = walk_slot_i[CHUNK_SLOT_W-1:0];
  assign consume_slot = consume_slot_i[CHUNK_SLOT_W-1:0];
  assign walk_next_o  = CHUNK_W'(walk_next);

  if (CHUNK_SLOT_W < CHUNK_W) begin : g_narrow
    logic slot_unused;

    assign slot_unused = ^{link_from_i[CHUNK_W-1:CHUNK_SLOT_W], walk_slot_i[CHUNK_W-1:CHUNK_SLOT_W],
                           consume_slot_i[CHUNK_W-1:CHUNK_SLOT_W]};
  end

  // ===========================================================================
  // Slot pointers
  // ===========================================================================

  logic [     CHUNK_SLOT_W:0] wr_slot_q;
  logic [     CHUNK_SLOT_W:0] rel_slot_q;
  logic [     CHUNK_SLOT_W:0] used;
  logic [    CHUNK_SLOTS-1:0] consumed_q;
  logic [RING_PTR_W-1:0] arrive_q;
  logic [RING_PTR_W-1:0] chunk_start;
  logic [RING_PTR_W-1:0] chunk_end;
  logic [    RESV_W-1:0] chunk_granules;
  logic                  pop;
  logic                  pop_q;
  logic [     END_W-1:0] end_rdata;

  logic                  head_consumed_q;
  logic                  claim_q;
  logic                  full_q;
  logic                  full_d;

  assign used = wr_slot_q - rel_slot_q;
  assign slot_o = CHUNK_W'(wr_slot_q[CHUNK_SLOT_W-1:0]);
  assign full_o = full_q;
  assign pop = (wr_slot_q != rel_slot_q) && head_consumed_q;

  // The completion taken from cq in this cycle is counted as a chunk already,
  // so the flag rises only when every slot is held or claimed. With one slot
  // per granule, a completion with data waiting in cq then always finds its
  // slot, whatever the R side does.
  always_comb begin
    unique case ({push_i, claim_i, pop})
      3'b110:                 full_d = (used >= (CHUNK_SLOT_W + 1)'(CHUNK_SLOTS - 2));
      3'b100, 3'b010, 3'b111: full_d = (used >= (CHUNK_SLOT_W + 1)'(CHUNK_SLOTS - 1));
      3'b001:                 full_d = 1'b0;
      default:                full_d = (used >= (CHUNK_SLOT_W + 1)'(CHUNK_SLOTS));
    endcase
  end

  // ===========================================================================
  // Chunk end stage
  // ===========================================================================

  // The slot is given out and the record written in the push cycle. The end
  // granule follows one cycle later from registers, because the completion
  // checks leave no time for the end add. The end RAM write and the consumed
  // mark of a garbage chunk wait one more cycle, so the RAM inputs hang on
  // flops. A chunk cannot be released before its end is written, since it is
  // marked consumed in that cycle at the earliest.
  logic                 push_q;
  logic                 garbage_q;
  logic   [CHUNK_SLOT_W-1:0] slot_q;
  chunk_t               chunk_q;

  logic                 end_we_q;
  logic                 end_garbage_q;
  logic   [CHUNK_SLOT_W-1:0] end_slot_q;
  logic   [  END_W-1:0] end_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q        <= 1'b0;
      garbage_q     <= 1'b0;
      end_we_q      <= 1'b0;
      end_garbage_q <= 1'b0;
    end else if (clear_i) begin
      push_q        <= 1'b0;
      garbage_q     <= 1'b0;
      end_we_q      <= 1'b0;
      end_garbage_q <= 1'b0;
    end else begin
      push_q        <= push_i;
      garbage_q     <= push_i && garbage_i;
      end_we_q      <= push_q;
      end_garbage_q <= garbage_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      slot_q  <= wr_slot_q[CHUNK_SLOT_W-1:0];
      chunk_q <= chunk_i;
    end
    if (push_q) begin
      end_slot_q  <= slot_q;
      end_wdata_q <= {chunk_end, chunk_granules};
    end
  end

  // Wrap bit of the start granule follows the last end seen
  assign chunk_granules = RESV_W'((chunk_q.dw_count + DWCNT_W'(GRAN_DWS - 1)) >> 2);
  assign chunk_start = {
    arrive_q[RING_PTR_W-1] ^ (chunk_q.granule < arrive_q[RING_PTR_W-2:0]), chunk_q.granule
  };
  assign chunk_end = chunk_start + RING_PTR_W'(chunk_granules);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q  <= '0;
      rel_slot_q <= '0;
      arrive_q   <= '0;
      pop_q      <= 1'b0;
      release_o  <= '0;
    end else if (clear_i) begin
      wr_slot_q  <= '0;
      rel_slot_q <= '0;
      arrive_q   <= '0;
      pop_q      <= 1'b0;
      release_o  <= '0;
    end else begin
      if (push_i) begin
        wr_slot_q <= wr_slot_q + 1'b1;
      end
      if (push_q) begin
        arrive_q <= chunk_end;
      end
      if (pop) begin
        rel_slot_q <= rel_slot_q + 1'b1;
      end
      pop_q <= pop;
      if (pop_q) begin
        release_o <= end_rdata[END_W-1:RESV_W];
      end
    end
  end

  // Consumed marks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_q <= '0;
    end else if (clear_i) begin
      consumed_q <= '0;
    end else begin
      for (int slot = 0; slot < CHUNK_SLOTS; slot++) begin
        if (pop && (rel_slot_q[CHUNK_SLOT_W-1:0] == CHUNK_SLOT_W'(slot))) begin
          consumed_q[slot] <= 1'b0;
        end
        if (end_garbage_q && (end_slot_q == CHUNK_SLOT_W'(slot))) begin
          consumed_q[slot] <= 1'b1;
        end
        if (consume_i && (consume_slot == CHUNK_SLOT_W'(slot))) begin
          consumed_q[slot] <= 1'b1;
        end
      end
    end
  end

  // The mark of the oldest chunk is kept in a register of its own, so the
  // release does not wait on a 2,048-way select. A late consume from the R
  // side only picks between the marks of this slot and the next.
  logic [CHUNK_SLOT_W-1:0] rel_next;
  logic               head_stay;
  logic               head_step;

  assign rel_next  = rel_slot_q[CHUNK_SLOT_W-1:0] + 1'b1;
  assign head_stay = head_consumed_q
                   || (end_garbage_q && (end_slot_q == rel_slot_q[CHUNK_SLOT_W-1:0]))
                   || (consume_i && (consume_slot == rel_slot_q[CHUNK_SLOT_W-1:0]));
  assign head_step = consumed_q[rel_next]
                   || (end_garbage_q && (end_slot_q == rel_next))
                   || (consume_i && (consume_slot == rel_next));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_consumed_q <= 1'b0;
      claim_q         <= 1'b0;
      full_q          <= 1'b0;
    end else if (clear_i) begin
      head_consumed_q <= 1'b0;
      claim_q         <= 1'b0;
      full_q          <= 1'b0;
    end else begin
      head_consumed_q <= pop ? head_step : head_stay;
      claim_q         <= claim_i;
      full_q          <= full_d;
    end
  end

  // ===========================================================================
  // Chunk RAMs
  // ===========================================================================

  frp_ram_1r1w #(
      .WIDTH($bits(chunk_t)),
      .DEPTH(CHUNK_SLOTS)
  ) u_record (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i && !garbage_i),
      .waddr_i(wr_slot_q[CHUNK_SLOT_W-1:0]),
      .wdata_i(chunk_i),
      .re_i   (walk_rd_i),
      .raddr_i(walk_slot),
      .rdata_o(walk_chunk_o)
  );

  frp_ram_1r1w #(
      .WIDTH(CHUNK_SLOT_W),
      .DEPTH(CHUNK_SLOTS)
  ) u_next (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (link_i),
      .waddr_i(link_from),
      .wdata_i(wr_slot_q[CHUNK_SLOT_W-1:0]),
      .re_i   (walk_rd_i),
      .raddr_i(walk_slot),
      .rdata_o(walk_next)
  );

  // The end RAM reads at a copy of the release slot that has no reset. The
  // address pins of its 32 register files load the net heavily, and a copy
  // with the same reset as rel_slot_q would be merged back into it.
  logic [CHUNK_SLOT_W-1:0] end_raddr_q;

  always_ff @(posedge clk_i) begin
    end_raddr_q <= clear_i ? '0 : (rel_slot_q[CHUNK_SLOT_W-1:0] + CHUNK_SLOT_W'(pop));
  end

  frp_ram_1r1w #(
      .WIDTH(END_W),
      .DEPTH(CHUNK_SLOTS)
  ) u_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (end_we_q),
      .waddr_i(end_slot_q),
      .wdata_i(end_wdata_q),
      .re_i   (pop),
      .raddr_i(end_raddr_q),
      .rdata_o(end_rdata)
  );

  // ===========================================================================
  // Space credit
  // ===========================================================================

  // The credit is the ring space neither held by a chunk nor reserved by an
  // admitted read. The early check returns what a read leaves unused when
  // the tracker closes it. The return is registered first, which only
  // delays a credit increase.
  logic signed [CREDIT_W-1:0] credit_q;
  logic        [  RESV_W-1:0] freed;
  logic        [CPL_GRAN_W:0] resv_return_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_return_q <= '0;
    end else if (clear_i) begin
      resv_return_q <= '0;
    end else begin
      resv_return_q <= resv_return_i;
    end
  end

  assign freed    = pop_q ? end_rdata[RESV_W-1:0] : '0;
  assign credit_o = credit_q;

  // Both sums are formed from flops, and the admission, which comes last,
  // only selects one. The sums are kept as nets, because synthesis
  // otherwise gates the granules with the admission and puts the late
  // admission at the head of a ripple subtract.
  (* keep *) logic signed [CREDIT_W-1:0] credit_keep;
  (* keep *) logic signed [CREDIT_W-1:0] credit_take;

  assign credit_keep = credit_q + $signed(CREDIT_W'(freed)) + $signed(CREDIT_W'(resv_return_q));
  assign credit_take = credit_keep - $signed(CREDIT_W'(admit_granules_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(RING_GRANULES);
    end else if (clear_i) begin
      credit_q <= CREDIT_W'(RING_GRANULES);
    end else begin
      credit_q <= admit_i ? credit_take : credit_keep;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `FRP_ASSERT(a_ring_slots_fit, used + (CHUNK_SLOT_W + 1)'(claim_q) <= (CHUNK_SLOT_W + 1)'(CHUNK_SLOTS))
  `FRP_ASSERT(a_ring_no_push_full, push_i |-> (used < (CHUNK_SLOT_W + 1)'(CHUNK_SLOTS)))
  `FRP_ASSERT(a_ring_push_claimed, push_i |-> claim_q)
  `FRP_ASSERT(a_ring_full_no_credit, full_q |-> (credit_q == '0))
  `FRP_ASSERT(a_ring_credit_range, (credit_q <= $signed(CREDIT_W'(RING_GRANULES))
              ) && (credit_q >= $signed(CREDIT_W'(0))))
  `FRP_ASSERT(
      a_ring_end_before_release,
      pop |-> !((push_q && (slot_q == rel_slot_q[CHUNK_SLOT_W-1:0])) || (end_we_q && (end_slot_q == rel_slot_q[CHUNK_SLOT_W-1:0]))))
  `FRP_ASSERT(
      a_ring_consume_live,
      consume_i |-> ((consume_slot - rel_slot_q[CHUNK_SLOT_W-1:0]) < used[CHUNK_SLOT_W-1:0] || used[CHUNK_SLOT_W]))

  `FRP_ASSERT(a_ring_end_addr, pop |-> (end_raddr_q == rel_slot_q[CHUNK_SLOT_W-1:0]))
  `FRP_ASSERT(a_ring_head_consumed, head_consumed_q == consumed_q[rel_slot_q[CHUNK_SLOT_W-1:0]])
  `FRP_ASSERT(a_ring_full_reg, full_q == (used + (CHUNK_SLOT_W + 1)'(claim_q) >= (CHUNK_SLOT_W + 1)'(CHUNK_SLOTS)))
  `FRP_ASSERT(a_ring_pop_same, pop == ((used != '0) && consumed_q[rel_slot_q[CHUNK_SLOT_W-1:0]]))

  `FRP_COVER(cov_ring_fully_reserved, credit_q == '0)

endmodule
