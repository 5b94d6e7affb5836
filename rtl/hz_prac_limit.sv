// =============================================================================
// hz_prac_limit.sv : per-pair limit flags and set pulse
// =============================================================================

module hz_prac_limit
  import hz_pkg::*;
  import hz_refresh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Count update of one pair, with the limit that applies to it
    input logic                    i_upd_valid,
    input domain_t                 i_upd_domain,
    input bank_idx_t               i_upd_bank,
    input logic      [COUNT_W-1:0] i_upd_count,
    input logic      [COUNT_W-1:0] i_limit,
    input logic                    i_limit_on,

    // Clear every pair of a rank; a clear wins over a set of that rank
    input logic [NUM_RANKS-1:0] i_clear_rank,

    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at,
    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at_nxt,
    output logic                                  o_set_valid,
    output domain_t                               o_set_domain,
    output bank_idx_t                             o_set_bank
);

  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;

  // ===========================================================================
  // At-limit vector
  // ===========================================================================
  logic      [        PAIRS-1:0] at_r;
  logic      [        PAIRS-1:0] at_nxt;
  logic      [$clog2(PAIRS)-1:0] upd_pair;
  logic      [       RANK_W-1:0] upd_rank;
  logic                          reach;
  logic                          set_valid_r;
  domain_t                       set_domain_r;
  bank_idx_t                     set_bank_r;

  assign upd_pair = {i_upd_domain, i_upd_bank};
  assign upd_rank = i_upd_bank[BANK_W-1];
  assign reach    = i_upd_valid && i_limit_on && !i_clear_rank[upd_rank] &&
                    (i_upd_count >= i_limit) && !at_r[upd_pair];

  always_comb begin
    at_nxt = at_r & ~rank_pairs(i_clear_rank);
    if (reach) begin
      at_nxt[upd_pair] = 1'b1;
    end
  end

  // ===========================================================================
  // Set pulse
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_r         <= '0;
      set_valid_r  <= 1'b0;
      set_domain_r <= '0;
      set_bank_r   <= '0;
    end else begin
      at_r         <= at_nxt;
      set_valid_r  <= reach;
      set_domain_r <= i_upd_domain;
      set_bank_r   <= i_upd_bank;
    end
  end

  assign o_at         = at_r;
  assign o_at_nxt     = at_nxt;
  assign o_set_valid  = set_valid_r;
  assign o_set_domain = set_domain_r;
  assign o_set_bank   = set_bank_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_set_marks_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_valid_r |-> at_r[{
    set_domain_r, set_bank_r
  }]);
  a_set_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_valid_r |-> $past(i_upd_valid));
`endif

endmodule
