// =============================================================================
// frp_regs_err.sv : error status, counters and header log
// =============================================================================

`include "frp_assert.svh"

module frp_regs_err
  import frp_pkg::*;
  import frp_regs_pkg::*;
#(
    parameter int unsigned COUNT_W = 16,
    parameter int unsigned VECS    = 7,
    parameter int unsigned CNTS    = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // register access
    input  logic                  wr_i,
    input  logic [APB_ADDR_W-1:0] addr_i,
    input  logic [APB_ADDR_W-1:0] waddr_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    input  logic [APB_DATA_W-1:0] wmask_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,

    // events
    input err_vec_t [VECS-1:0] err_vec_i,
    input err_cnt_t [CNTS-1:0] err_cnt_i,
    input hdr_log_t            hdr_log_check_i,
    input hdr_log_t            hdr_log_tracker_i,
    input hdr_log_t            hdr_log_bridge_i,
    input logic     [     3:0] intx_i,
    input logic                pme_i,
    input logic                fatal_msg_contain_i,

    // outputs
    output logic pme_clear_o,
    output logic trigger_o,
    output logic err_cor_o,
    output logic err_nonfatal_o,
    output logic err_fatal_o
);

  // ===========================================================================
  // Error classes
  // ===========================================================================

  localparam err_vec_t CLASS_COR = err_vec_t'(25'h000000F);
  localparam err_vec_t CLASS_UNCOR = err_vec_t'(25'h186FF60);
  localparam err_vec_t SEV_RESET = err_vec_t'(25'h1040760);

  localparam int unsigned ROOT_BITS = 3;

  // ===========================================================================
  // Events
  // ===========================================================================

  // Units that raise an error at most once a cycle give a bit, the receive
  // data link and the checker give a count per kind. Every report is summed,
  // so two units raising one kind in the same cycle both count.
  localparam int unsigned INC_W = $clog2(VECS + CNTS * (2 ** ERR_CNT_W - 1) + 1);

  err_vec_t                       err_seen;
  logic     [ERRS-1:0][INC_W-1:0] err_inc;

  always_comb begin
    for (int unsigned e = 0; e < ERRS; e++) begin
      err_seen[e] = 1'b0;
      err_inc[e]  = '0;
      for (int unsigned unit = 0; unit < VECS; unit++) begin
        err_seen[e] = err_seen[e] || err_vec_i[unit][e];
        err_inc[e]  = err_inc[e] + INC_W'(err_vec_i[unit][e]);
      end
      for (int unsigned unit = 0; unit < CNTS; unit++) begin
        err_seen[e] = err_seen[e] || (err_cnt_i[unit][e] != '0);
        err_inc[e]  = err_inc[e] + INC_W'(err_cnt_i[unit][e]);
      end
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  // Read decode on the bus address, write decode on the held setup address.
  // The write side has no use for the read-only registers.
  err_sel_t sel;
  /* verilator lint_off UNUSEDSIGNAL */
  err_sel_t wr_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sel    = err_decode(addr_i);
  assign wr_sel = err_decode(waddr_i);

  assign hit_o = sel.status || sel.mask || sel.severity || sel.root || sel.log_ctrl
              || sel.pme || sel.intx || sel.log_dw || sel.count;

  // ===========================================================================
  // Status, mask and severity
  // ===========================================================================

  err_vec_t                 status_q;
  err_vec_t                 mask_q;
  err_vec_t                 severity_q;
  logic     [ROOT_BITS-1:0] root_q;
  err_vec_t                 w1c;
  err_vec_t                 wr_bits;
  logic     [ROOT_BITS-1:0] root_set;

  assign wr_bits  = err_vec_t'(wdata_i & wmask_i);
  assign w1c      = (wr_i && wr_sel.status) ? wr_bits : '0;
  assign root_set = {err_seen[ERR_MSG_FATAL], err_seen[ERR_MSG_NONFATAL], err_seen[ERR_MSG_COR]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q   <= '0;
      mask_q     <= '0;
      severity_q <= SEV_RESET;
      root_q     <= '0;
    end else begin
      status_q <= (status_q & ~w1c) | err_seen;
      if (wr_i && wr_sel.mask) begin
        mask_q <= (mask_q & ~err_vec_t'(wmask_i)) | wr_bits;
      end
      if (wr_i && wr_sel.severity) begin
        severity_q <= (severity_q & ~(err_vec_t'(wmask_i) & CLASS_UNCOR)) | (wr_bits & CLASS_UNCOR);
      end
      if (wr_i && wr_sel.root) begin
        root_q <= (root_q & ~wr_bits[ROOT_BITS-1:0]) | root_set;
      end else begin
        root_q <= root_q | root_set;
      end
    end
  end

  // ===========================================================================
  // Levels and containment trigger
  // ===========================================================================

  err_vec_t active;
  logic     cor_d;
  logic     nonfatal_d;
  logic     fatal_d;
  logic     cor_q;
  logic     nonfatal_q;
  logic     fatal_q;

  assign active     = status_q & ~mask_q;
  assign cor_d      = |(active & CLASS_COR) || active[ERR_MSG_COR];
  assign nonfatal_d = |(active & CLASS_UNCOR & ~severity_q) || active[ERR_MSG_NONFATAL];
  assign fatal_d    = |(active & CLASS_UNCOR & severity_q) || active[ERR_MSG_FATAL];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cor_q      <= 1'b0;
      nonfatal_q <= 1'b0;
      fatal_q    <= 1'b0;
    end else begin
      cor_q      <= cor_d;
      nonfatal_q <= nonfatal_d;
      fatal_q    <= fatal_d;
    end
  end

  assign err_cor_o = cor_q;
  assign err_nonfatal_o = nonfatal_q;
  assign err_fatal_o = fatal_q;

  // The trigger is taken from the event, not the status, so a fatal error
  // left uncleared in status does not start a second containment.
  assign trigger_o = |(err_seen & ~mask_q & CLASS_UNCOR & severity_q)
                  || err_seen[ERR_SURPRISE]
                  || (err_seen[ERR_MSG_FATAL] && !mask_q[ERR_MSG_FATAL] && fatal_msg_contain_i);

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [             ERRS-1:0][COUNT_W-1:0] count_q;
  logic                                      count_clear;

  // Counters padded to a power of two, so every index reads a defined value
  logic [2**COUNT_INDEX_W-1:0][COUNT_W-1:0] count_table;

  assign count_table = $bits(count_table)'(count_q);

  assign count_clear = wr_i && wr_sel.count && (wmask_i[COUNT_W-1:0] != '0);

  // A write to a counter clears it, and errors reported in the same cycle
  // count from zero.
  for (genvar e = 0; e < ERRS; e++) begin : g_count
    logic                          clear;
    logic [COUNT_W:0]              sum;
    (* keep *) logic [COUNT_W-1:0] next_count;

    // The clear comes late from the APB access, so it only selects between
    // the saturated sum and the new errors. The net is kept so that synthesis
    // does not fold the clear back into the adder.
    assign clear      = count_clear && (wr_sel.count_index == COUNT_INDEX_W'(e));
    assign sum        = (COUNT_W + 1)'(count_q[e]) + (COUNT_W + 1)'(err_inc[e]);
    assign next_count = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[e] <= '0;
      end else if (clear || err_seen[e]) begin
        count_q[e] <= clear ? COUNT_W'(err_inc[e]) : next_count;
      end
    end

    `FRP_ASSERT(a_err_count_saturates, ((count_q[e] == '1) && !clear) |=> (count_q[e] == '1))
  end

  // ===========================================================================
  // First-error header log
  // ===========================================================================

  hdr_log_t log_pick;
  logic     log_valid_q;
  err_e     log_err_q;
  tlp_hdr_t log_hdr_q;
  logic     log_rearm;

  always_comb begin
    if (hdr_log_check_i.valid) begin
      log_pick = hdr_log_check_i;
    end else if (hdr_log_tracker_i.valid) begin
      log_pick = hdr_log_tracker_i;
    end else begin
      log_pick = hdr_log_bridge_i;
    end
  end

  assign log_rearm = wr_i && wr_sel.log_ctrl && wdata_i[0] && wmask_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_err_q   <= ERR_BAD_TLP;
    end else if (log_pick.valid && !log_valid_q) begin
      log_valid_q <= 1'b1;
      log_err_q   <= log_pick.err;
    end else if (log_rearm) begin
      log_valid_q <= 1'b0;
    end
  end

  // Header contents are data only
  always_ff @(posedge clk_i) begin
    if (log_pick.valid && !log_valid_q) begin
      log_hdr_q <= log_pick.hdr;
    end
  end

  // ===========================================================================
  // PME
  // ===========================================================================

  logic pme_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pme_clear_q <= 1'b0;
    end else begin
      pme_clear_q <= wr_i && wr_sel.pme && wdata_i[0] && wmask_i[0];
    end
  end

  assign pme_clear_o = pme_clear_q;

  // ===========================================================================
  // Read
  // ===========================================================================

  logic log_hdr_known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_hdr_known <= 1'b0;
    end else if (log_pick.valid && !log_valid_q) begin
      log_hdr_known <= 1'b1;
    end
  end

  always_comb begin
    rdata_o = '0;
    if (sel.status) begin
      rdata_o = APB_DATA_W'(status_q);
    end
    if (sel.mask) begin
      rdata_o = APB_DATA_W'(mask_q);
    end
    if (sel.severity) begin
      rdata_o = APB_DATA_W'(severity_q);
    end
    if (sel.root) begin
      rdata_o = APB_DATA_W'(root_q);
    end
    if (sel.log_ctrl) begin
      rdata_o = {19'b0, log_err_q, 7'b0, log_valid_q};
    end
    if (sel.pme) begin
      rdata_o = APB_DATA_W'(pme_i);
    end
    if (sel.intx) begin
      rdata_o = APB_DATA_W'(intx_i);
    end
    if (sel.log_dw && log_hdr_known) begin
      rdata_o = frp_bswap(log_hdr_q[sel.log_dw_index]);
    end
    if (sel.count) begin
      rdata_o = APB_DATA_W'(count_table[sel.count_index]);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================


  for (genvar e = 0; e < ERRS; e++) begin : g_status_check
    `FRP_ASSERT(a_err_status_sets, err_seen[e] |=> status_q[e])
  end
  `FRP_ASSERT(a_err_pme_clear_pulse, pme_clear_o |=> !pme_clear_o)

  // A VC_CTRL write takes two cycles, so one busy disable is one count
  `FRP_ASSERT(a_err_vc_disable_single, err_inc[ERR_VC_DISABLE] <= INC_W'(1))
  `FRP_ASSERT(a_err_vc_disable_apart, err_seen[ERR_VC_DISABLE] |=> !err_seen[ERR_VC_DISABLE])
  `FRP_ASSERT(a_err_log_holds, (log_valid_q && !log_rearm) |=> ($stable(log_hdr_q) && log_valid_q))
  `FRP_ASSERT_KNOWN(a_err_levels_known, {err_cor_o, err_nonfatal_o, err_fatal_o, trigger_o})

  // Cover points
  for (genvar e = 0; e < ERRS; e++) begin : g_cov_err
    `FRP_COVER(cov_err_recorded, err_seen[e])
    `FRP_COVER(cov_err_several, err_inc[e] > INC_W'(1))
  end

endmodule
