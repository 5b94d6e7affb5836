// =============================================================================
// hz_prac_budget.sv : per-domain activation budgets per bank
// =============================================================================

module hz_prac_budget
  import hz_pkg::*;
  import hz_refresh_pkg::*;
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
    output logic      [          NUM_DOMAINS-1:0] o_dom_at_budget
);

  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;

  // ===========================================================================
  // Counts for the current interval
  // ===========================================================================
  logic                    upd_valid;
  domain_t                 upd_domain;
  bank_idx_t               upd_bank;
  logic      [COUNT_W-1:0] upd_count;

  // Counts are compared one cycle after their write, so a write in the
  // boundary cycle meets the budget applied there. An update seen in the
  // boundary cycle was written in the old interval and is dropped.
  hz_prac_count u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_act_valid (i_act_valid),
      .i_act_domain(i_act_domain),
      .i_act_bank  (i_act_bank),
      .i_clear_all (i_interval_start),
      .i_clear_rank('0),
      .o_upd_valid (upd_valid),
      .o_upd_domain(upd_domain),
      .o_upd_bank  (upd_bank),
      .o_upd_count (upd_count)
  );

  // ===========================================================================
  // At-budget vector and throttle
  // ===========================================================================
  logic      [        PAIRS-1:0] at_budget_r;
  logic      [        PAIRS-1:0] at_budget_nxt;
  logic      [  NUM_DOMAINS-1:0] dom_at_budget_r;
  logic      [$clog2(PAIRS)-1:0] upd_pair;
  logic      [     BUDGET_W-1:0] upd_budget;
  logic                          reach;
  logic                          set_valid_r;
  domain_t                       set_domain_r;
  bank_idx_t                     set_bank_r;

  assign upd_pair = {upd_domain, upd_bank};
  assign upd_budget = i_budget[upd_domain];
  assign reach      = upd_valid && (upd_budget != '0) && (upd_count >= upd_budget) &&
                      !at_budget_r[upd_pair] && !i_interval_start;

  always_comb begin
    at_budget_nxt = at_budget_r;
    if (i_interval_start) begin
      at_budget_nxt = '0;
    end else if (reach) begin
      at_budget_nxt[upd_pair] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_budget_r     <= '0;
      dom_at_budget_r <= '0;
      set_valid_r     <= 1'b0;
      set_domain_r    <= '0;
      set_bank_r      <= '0;
    end else begin
      at_budget_r <= at_budget_nxt;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        dom_at_budget_r[d] <= |at_budget_nxt[d*NUM_BANKS+:NUM_BANKS];
      end
      set_valid_r  <= reach;
      set_domain_r <= upd_domain;
      set_bank_r   <= upd_bank;
    end
  end

  assign o_at_budget           = at_budget_r;
  assign o_dom_at_budget       = dom_at_budget_r;
  assign o_throttle_set_valid  = set_valid_r;
  assign o_throttle_set_domain = set_domain_r;
  assign o_throttle_set_bank   = set_bank_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_set_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_throttle_set_valid |-> o_at_budget[{
    o_throttle_set_domain, o_throttle_set_bank
  }]);
  a_clear_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_interval_start |=> (o_at_budget == '0));
  a_no_set_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                          i_interval_start |=> !o_throttle_set_valid);
  a_set_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_throttle_set_valid |-> $past(
      upd_valid
  ));
`endif

endmodule
