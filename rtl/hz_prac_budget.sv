// =============================================================================
// hz_prac_budget.sv : per-domain activation budgets per bank
// =============================================================================

module hz_prac_budget
  import hz_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [BUDGET_W-1:0] i_budget        [NUM_DOMAINS],
    input logic                i_interval_start,

    input logic      i_act_valid,
    input domain_t   i_act_domain,
    input bank_idx_t i_act_bank,

    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at_budget,
    output logic                                  o_throttle_set_valid,
    output domain_t                               o_throttle_set_domain,
    output bank_idx_t                             o_throttle_set_bank,
    output logic      [          NUM_DOMAINS-1:0] o_dom_at_budget,
    output logic      [            NUM_BANKS-1:0] o_act_lag
);

  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;

  // ===========================================================================
  // Counts and at-budget vector for the current interval
  // ===========================================================================
  logic      [   BUDGET_W-1:0] upd_budget;
  domain_t                     upd_domain;
  bank_idx_t                   unused_upd_bank;
  logic      [      PAIRS-1:0] at_budget_nxt;
  logic      [NUM_DOMAINS-1:0] dom_at_budget_r;

  assign upd_budget = i_budget[upd_domain];

  // Counts are compared one cycle after their write, so a write in the
  // boundary cycle meets the budget applied there. An update seen in the
  // boundary cycle was written in the old interval and is dropped.
  hz_prac_limit u_limit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_act_valid  (i_act_valid),
      .i_act_domain (i_act_domain),
      .i_act_bank   (i_act_bank),
      .i_count_clear({NUM_RANKS{i_interval_start}}),
      .i_flag_clear ({NUM_RANKS{i_interval_start}}),
      .o_upd_domain (upd_domain),
      .o_upd_bank   (unused_upd_bank),
      .i_limit      (upd_budget),
      .i_limit_on   (upd_budget != '0),
      .o_at         (o_at_budget),
      .o_at_nxt     (at_budget_nxt),
      .o_set_valid  (o_throttle_set_valid),
      .o_set_domain (o_throttle_set_domain),
      .o_set_bank   (o_throttle_set_bank),
      .o_act_lag    (o_act_lag)
  );

  // ===========================================================================
  // Domain status
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dom_at_budget_r <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        dom_at_budget_r[d] <= |at_budget_nxt[d*NUM_BANKS+:NUM_BANKS];
      end
    end
  end

  assign o_dom_at_budget = dom_at_budget_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_clear_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_interval_start |=> (o_at_budget == '0));
  a_no_set_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                          i_interval_start |=> !o_throttle_set_valid);
`endif

endmodule
