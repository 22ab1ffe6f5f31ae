// =============================================================================
// frp_formal_credit.sv : credit gate harness with wide reference counters
// =============================================================================

module frp_formal_credit
  import frp_pkg::*;
  import frp_tx_queue_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic                     dl_up_i,
    input logic                     init_valid_i,
    input fc_credit_t               init_i,
    input dl_fc_t                   rx_fc_i,
    input logic       [DCRED_W-1:0] need_data_i,
    input logic                     consume_i
);

  // Four bits above the counter so that the gaps below never wrap
  localparam int unsigned HDR_WIDE_W = FC_HDR_W + 4;
  localparam int unsigned DATA_WIDE_W = FC_DATA_W + 4;

  localparam logic [FC_HDR_W-1:0] HDR_HALF = FC_HDR_W'(1) << (FC_HDR_W - 1);
  localparam logic [FC_DATA_W-1:0] DATA_HALF = FC_DATA_W'(1) << (FC_DATA_W - 1);
  localparam logic signed [HDR_WIDE_W-1:0] HDR_HALF_WIDE = HDR_WIDE_W'(HDR_HALF);
  localparam logic signed [DATA_WIDE_W-1:0] DATA_HALF_WIDE = DATA_WIDE_W'(DATA_HALF);
  localparam logic [DCRED_W-1:0] NEED_MAX = DCRED_W'(MAX_DWS / 4);

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                         ok;
  logic                         blocked;
  logic                         fcpe;
  logic        [SLOTS-1:0]      fcpe_slots;
  dl_fc_slot_t [SLOTS-1:0]      fc_slots;

  // One flow control DLLP a cycle, in the first slot, of the gate's type
  always_comb begin
    fc_slots            = '0;
    fc_slots[0].valid   = rx_fc_i.valid;
    fc_slots[0].kind    = rx_fc_i.kind;
    fc_slots[0].fc_type = 2'(FC_P);
    fc_slots[0].hdr     = rx_fc_i.hdr;
    fc_slots[0].data    = rx_fc_i.data;
  end

  assign fcpe = |fcpe_slots;

  frp_tx_queue_credit u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .dl_up_i     (dl_up_i),
      .init_valid_i(init_valid_i),
      .init_i      (init_i),
      .rx_fc_i     (fc_slots),
      .need_data_i (need_data_i),
      .ok_o        (ok),
      .consume_i   (consume_i),
      .blocked_o   (blocked),
      .fcpe_o      (fcpe_slots)
  );

  // ===========================================================================
  // Partner limits and credits consumed
  // ===========================================================================

  logic                          loaded_q;
  logic                          hdr_inf_q;
  logic                          data_inf_q;
  logic        [ HDR_WIDE_W-1:0] hdr_adv_q;
  logic        [ HDR_WIDE_W-1:0] hdr_used_q;
  logic        [DATA_WIDE_W-1:0] data_adv_q;
  logic        [DATA_WIDE_W-1:0] data_used_q;

  logic signed [ HDR_WIDE_W-1:0] hdr_gap;
  logic signed [DATA_WIDE_W-1:0] data_gap;
  logic signed [DATA_WIDE_W-1:0] data_need;
  logic        [   FC_HDR_W-1:0] hdr_offer;
  logic        [  FC_DATA_W-1:0] data_offer;
  logic        [   FC_HDR_W-1:0] hdr_init;
  logic        [  FC_DATA_W-1:0] data_init;
  logic                          update;
  logic                          update_seen;
  logic                          hdr_bad;
  logic                          data_bad;
  logic                          update_bad;
  logic                          update_good;

  assign hdr_gap = hdr_adv_q - hdr_used_q;
  assign data_gap = data_adv_q - data_used_q;
  assign data_need = DATA_WIDE_W'(need_data_i);

  assign update_seen = rx_fc_i.valid && (rx_fc_i.kind == FC_KIND_UPDATE);
  assign update      = rx_fc_i.valid && (rx_fc_i.kind == FC_KIND_UPDATE) && dl_up_i && loaded_q
                    && !init_valid_i;
  // An UpdateFC may leave at most half the counter range available beyond
  // the credits consumed. The new total is the consumed total plus that offer.
  assign hdr_offer = rx_fc_i.hdr - hdr_used_q[FC_HDR_W-1:0];
  assign data_offer = rx_fc_i.data - data_used_q[FC_DATA_W-1:0];
  assign hdr_bad = hdr_inf_q ? (rx_fc_i.hdr != '0) : (hdr_offer > HDR_HALF);
  assign data_bad = data_inf_q ? (rx_fc_i.data != '0) : (data_offer > DATA_HALF);

  // An initial value above half the range counts as half the range
  assign hdr_init = (init_i.hdr > HDR_HALF) ? HDR_HALF : init_i.hdr;
  assign data_init = (init_i.data > DATA_HALF) ? DATA_HALF : init_i.data;
  assign update_bad = update && (hdr_bad || data_bad);
  assign update_good = update && !hdr_bad && !data_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= 1'b0;
      hdr_inf_q   <= 1'b0;
      data_inf_q  <= 1'b0;
      hdr_adv_q   <= '0;
      hdr_used_q  <= '0;
      data_adv_q  <= '0;
      data_used_q <= '0;
    end else if (clear_i) begin
      loaded_q    <= 1'b0;
      hdr_inf_q   <= 1'b0;
      data_inf_q  <= 1'b0;
      hdr_adv_q   <= '0;
      hdr_used_q  <= '0;
      data_adv_q  <= '0;
      data_used_q <= '0;
    end else if (init_valid_i) begin
      loaded_q    <= 1'b1;
      hdr_inf_q   <= (init_i.hdr == '0);
      data_inf_q  <= (init_i.data == '0);
      hdr_adv_q   <= HDR_WIDE_W'(hdr_init);
      hdr_used_q  <= '0;
      data_adv_q  <= DATA_WIDE_W'(data_init);
      data_used_q <= '0;
    end else begin
      if (update_good && !hdr_inf_q) begin
        hdr_adv_q <= hdr_used_q + HDR_WIDE_W'(hdr_offer);
      end
      if (update_good && !data_inf_q) begin
        data_adv_q <= data_used_q + DATA_WIDE_W'(data_offer);
      end
      if (consume_i) begin
        hdr_used_q  <= hdr_used_q + 1'b1;
        data_used_q <= data_used_q + data_need;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic hdr_enough;
  logic data_enough;
  logic hdr_fits;
  logic data_fits;
  logic hdr_not_lower;
  logic data_not_lower;
  logic consume_hdr;
  logic consume_data;

  // Enough credit for this TLP, and few enough that the modular compare holds
  assign hdr_enough = hdr_inf_q || (hdr_gap >= 1);
  assign data_enough = data_inf_q || (need_data_i == '0) || (data_gap >= data_need);
  assign hdr_fits = hdr_inf_q || ((hdr_gap >= 1) && (hdr_gap - 1 <= HDR_HALF_WIDE));
  assign data_fits    = data_inf_q || (need_data_i == '0)
                     || ((data_gap >= data_need) && (data_gap - data_need <= DATA_HALF_WIDE));
  // A passing UpdateFC in this cycle that leaves at least the old gap. Its
  // offer is the new gap and is at most half the range.
  assign hdr_not_lower = hdr_inf_q || (HDR_WIDE_W'(hdr_offer) >= hdr_gap);
  assign data_not_lower = data_inf_q || (need_data_i == '0)
                       || (DATA_WIDE_W'(data_offer) >= data_gap);
  assign consume_hdr = consume_i && ok && !hdr_inf_q;
  assign consume_data = consume_i && ok && !data_inf_q && (need_data_i != '0);

`ifdef FORMAL

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Environment
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (!consume_i || ok);
    assume (need_data_i <= NEED_MAX);
  end

  // Proved
  always_comb begin
    if (rst_ni && !init_q) begin
      p_hdr_within : assert (!consume_hdr || (hdr_gap >= 1));
      p_data_within : assert (!consume_data || (data_gap >= data_need));
      p_hdr_never_over : assert (!loaded_q || hdr_inf_q || (hdr_gap >= 0));
      p_data_never_over : assert (!loaded_q || data_inf_q || (data_gap >= 0));
      p_hdr_within_update : assert (!(consume_hdr && update_good) || (hdr_offer >= 1));
      p_data_within_update :
      assert (!(consume_data && update_good) || (data_offer >= FC_DATA_W'(need_data_i)));
      p_ok_sound : assert (!ok || (loaded_q && hdr_enough && data_enough));
      p_gate_opens : assert (!(loaded_q && hdr_fits && data_fits && !update_seen) || ok);
      p_gate_opens_update :
      assert (!(loaded_q && hdr_fits && data_fits && update_seen && !hdr_bad && !data_bad
                && hdr_not_lower && data_not_lower) || ok);
      p_blocked : assert (blocked == (loaded_q && !ok));
      p_fcpe : assert (fcpe == update_bad);
    end
  end

  // Lemmas that make the proof one-step inductive: the design's counters are
  // the low bits of the wide ones, its available credits are their
  // difference, and a finite gap is at most half the range.
  always_comb begin
    if (rst_ni && !init_q) begin
      l_loaded : assert (u_dut.loaded_q == loaded_q);
      l_inf : assert ((u_dut.hdr_inf_q == hdr_inf_q) && (u_dut.data_inf_q == data_inf_q));
      l_hdr_limit : assert (u_dut.hdr_limit_q == hdr_adv_q[FC_HDR_W-1:0]);
      l_hdr_used : assert (u_dut.hdr_used_q == hdr_used_q[FC_HDR_W-1:0]);
      l_data_limit : assert (u_dut.data_limit_q == data_adv_q[FC_DATA_W-1:0]);
      l_data_used : assert (u_dut.data_used_q == data_used_q[FC_DATA_W-1:0]);
      l_hdr_avail : assert (u_dut.hdr_avail_q == FC_HDR_W'(hdr_adv_q - hdr_used_q));
      l_data_avail : assert (u_dut.data_avail_q == FC_DATA_W'(data_adv_q - data_used_q));
      l_hdr_gap : assert (!loaded_q || hdr_inf_q || (hdr_gap <= HDR_HALF_WIDE));
      l_data_gap : assert (!loaded_q || data_inf_q || (data_gap <= DATA_HALF_WIDE));
    end
  end

`else

  // Environment, checked on the stimulus
  m_consume_ok :
  assume property (@(posedge clk_i) disable iff (!rst_ni) consume_i |-> ok);
  m_need_max :
  assume property (@(posedge clk_i) disable iff (!rst_ni) need_data_i <= NEED_MAX);

  // Same properties as the proof
  p_hdr_within :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume_hdr |-> (hdr_gap >= 1));
  p_data_within :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume_data |-> (data_gap >= data_need));
  p_hdr_never_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (loaded_q && !hdr_inf_q) |-> (hdr_gap >= 0));
  p_data_never_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (loaded_q && !data_inf_q) |-> (data_gap >= 0));
  p_hdr_within_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (consume_hdr && update_good) |-> (hdr_offer >= 1));
  p_data_within_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (consume_data && update_good) |-> (data_offer >= FC_DATA_W'(need_data_i)));
  p_ok_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ok |-> (loaded_q && hdr_enough && data_enough));
  p_gate_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (loaded_q && hdr_fits && data_fits && !update_seen) |-> ok);
  p_gate_opens_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (loaded_q && hdr_fits && data_fits && update_seen && !hdr_bad && !data_bad
       && hdr_not_lower && data_not_lower) |-> ok);
  p_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blocked == (loaded_q && !ok));
  p_fcpe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fcpe == update_bad);


  // Lemmas of the proof
  l_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.loaded_q == loaded_q);
  l_inf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.hdr_inf_q == hdr_inf_q) && (u_dut.data_inf_q == data_inf_q));
  l_hdr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.hdr_limit_q == hdr_adv_q[FC_HDR_W-1:0]) && (u_dut.hdr_used_q == hdr_used_q[FC_HDR_W-1:0]));
  l_data_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.data_limit_q == data_adv_q[FC_DATA_W-1:0])
      && (u_dut.data_used_q == data_used_q[FC_DATA_W-1:0]));
  l_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loaded_q |-> ((hdr_inf_q || (hdr_gap <= HDR_HALF_WIDE)) && (data_inf_q || (data_gap <= DATA_HALF_WIDE))));
  l_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.hdr_avail_q == FC_HDR_W'(hdr_adv_q - hdr_used_q))
      && (u_dut.data_avail_q == FC_DATA_W'(data_adv_q - data_used_q)));

`endif

endmodule
