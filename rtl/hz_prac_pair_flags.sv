// =============================================================================
// hz_prac_pair_flags.sv : one flag per (domain, bank) pair
// =============================================================================

module hz_prac_pair_flags
  import hz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Clear every pair of a rank. A set in the same cycle wins for its pair.
    input logic [NUM_RANKS-1:0] i_clear_rank,

    input logic      i_set_valid,
    input domain_t   i_set_domain,
    input bank_idx_t i_set_bank,

    output logic [NUM_DOMAINS*NUM_BANKS-1:0] o_flags,
    output logic [NUM_DOMAINS*NUM_BANKS-1:0] o_flags_nxt
);

  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;

  logic [PAIRS-1:0] flags_r;
  logic [PAIRS-1:0] flags_nxt;

  always_comb begin
    flags_nxt = flags_r & ~rank_pairs(i_clear_rank);
    if (i_set_valid) begin
      flags_nxt[{i_set_domain, i_set_bank}] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
    end else begin
      flags_r <= flags_nxt;
    end
  end

  assign o_flags     = flags_r;
  assign o_flags_nxt = flags_nxt;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_set_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_valid |-> !$isunknown(
      {i_set_domain, i_set_bank}
  ));
`endif

endmodule
