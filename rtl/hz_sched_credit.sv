// =============================================================================
// hz_sched_credit.sv : per-domain share credit counters
// =============================================================================

module hz_sched_credit
  import hz_pkg::*;
(
  input logic     i_clk,
  input logic     i_rst_n,
  input dom_cfg_t i_dom_cfg       [NUM_DOMAINS],
  input logic     i_interval_start,

  // Grant that costs one credit, charged in the cycle it is visible
  input logic    i_charge_valid,
  input domain_t i_charge_domain,

  // Domains with live work of the current direction (stage 1)
  input logic [NUM_DOMAINS-1:0] i_dom_live,

  // Credit for the next cycle, and credit that the next grant uses up
  output logic [NUM_DOMAINS-1:0] o_credit,
  output logic [NUM_DOMAINS-1:0] o_credit_last,

  // Reload in this cycle
  output logic o_reload
);

  typedef logic [WEIGHT_W-1:0] credit_t;

  credit_t                   credit_r        [NUM_DOMAINS];
  credit_t                   credit_nxt      [NUM_DOMAINS];
  logic    [NUM_DOMAINS-1:0] charge;
  logic    [NUM_DOMAINS-1:0] credit_left;
  logic    [NUM_DOMAINS-1:0] credit_last_nxt;
  logic    [NUM_DOMAINS-1:0] credit_last_r;
  logic    [NUM_DOMAINS-1:0] dom_live_r;
  logic                      reload;

  // ===========================================================================
  // Credit left after the visible grant
  // ===========================================================================
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      charge[d]      = i_charge_valid && (i_charge_domain == domain_t'(d));
      credit_left[d] = (credit_r[d] > credit_t'(charge[d]));
    end
  end

  // ===========================================================================
  // Charge and reload
  // ===========================================================================
  // Live work counts whether or not bank timing lets it issue yet, so a
  // backlogged domain waiting for its rows still holds back the reload. The
  // grant that used up the last credit belongs to the old round, so a reload
  // loads the full value, and stage 1 sees the new round in the reload cycle.
  // A weight set to 0 drops the domain's credit in the cycle it goes live.
  assign reload   = i_interval_start || !(|(dom_live_r & credit_left));
  assign o_reload = reload;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (reload) begin
        credit_nxt[d] = i_dom_cfg[d].weight;
      end else if (credit_left[d] && (i_dom_cfg[d].weight != '0)) begin
        credit_nxt[d] = credit_r[d] - credit_t'(charge[d]);
      end else begin
        credit_nxt[d] = '0;
      end
      o_credit[d]        = (credit_nxt[d] != '0);
      credit_last_nxt[d] = (credit_nxt[d] == credit_t'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        credit_r[d] <= '0;
      end
      credit_last_r <= '0;
      dom_live_r    <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        credit_r[d] <= credit_nxt[d];
      end
      credit_last_r <= credit_last_nxt;
      dom_live_r    <= i_dom_live;
    end
  end

  assign o_credit_last = credit_last_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Compared through registers only, so every term is sampled at one edge
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_check
    credit_t credit_prev;
    credit_t value_prev;
    logic    reload_prev;
    logic    charge_prev;
    logic    prev_valid;

    always_ff @(posedge i_clk) begin
      prev_valid  <= i_rst_n;
      credit_prev <= credit_r[d];
      value_prev  <= i_dom_cfg[d].weight;
      reload_prev <= reload;
      charge_prev <= charge[d];
    end

    a_credit_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     prev_valid && reload_prev |-> credit_r[d] == value_prev);
    a_credit_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     prev_valid && !reload_prev && !charge_prev |->
                                     credit_r[d] == ((value_prev != '0) ? credit_prev : '0));
    a_credit_dec :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     prev_valid && !reload_prev && charge_prev |->
                                     credit_r[d] == (((credit_prev != '0) && (value_prev != '0)) ?
                                                     credit_prev - 1'b1 : '0));
  end
`endif

endmodule
