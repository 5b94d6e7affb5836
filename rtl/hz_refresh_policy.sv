// =============================================================================
// hz_refresh_policy.sv : demand refresh debt, forced claims and starts
// =============================================================================

module hz_refresh_policy
  import hz_pkg::*;
  import hz_refresh_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input ctrl_cfg_t   i_ctrl,
    input timing_cfg_t i_timing,

    // Interval grid
    input logic             i_interval,
    input logic [CYC_W-1:0] i_refi_count,

    input logic [NUM_RANKS-1:0] i_rank_pending,
    input logic [NUM_RANKS-1:0] i_rfm_req,
    input logic [NUM_RANKS-1:0] i_rank_deferred,

    // Sequencer state
    input logic [NUM_RANKS-1:0] i_seq_rfm_busy,
    input logic [NUM_RANKS-1:0] i_seq_rfm_owed,
    input logic [NUM_RANKS-1:0] i_seq_idle,
    input logic [NUM_RANKS-1:0] i_seq_in_refresh,
    input logic [NUM_RANKS-1:0] i_seq_ref_hold,
    input logic [NUM_RANKS-1:0] i_seq_ref_done,
    input logic [NUM_RANKS-1:0] i_seq_slot_ref_done,

    // Refresh starts and forced claims, and the next REFsb set of each rank
    output logic [NUM_RANKS-1:0] o_ref_start,
    output logic [NUM_RANKS-1:0] o_ref_force,
    output logic [NUM_RANKS-1:0] o_ref_abort,
    output logic [     BA_W-1:0] o_ref_ba   [NUM_RANKS]
);

  logic        [NUM_RANKS-1:0] ref_start;
  logic        [NUM_RANKS-1:0] ref_force;
  logic        [     BA_W-1:0] sb_next_r      [NUM_RANKS];
  logic        [NUM_RANKS-1:0] force_r;
  logic        [NUM_RANKS-1:0] claim;

  // ===========================================================================
  // Demand refresh policy
  // ===========================================================================
  logic                        ref_enable_r;
  logic                        demand_ref;
  logic                        ref_tick;
  logic signed [   DEBT_W-1:0] debt_r         [NUM_RANKS];
  logic signed [   DEBT_W-1:0] debt_nxt       [NUM_RANKS];
  logic        [NUM_RANKS-1:0] catchup_r;
  logic        [NUM_RANKS-1:0] catchup_nxt;
  logic        [NUM_RANKS-1:0] unit_done;
  logic        [NUM_RANKS-1:0] urgent;
  logic        [NUM_RANKS-1:0] want;
  logic        [NUM_RANKS-1:0] candidate;
  logic        [NUM_RANKS-1:0] at_limit;
  logic        [NUM_RANKS-1:0] force_nxt;
  logic                        ref_turn_r;
  logic signed [   DEBT_W-1:0] postpone_limit;
  logic signed [   DEBT_W-1:0] urgent_level;
  logic signed [   DEBT_W-1:0] pullin_floor;

  assign demand_ref = i_ctrl.ref_enable && !i_ctrl.periodic;

  // No refresh starts from the ABO request until the engine has had time to
  // decide on a follow-on episode, so a follow-on RFM never waits for tRFC1
  logic [SETTLE_W:0] abo_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abo_hold_r <= '0;
    end else if (|i_seq_rfm_busy) begin
      abo_hold_r <= {1'b0, i_ctrl.abo_settle} + (SETTLE_W + 1)'(unsigned'(ABO_DECIDE_CYCLES));
    end else if (abo_hold_r != '0) begin
      abo_hold_r <= abo_hold_r - 1'b1;
    end
  end
  // The debt counts in both modes, so that a switch back to demand mode
  // continues from what the scheduled refreshes left and owes no catch-up
  assign ref_tick = i_interval && i_ctrl.ref_enable;

  // ===========================================================================
  // Forced-refresh window
  // ===========================================================================

  // A rank past its postponement limit must refresh before the next boundary.
  // The window covers two episodes of RFMs and two refresh units, because the
  // second rank may have to wait for the first rank's unit and its own episode.
  // When the window is longer than tREFI, a rank at the limit is claimed that
  // many cycles ahead of the boundary after next.
  logic [CYC_W-1:0] rfm_span_r;
  logic [CYC_W-1:0] ref_span_r;
  logic [CYC_W-1:0] extra_span_r;
  logic [CYC_W-1:0] window_r;
  logic [CYC_W-1:0] open_at_r;
  logic [  CYC_W:0] open_at2_r;
  logic             near_tick_r;
  logic             near_tick2_r;
  logic [CYC_W-1:0] rfm_cycles;
  logic [CYC_W-1:0] rfc1_cycles;
  logic [CYC_W-1:0] rfcsb_cycles;

  assign rfm_cycles   = CYC_W'(nck_to_cycles(i_timing.t_rfm));
  assign rfc1_cycles  = CYC_W'(nck_to_cycles(i_timing.t_rfc1));
  assign rfcsb_cycles = CYC_W'(nck_to_cycles(i_timing.t_rfcsb));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfm_span_r   <= '0;
      ref_span_r   <= '0;
      extra_span_r <= '0;
      window_r     <= '0;
      open_at_r    <= '0;
      open_at2_r   <= '0;
      near_tick_r  <= 1'b0;
      near_tick2_r <= 1'b0;
    end else begin
      case (i_ctrl.rfm_count)
        RFM_CNT_2: rfm_span_r <= rfm_cycles << 1;
        RFM_CNT_4: rfm_span_r <= rfm_cycles << 2;
        RFM_CNT_1: rfm_span_r <= rfm_cycles;
        default:   rfm_span_r <= rfm_cycles;
      endcase
      ref_span_r <= i_ctrl.ref_same_bank ? (rfcsb_cycles << 2) : rfc1_cycles;
      extra_span_r <= CYC_W'(i_ctrl.stop_bound) + CYC_W'(unsigned'(FORCE_MARGIN_CYCLES));
      window_r <= (rfm_span_r + ref_span_r + extra_span_r) << 1;
      open_at_r <= (window_r >= i_timing.t_refi) ? '0 : i_timing.t_refi - window_r;
      open_at2_r   <= ({1'b0, window_r} >= {i_timing.t_refi, 1'b0}) ? '0 :
                      {i_timing.t_refi, 1'b0} - {1'b0, window_r};
      near_tick_r <= (i_refi_count >= open_at_r);
      near_tick2_r <= ({1'b0, i_refi_count} >= open_at2_r);
    end
  end

  // Limits above four are treated as four
  logic [2:0] postpone_cap;
  logic [2:0] pullin_cap;

  always_comb begin
    postpone_cap   = (int'(i_ctrl.ref_postpone) > REF_LIMIT_MAX) ? 3'(unsigned'(REF_LIMIT_MAX)) :
                                                                     i_ctrl.ref_postpone;
    pullin_cap     = (int'(i_ctrl.ref_pullin) > REF_LIMIT_MAX) ? 3'(unsigned'(REF_LIMIT_MAX)) :
                                                                   i_ctrl.ref_pullin;
    postpone_limit = signed'(DEBT_W'(postpone_cap));
    pullin_floor = -signed'(DEBT_W'(pullin_cap));
    urgent_level = (postpone_cap == '0) ? DEBT_W'(1) : postpone_limit;
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_policy
    assign unit_done[r] = i_seq_slot_ref_done[r] ||
                          (i_seq_ref_done[r] && (!i_ctrl.ref_same_bank ||
                                               (sb_next_r[r] == BA_W'(unsigned'(BANKS_PER_BG - 1)))));
    assign urgent[r] = catchup_r[r] || (debt_r[r] >= urgent_level);
    assign want[r]      = demand_ref &&
                          (urgent[r] || (!i_rank_pending[r] && (debt_r[r] > pullin_floor)));
    assign at_limit[r] = demand_ref &&
                         (((debt_r[r] > postpone_limit) && near_tick_r) ||
                          ((debt_r[r] == postpone_limit) && (postpone_cap != '0) &&
                           near_tick2_r));
    assign ref_force[r] = force_r[r] || claim[r];
    assign candidate[r] = want[r] && i_seq_idle[r] && !force_r[NUM_RANKS-1-r] &&
                          (ref_force[r] || (!i_rfm_req[r] && (i_seq_rfm_busy == '0) &&
                                            (abo_hold_r == '0) && !i_rank_deferred[r]));

    // The claim is held to the end of the unit
    always_comb begin
      force_nxt[r] = force_r[r];
      if (!demand_ref || unit_done[r]) begin
        force_nxt[r] = 1'b0;
      end else if (ref_force[r]) begin
        force_nxt[r] = 1'b1;
      end
    end

    always_comb begin
      debt_nxt[r]    = debt_r[r];
      catchup_nxt[r] = catchup_r[r];
      if (i_ctrl.ref_enable && !ref_enable_r) begin
        debt_nxt[r]    = postpone_limit;
        catchup_nxt[r] = (postpone_limit != '0);
      end else begin
        if (ref_tick && !unit_done[r]) begin
          debt_nxt[r] = debt_r[r] + DEBT_W'(1);
        end else if (!ref_tick && unit_done[r]) begin
          debt_nxt[r] = debt_r[r] - DEBT_W'(1);
        end
        if (debt_nxt[r] <= 0) begin
          catchup_nxt[r] = 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        debt_r[r]    <= '0;
        catchup_r[r] <= 1'b0;
        force_r[r]   <= 1'b0;
        sb_next_r[r] <= '0;
      end else begin
        debt_r[r]    <= debt_nxt[r];
        catchup_r[r] <= catchup_nxt[r];
        force_r[r]   <= force_nxt[r];
        if (i_seq_ref_done[r] && i_ctrl.ref_same_bank) begin
          sb_next_r[r] <= sb_next_r[r] + 1'b1;
        end
      end
    end
  end

  // Only one rank holds a claim, and only while the other rank is outside any
  // refresh, so the other rank always serves an ALERT at once. A refresh that
  // still waits for opened rows gives way to the claim of the other rank. The
  // rank with the larger debt claims first, and equal debts alternate, so a
  // rank at the limit cannot hold the claim against one past it.
  logic [NUM_RANKS-1:0] claim_ready;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      claim_ready[r] = at_limit[r] && !i_seq_rfm_owed[r];
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      claim[r] = claim_ready[r] && !force_r[NUM_RANKS-1-r] &&
                 (!i_seq_in_refresh[NUM_RANKS-1-r] || i_seq_ref_hold[NUM_RANKS-1-r]) &&
                 !(claim_ready[NUM_RANKS-1-r] &&
                   ((debt_r[NUM_RANKS-1-r] > debt_r[r]) ||
                    ((debt_r[NUM_RANKS-1-r] == debt_r[r]) && (ref_turn_r == (r == 0)))));
    end
  end

  // One rank starts a refresh at a time, forced first, urgent next, then
  // alternating. The order is taken before the other rank's tRFC window is
  // checked, because a rank inside its own window is a candidate and would
  // otherwise start again and again while the other rank waits for it.
  logic [NUM_RANKS-1:0] first;

  always_comb begin
    first = candidate;
    if (candidate[0] && candidate[1]) begin
      if (ref_force[0] != ref_force[1]) begin
        first = ref_force;
      end else if (urgent[0] != urgent[1]) begin
        first = urgent;
      end else begin
        first[0] = !ref_turn_r;
        first[1] = ref_turn_r;
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      ref_start[r] = first[r] && !i_seq_in_refresh[NUM_RANKS-1-r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_enable_r <= 1'b0;
      ref_turn_r   <= 1'b0;
    end else begin
      ref_enable_r <= i_ctrl.ref_enable;
      if (ref_start[0]) begin
        ref_turn_r <= 1'b1;
      end else if (ref_start[1]) begin
        ref_turn_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // A rank's refresh gives way to a claim or a forced refresh of the other rank
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_out
    assign o_ref_abort[r] = force_r[NUM_RANKS-1-r] || claim[NUM_RANKS-1-r];
    assign o_ref_ba[r]    = sb_next_r[r];
  end

  assign o_ref_start = ref_start;
  assign o_ref_force = ref_force;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(force_r[0] && force_r[1]));
  a_one_ref_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ref_start[0] && ref_start[1]));

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_assert
    a_debt_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    (debt_r[r] >= -DEBT_W'(REF_LIMIT_MAX)) &&
                                    (debt_r[r] <= DEBT_W'(REF_LIMIT_MAX + 1)));
  end
`endif

endmodule
