// =============================================================================
// frp_replay_store.sv : packs stored TLPs into replay buffer rows
// =============================================================================

`include "frp_assert.svh"

module frp_replay_store
  import frp_pkg::*;
#(
    parameter int unsigned PTR_W   = 14,
    parameter int unsigned ROW_W   = 8,
    parameter int unsigned INDEX_W = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic         store_valid_i,
    input logic         store_ready_i,
    input tx_tlp_beat_t store_beat_i,

    output logic              write_valid_o,
    output logic [ ROW_W-1:0] write_row_o,
    output logic [BEAT_W-1:0] write_data_o,
    input  logic              write_grant_i,

    output logic               index_we_o,
    output logic [INDEX_W-1:0] index_addr_o,
    output logic [  PTR_W-1:0] index_end_o,

    output logic [ PTR_W-1:0] write_ptr_o,
    output logic [ PTR_W-1:0] stored_end_o,
    output logic [ SEQ_W-1:0] next_seq_o,
    output logic              mid_tlp_o,
    output logic [BEAT_W-1:0] stage_data_o
);

  typedef logic [BEAT_DWS-1:0][DW_W-1:0] beat_dws_t;

  function automatic beat_dws_t rotate_up(input beat_dws_t beat, input logic [POS_W-1:0] amount);
    beat_dws_t result;
    result = beat;
    for (int stage = 0; stage < POS_W; stage++) begin
      if (amount[stage]) begin
        result = beat_dws_t'({result, result} >> ((BEAT_DWS - (1 << stage)) * DW_W));
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Row staging
  // ===========================================================================

  logic      [PTR_W-1:0] write_ptr_q;
  logic      [PTR_W-1:0] stored_end_q;
  logic      [SEQ_W-1:0] next_seq_q;
  logic                  mid_tlp_q;
  beat_dws_t             stage_q;
  logic                  pend_valid_q;
  logic      [ROW_W-1:0] pend_row_q;
  beat_dws_t             pend_q;

  logic                  fire;
  logic      [  POS_W:0] length;
  logic      [POS_W-1:0] offset;
  logic      [POS_W+1:0] reach;
  logic                  row_done;
  beat_dws_t             rotated;
  beat_dws_t             merged;
  logic      [PTR_W-1:0] write_ptr_next;

  assign fire = store_valid_i && store_ready_i;
  assign length         = store_beat_i.eop ? (POS_W + 1)'(store_beat_i.eop_pos) + 1'b1
                                           : (POS_W + 1)'(BEAT_DWS);
  assign offset = write_ptr_q[POS_W-1:0];
  assign reach = (POS_W + 2)'(offset) + (POS_W + 2)'(length);
  assign row_done = reach >= (POS_W + 2)'(BEAT_DWS);
  assign rotated = rotate_up(beat_dws_t'(store_beat_i.data), offset);
  assign write_ptr_next = write_ptr_q + PTR_W'(length);

  // Staged DWs below the write position, the new beat from it on
  always_comb begin
    for (int dw = 0; dw < BEAT_DWS; dw++) begin
      merged[dw] = (POS_W'(dw) < offset) ? stage_q[dw] : rotated[dw];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      stored_end_q <= '0;
      next_seq_q   <= '0;
      mid_tlp_q    <= 1'b0;
      pend_valid_q <= 1'b0;
      pend_row_q   <= '0;
    end else if (clear_i) begin
      write_ptr_q  <= '0;
      stored_end_q <= '0;
      next_seq_q   <= '0;
      mid_tlp_q    <= 1'b0;
      pend_valid_q <= 1'b0;
      pend_row_q   <= '0;
    end else begin
      if (write_grant_i) begin
        pend_valid_q <= 1'b0;
      end
      if (fire) begin
        write_ptr_q <= write_ptr_next;
        mid_tlp_q   <= !store_beat_i.eop;
        if (store_beat_i.eop) begin
          stored_end_q <= write_ptr_next;
          next_seq_q   <= next_seq_q + 1'b1;
        end
        if (row_done) begin
          pend_valid_q <= 1'b1;
          pend_row_q   <= write_ptr_q[PTR_W-2:POS_W];
        end
      end
    end
  end

  // A full row goes to the write register, the rest starts the next row.
  // DWs above the write position are free space, so whole-row writes are safe.
  always_ff @(posedge clk_i) begin
    if (fire) begin
      stage_q <= row_done ? rotated : merged;
      if (row_done) begin
        pend_q <= merged;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign write_valid_o = pend_valid_q;
  assign write_row_o   = pend_row_q;
  assign write_data_o  = pend_q;

  assign index_we_o  = fire && store_beat_i.eop;
  assign index_addr_o = next_seq_q[INDEX_W-1:0];
  // The index is written only on a TLP's last beat, so its end needs no
  // length select
  assign index_end_o = write_ptr_q + PTR_W'(store_beat_i.eop_pos) + 1'b1;

  assign write_ptr_o  = write_ptr_q;
  assign stored_end_o = stored_end_q;
  assign next_seq_o   = next_seq_q;
  assign mid_tlp_o    = mid_tlp_q;
  assign stage_data_o = stage_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Row writes win the port, so the write register always drains at once
  `FRP_ASSERT(a_pend_drains, pend_valid_q |-> write_grant_i)
  `FRP_ASSERT(a_index_end_same, index_we_o |-> (index_end_o == write_ptr_next))
  `FRP_ASSERT(a_sop_first, fire |-> (store_beat_i.sop == !mid_tlp_q))
  `FRP_ASSERT(a_seq_in_order, (fire && store_beat_i.sop) |-> (frp_seq_of_dw(
                              store_beat_i.data[DW_W-1:0]) == next_seq_q))
  `FRP_ASSERT_KNOWN(a_store_ctrl_known,
                    store_valid_i ? {store_beat_i.sop, store_beat_i.eop, store_beat_i.eop_pos} : '0)

endmodule
