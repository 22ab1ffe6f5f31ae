// =============================================================================
// frp_rx_buf_fc.sv : receive credit counters and UpdateFC requests
// =============================================================================

`include "frp_assert.svh"

module frp_rx_buf_fc
  import frp_pkg::*;
#(
    parameter int unsigned RET_W   = 3,
    parameter int unsigned ADV_PH  = frp_pkg::ADV_PH,
    parameter int unsigned ADV_PD  = frp_pkg::ADV_PD,
    parameter int unsigned ADV_NPH = frp_pkg::ADV_NPH,
    parameter int unsigned ADV_NPD = frp_pkg::ADV_NPD
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     dl_up_i,
    input  logic       [        15:0]                interval_i,
    input  logic       [         1:0][    RET_W-1:0] rcv_hdr_i,
    input  logic       [         1:0][FC_DATA_W-1:0] rcv_data_i,
    input  logic       [         1:0][    RET_W-1:0] ret_hdr_i,
    input  logic       [         1:0][FC_DATA_W-1:0] ret_data_i,
    output fc_credit_t [         1:0]                available_o,
    output logic       [FC_TYPES-1:0]                updfc_req_o,
    output fc_credit_t [FC_TYPES-1:0]                updfc_credit_o,
    input  logic       [FC_TYPES-1:0]                updfc_sent_i
);

  localparam fc_credit_t [1:0] ADVERTISED = '{
      '{hdr: FC_HDR_W'(ADV_NPH), data: FC_DATA_W'(ADV_NPD)},
      '{hdr: FC_HDR_W'(ADV_PH), data: FC_DATA_W'(ADV_PD)}
  };

  fc_credit_t [ 1:0] received_q;
  fc_credit_t [ 1:0] allocated_q;
  fc_credit_t [ 1:0] available_q;
  logic       [ 1:0] pending_q;
  logic       [15:0] timer_q;
  logic              timer_due;

  // An interval of 0 wraps to a compare with 0xFFFF, which is a period of
  // 65,536 cycles, so the timer never stops.
  assign timer_due = dl_up_i && (timer_q >= interval_i - 16'd1);

  // ===========================================================================
  // CREDITS_RECEIVED and CREDITS_ALLOCATED, modular
  // ===========================================================================

  // CREDITS_ALLOCATED - CREDITS_RECEIVED is kept in a register of its own,
  // so the overflow check needs no subtraction before its compare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q  <= '0;
      allocated_q <= ADVERTISED;
      available_q <= ADVERTISED;
    end else if (clear_i) begin
      received_q  <= '0;
      allocated_q <= ADVERTISED;
      available_q <= ADVERTISED;
    end else begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        received_q[kind].hdr <= received_q[kind].hdr + FC_HDR_W'(rcv_hdr_i[kind]);
        received_q[kind].data <= received_q[kind].data + rcv_data_i[kind];
        allocated_q[kind].hdr <= allocated_q[kind].hdr + FC_HDR_W'(ret_hdr_i[kind]);
        allocated_q[kind].data <= allocated_q[kind].data + ret_data_i[kind];
        available_q[kind].hdr  <= available_q[kind].hdr + FC_HDR_W'(ret_hdr_i[kind])
                                - FC_HDR_W'(rcv_hdr_i[kind]);
        available_q[kind].data <= available_q[kind].data + ret_data_i[kind] - rcv_data_i[kind];
      end
    end
  end

  // ===========================================================================
  // UpdateFC requests
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      timer_q   <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
      timer_q   <= '0;
    end else begin
      timer_q <= (!dl_up_i || timer_due) ? '0 : timer_q + 16'd1;
      for (int unsigned kind = 0; kind < 2; kind++) begin
        logic returned;
        returned = (ret_hdr_i[kind] != '0) || (ret_data_i[kind] != '0);
        if (returned || timer_due) begin
          pending_q[kind] <= 1'b1;
        end else if (updfc_sent_i[kind]) begin
          pending_q[kind] <= 1'b0;
        end
      end
    end
  end

  assign available_o = available_q;

  always_comb begin
    updfc_req_o    = '0;
    updfc_credit_o = '0;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      updfc_req_o[kind]    = pending_q[kind] && dl_up_i;
      updfc_credit_o[kind] = allocated_q[kind];
    end
  end

  for (genvar kind = 0; kind < 2; kind++) begin : g_check
    `FRP_ASSERT(a_fc_available,
                (available_q[kind].hdr == allocated_q[kind].hdr - received_q[kind].hdr)
                && (available_q[kind].data == allocated_q[kind].data - received_q[kind].data))
  end

  `FRP_ASSERT(a_fc_cpl_never, !updfc_req_o[FC_CPL])
  `FRP_ASSERT(a_fc_sent_when_req, updfc_sent_i[0] |-> pending_q[0])
  `FRP_ASSERT(a_fc_np_sent_when_req, updfc_sent_i[1] |-> pending_q[1])

endmodule
