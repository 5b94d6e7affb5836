// =============================================================================
// hz_prac_quota.sv : periodic per-domain quotas and rotation phases
// =============================================================================

module hz_prac_quota
  import hz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Live configuration
    input logic                   i_enable,
    input logic                   i_periodic,
    input logic [  PRD_ROT_W-1:0] i_rot_len,
    input logic [    QUOTA_W-1:0] i_quota       [NUM_DOMAINS],
    input logic [PRD_PHASE_W-1:0] i_phase       [NUM_DOMAINS],
    input logic [  NUM_RANKS-1:0] i_period_start,

    // Activation on the issued bus
    input logic      i_act_valid,
    input domain_t   i_act_domain,
    input bank_idx_t i_act_bank,

    output logic      [NUM_DOMAINS*NUM_BANKS-1:0] o_at_quota,
    output logic                                  o_quota_set_valid,
    output domain_t                               o_quota_set_domain,
    output bank_idx_t                             o_quota_set_bank,
    output logic      [            NUM_RANKS-1:0] o_quota_clear,
    output logic      [NUM_RANKS*NUM_DOMAINS-1:0] o_off_phase
);

  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;
  localparam int ROT_MAX = 8;
  localparam int ROT_IDX_W = $clog2(ROT_MAX);

  // ===========================================================================
  // Period restarts
  // ===========================================================================
  // While the controller is disabled every cycle restarts both ranks, so the
  // first period after enable starts clean with period number 0.
  logic [NUM_RANKS-1:0] restart;

  assign restart = i_period_start | {NUM_RANKS{!i_enable}};

  // ===========================================================================
  // Per-rank period state
  // ===========================================================================
  // Period number modulo every rotation length from 1 to 8, so that a change
  // of ROT_LEN still gives the period number since enable modulo the new length
  logic [  NUM_RANKS-1:0] active_r;
  logic [  NUM_RANKS-1:0] active_nxt;
  logic [  NUM_RANKS-1:0] on;
  logic [    QUOTA_W-1:0] quota_r       [NUM_RANKS] [NUM_DOMAINS];
  logic [  ROT_IDX_W-1:0] period_mod_r  [NUM_RANKS] [    ROT_MAX];
  logic [  ROT_IDX_W-1:0] period_mod_nxt[NUM_RANKS] [    ROT_MAX];
  logic [  ROT_IDX_W-1:0] rot_index;
  logic [NUM_DOMAINS-1:0] off_phase_r   [NUM_RANKS];
  logic [NUM_DOMAINS-1:0] off_phase_nxt [NUM_RANKS];
  logic [NUM_DOMAINS-1:0] off_shown_r   [NUM_RANKS];

  assign rot_index = (i_rot_len == '0) ? '0 :
                     (i_rot_len > PRD_ROT_W'(unsigned'(ROT_MAX))) ? ROT_IDX_W'(ROT_MAX - 1) :
                     ROT_IDX_W'(i_rot_len - 1'b1);

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic [ROT_IDX_W-1:0] period_phase;

    // Period numbers
    for (genvar l = 0; l < ROT_MAX; l++) begin : g_mod
      always_comb begin
        period_mod_nxt[r][l] = period_mod_r[r][l];
        if (!i_enable) begin
          period_mod_nxt[r][l] = '0;
        end else if (i_period_start[r]) begin
          period_mod_nxt[r][l] = (period_mod_r[r][l] == ROT_IDX_W'(unsigned'(l))) ? '0 :
                                 period_mod_r[r][l] + 1'b1;
        end
      end
    end

    assign period_phase = period_mod_nxt[r][rot_index];

    always_comb begin
      active_nxt[r]    = active_r[r] && i_periodic;
      off_phase_nxt[r] = off_phase_r[r];
      if (restart[r]) begin
        active_nxt[r] = i_periodic;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          off_phase_nxt[r][d] = (i_phase[d] != period_phase);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[r]    <= 1'b0;
        off_phase_r[r] <= '0;
        off_shown_r[r] <= '0;
        for (int l = 0; l < ROT_MAX; l++) begin
          period_mod_r[r][l] <= '0;
        end
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          quota_r[r][d] <= QUOTA_W'(1);
        end
      end else begin
        active_r[r]    <= active_nxt[r];
        off_phase_r[r] <= off_phase_nxt[r];
        off_shown_r[r] <= active_nxt[r] ? off_phase_nxt[r] : '0;
        for (int l = 0; l < ROT_MAX; l++) begin
          period_mod_r[r][l] <= period_mod_nxt[r][l];
        end
        if (restart[r]) begin
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            quota_r[r][d] <= i_quota[d];
          end
        end
      end
    end

    assign on[r] = active_r[r] && i_periodic;
  end

  // ===========================================================================
  // Counts and at-quota vector for the current period of each rank
  // ===========================================================================
  logic      [    PAIRS-1:0] at_quota_r;
  logic      [    PAIRS-1:0] unused_at_nxt;
  logic      [NUM_BANKS-1:0] unused_act_lag;
  logic      [NUM_RANKS-1:0] quota_reset;
  domain_t                   upd_domain;
  bank_idx_t                 upd_bank;
  logic      [   RANK_W-1:0] upd_rank;
  logic                      set_valid_r;
  domain_t                   set_domain_r;
  bank_idx_t                 set_bank_r;

  assign upd_rank    = upd_bank[BANK_W-1];
  assign quota_reset = restart | {NUM_RANKS{!i_periodic}};

  // Counts are compared one cycle after their write, against the quota the
  // rank took at the start of the period of that write
  hz_prac_limit #(
      .ACT_LAG(1'b0)
  ) u_limit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_act_valid  (i_act_valid),
      .i_act_domain (i_act_domain),
      .i_act_bank   (i_act_bank),
      .i_count_clear(restart),
      .i_flag_clear (quota_reset),
      .o_upd_domain (upd_domain),
      .o_upd_bank   (upd_bank),
      .i_limit      (quota_r[upd_rank][upd_domain]),
      .i_limit_on   (on[upd_rank]),
      .o_at         (at_quota_r),
      .o_at_nxt     (unused_at_nxt),
      .o_set_valid  (set_valid_r),
      .o_set_domain (set_domain_r),
      .o_set_bank   (set_bank_r),
      .o_act_lag    (unused_act_lag)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // The phase and at-quota bits leave straight from their flops, because each
  // drives a few hundred loads in the queue. Gating them with the live mode
  // flag put that flag on those nets. The at-quota bits of a rank are cleared
  // one cycle after its clear, and each consumer ignores them while the clear
  // is high. The phase bits drop one cycle after demand mode takes effect.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_out
    assign o_off_phase[r*NUM_DOMAINS+:NUM_DOMAINS] = off_shown_r[r];
    assign o_quota_clear[r] = (restart[r] && i_periodic) ||
                              (active_r[r] && (restart[r] || !i_periodic));
  end

  assign o_at_quota         = at_quota_r;
  assign o_quota_set_valid  = set_valid_r && i_periodic && !o_quota_clear[set_bank_r[BANK_W-1]];
  assign o_quota_set_domain = set_domain_r;
  assign o_quota_set_bank   = set_bank_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_set_marks_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quota_set_valid |-> o_at_quota[{
    o_quota_set_domain, o_quota_set_bank
  }]);
  a_demand_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_periodic |-> !o_quota_set_valid);
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_check
    logic [PAIRS-1:0] own_pairs;

    assign own_pairs = rank_pairs(NUM_RANKS'(1) << r);

    a_clear_at_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      restart[r] |=> ((at_quota_r & own_pairs) == '0));
    a_pairs_only_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      ((at_quota_r & own_pairs) != '0) |-> active_r[r]);
    a_demand_phase_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      !i_periodic && !o_quota_clear[r] |->
                                      (o_off_phase[r*NUM_DOMAINS+:NUM_DOMAINS] == '0));
    a_phase_shown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      i_periodic |->
                                      (o_off_phase[r*NUM_DOMAINS+:NUM_DOMAINS] ==
                                       (on[r] ? off_phase_r[r] : '0)));
    a_demand_pairs_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      !i_periodic && !o_quota_clear[r] |->
                                      ((o_at_quota & own_pairs) == '0));
  end
  a_no_set_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quota_set_valid |-> !o_quota_clear[
      o_quota_set_bank[BANK_W-1]
  ]);
`endif

endmodule
