// =============================================================================
// hz_prac_limit.sv : per-pair counts, limit flags and set pulse
// =============================================================================

module hz_prac_limit
  import hz_pkg::*;
  import hz_refresh_pkg::*;
#(
    // Drive o_act_lag, which one limit unit gives for both
    parameter bit ACT_LAG = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Activation on the issued bus
    input logic      i_act_valid,
    input domain_t   i_act_domain,
    input bank_idx_t i_act_bank,

    // Restart the counts of a rank and clear its flags. A clear wins over a
    // set of that rank.
    input logic [NUM_RANKS-1:0] i_count_clear,
    input logic [NUM_RANKS-1:0] i_flag_clear,

    // Pair compared in this cycle, with the limit that applies to it
    output domain_t                 o_upd_domain,
    output bank_idx_t               o_upd_bank,
    input  logic      [COUNT_W-1:0] i_limit,
    input  logic                    i_limit_on,

    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at,
    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at_nxt,
    output logic                                  o_set_valid,
    output domain_t                               o_set_domain,
    output bank_idx_t                             o_set_bank,

    // Banks from the cycle after an ACT up to the cycle of its set pulse
    output logic      [            NUM_BANKS-1:0] o_act_lag
);

  // ===========================================================================
  // Pair counts
  // ===========================================================================
  logic                    upd_valid;
  domain_t                 upd_domain;
  bank_idx_t               upd_bank;
  logic      [COUNT_W-1:0] upd_count;

  hz_prac_count u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_act_valid (i_act_valid),
      .i_act_domain(i_act_domain),
      .i_act_bank  (i_act_bank),
      .i_clear_rank(i_count_clear),
      .o_upd_valid (upd_valid),
      .o_upd_domain(upd_domain),
      .o_upd_bank  (upd_bank),
      .o_upd_count (upd_count)
  );

  assign o_upd_domain = upd_domain;
  assign o_upd_bank   = upd_bank;

  // ===========================================================================
  // At-limit vector
  // ===========================================================================
  logic [NUM_DOMAINS*NUM_BANKS-1:0] at;
  logic                             reach;

  assign reach = upd_valid && i_limit_on && !i_flag_clear[upd_bank[BANK_W-1]] &&
                 (upd_count >= i_limit) && !at[{upd_domain, upd_bank}];

  hz_prac_pair_flags u_at (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear_rank(i_flag_clear),
      .i_set_valid (reach),
      .i_set_domain(upd_domain),
      .i_set_bank  (upd_bank),
      .o_flags     (at),
      .o_flags_nxt (o_at_nxt)
  );

  // ===========================================================================
  // Set pulse
  // ===========================================================================
  logic      set_valid_r;
  domain_t   set_domain_r;
  bank_idx_t set_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_valid_r  <= 1'b0;
      set_domain_r <= '0;
      set_bank_r   <= '0;
    end else begin
      set_valid_r  <= reach;
      set_domain_r <= upd_domain;
      set_bank_r   <= upd_bank;
    end
  end

  // ===========================================================================
  // Activation lag
  // ===========================================================================
  // A bank is in the lag from the cycle after its ACT up to the cycle of that
  // ACT's set pulse. The queue entries show a throttle one cycle after the
  // pulse, so these are the cycles in which a pair at its limit is not held yet.
  logic [NUM_BANKS-1:0] act_lag;

  if (ACT_LAG) begin : g_lag
    logic                 done_valid_r;
    logic [NUM_BANKS-1:0] act_lag_r;
    logic [NUM_BANKS-1:0] act_dec;
    logic [NUM_BANKS-1:0] done_dec;

    assign act_dec  = {NUM_BANKS{i_act_valid}} & (NUM_BANKS'(1'b1) << i_act_bank);
    assign done_dec = {NUM_BANKS{done_valid_r}} & (NUM_BANKS'(1'b1) << set_bank_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_valid_r <= 1'b0;
        act_lag_r    <= '0;
      end else begin
        done_valid_r <= upd_valid;
        act_lag_r    <= (act_lag_r & ~done_dec) | act_dec;
      end
    end

    assign act_lag = act_lag_r;
  end else begin : g_no_lag
    assign act_lag = '0;
  end

  assign o_act_lag    = act_lag;
  assign o_at         = at;
  assign o_set_valid  = set_valid_r;
  assign o_set_domain = set_domain_r;
  assign o_set_bank   = set_bank_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_set_marks_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_valid_r |-> at[{
    set_domain_r, set_bank_r
  }]);
  a_set_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_valid_r |-> $past(upd_valid));
  if (ACT_LAG) begin : g_lag_check
    a_set_in_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) set_valid_r |-> act_lag[set_bank_r]);
    a_act_after_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_act_valid |-> !act_lag[i_act_bank]);
  end
`endif

endmodule
