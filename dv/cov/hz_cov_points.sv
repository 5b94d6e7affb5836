// =============================================================================
// hz_cov_points.sv : test plan cover points on the top level
// =============================================================================

module hz_cov_points
  import hz_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input timing_cfg_t            i_timing,
  input ctrl_cfg_t              i_ctrl,
  input dom_cfg_t               i_dom_cfg     [NUM_DOMAINS],
  input issued_t                i_issued1,
  input logic                   i_alert_n,
  input logic                   i_episode_active,
  input logic                   i_evt_episode,
  input logic                   i_act_stop,
  input logic                   i_write_mode,
  input logic [RQ_CNT_W-1:0]    i_rq_count,
  input logic [WQ_CNT_W-1:0]    i_wq_count,
  input entry_t                 i_wq_entry    [WQ_DEPTH],
  input logic [NUM_DOMAINS-1:0] i_wr_dom_at_cap,
  input logic [NUM_BANKS-1:0]   i_bank_open,
  input logic                   i_interval_start,
  input logic                   i_throttle_set_valid,
  input logic [NUM_DOMAINS-1:0] i_dom_at_budget,
  input logic                   i_quota_set_valid,
  input logic                   i_evt_quota_over,
  input logic                   i_evt_alert_periodic,
  input logic                   i_prd_late,
  input logic                   i_bvalid,
  input logic                   i_bready,
  input logic [1:0]             i_bresp,
  input logic                   i_rvalid,
  input logic                   i_rready,
  input logic [1:0]             i_rresp,
  input logic                   i_psel,
  input logic                   i_penable,
  input logic                   i_pready,
  input logic                   i_pwrite,
  input logic                   i_pslverr
);

  // ===========================================================================
  // Row slot decode
  // ===========================================================================
  localparam int REF_SPAN_W = TIM_W - 3 + 1;
  localparam int GAP_W      = 4;

  slot_t            row_slot;
  logic [TIM_W:0]   ref_nck;
  logic  is_refab;
  logic  is_refsb;
  logic  is_rfm;

  assign row_slot = i_issued1.slot;
  assign is_refab = row_slot.valid && (row_slot.cmd == CMD_REFAB);
  assign is_refsb = row_slot.valid && (row_slot.cmd == CMD_REFSB);
  assign is_rfm   = row_slot.valid && (row_slot.cmd == CMD_RFMAB);
  assign ref_nck  = {1'b0, is_refab ? i_timing.t_rfc1 : i_timing.t_rfcsb} + (TIM_W + 1)'(7);

  // ===========================================================================
  // Refresh in progress per rank
  // ===========================================================================
  // The span is kept in controller cycles, rounded up from nCK
  logic [REF_SPAN_W-1:0] ref_busy_r [NUM_RANKS];
  logic [NUM_RANKS-1:0]  ref_busy;

  always_ff @(posedge i_clk) begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (!i_rst_n) begin
        ref_busy_r[rank] <= '0;
      end else if ((is_refab || is_refsb) && (row_slot.rank == RANK_W'(rank))) begin
        ref_busy_r[rank] <= REF_SPAN_W'(ref_nck >> 3);
      end else if (ref_busy_r[rank] != '0) begin
        ref_busy_r[rank] <= ref_busy_r[rank] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      ref_busy[rank] = (ref_busy_r[rank] != '0);
    end
  end

  // ===========================================================================
  // Refreshes per rank and interval
  // ===========================================================================
  // A rank that saw no refresh in a whole interval has postponed one, and a
  // rank that takes more than one interval's worth has pulled one in
  logic [GAP_W-1:0] intervals_r [NUM_RANKS];
  logic [GAP_W-1:0] refs_r      [NUM_RANKS];
  logic [NUM_RANKS-1:0] ref_seen_r;
  logic [NUM_RANKS-1:0] ref_now;
  logic [NUM_RANKS-1:0] ref_postponed;
  logic [NUM_RANKS-1:0] ref_pulled_in;
  logic [GAP_W-1:0]     refs_per_interval;

  assign refs_per_interval = i_ctrl.ref_same_bank ? GAP_W'(BANKS_PER_BG) : GAP_W'(1);

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      ref_now[rank]       = (is_refab || is_refsb) && (row_slot.rank == RANK_W'(rank));
      ref_postponed[rank] = ref_now[rank] && ref_seen_r[rank] && (intervals_r[rank] >= GAP_W'(2));
      ref_pulled_in[rank] = ref_now[rank] && ref_seen_r[rank] && (intervals_r[rank] == '0) &&
                            (refs_r[rank] >= refs_per_interval);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (!i_rst_n) begin
        intervals_r[rank] <= '0;
        refs_r[rank]      <= '0;
        ref_seen_r[rank]  <= 1'b0;
      end else if (ref_now[rank]) begin
        intervals_r[rank] <= '0;
        refs_r[rank]      <= (intervals_r[rank] == '0) ? refs_r[rank] + 1'b1 : GAP_W'(1);
        ref_seen_r[rank]  <= 1'b1;
      end else if (i_interval_start && (intervals_r[rank] != '1)) begin
        intervals_r[rank] <= intervals_r[rank] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Episode, ALERT and direction history
  // ===========================================================================
  logic                alert_n_r;
  logic                episode_r;
  logic                write_mode_r;
  logic                wr_urgent_r;
  logic                wr_starving_r;
  logic                wr_cap_r;
  logic [WQ_CNT_W-1:0] wq_count_r;
  logic [BUDGET_W-1:0] budget_r [NUM_DOMAINS];
  logic                budget_changed;
  logic                alert_fall;
  logic                wr_urgent;
  logic                wr_starving;
  logic                turn_to_write;
  logic                turn_to_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_n_r     <= 1'b1;
      episode_r     <= 1'b0;
      write_mode_r  <= 1'b0;
      wr_urgent_r   <= 1'b0;
      wr_starving_r <= 1'b0;
      wr_cap_r      <= 1'b0;
      wq_count_r    <= '0;
    end else begin
      alert_n_r     <= i_alert_n;
      episode_r     <= i_episode_active;
      write_mode_r  <= i_write_mode;
      wr_urgent_r   <= wr_urgent;
      wr_starving_r <= wr_starving;
      wr_cap_r      <= |i_wr_dom_at_cap;
      wq_count_r    <= i_wq_count;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (!i_rst_n) begin
        budget_r[domain] <= '0;
      end else begin
        budget_r[domain] <= i_dom_cfg[domain].budget;
      end
    end
  end

  always_comb begin
    budget_changed = 1'b0;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      budget_changed |= (budget_r[domain] != i_dom_cfg[domain].budget);
    end
  end

  always_comb begin
    wr_urgent   = 1'b0;
    wr_starving = 1'b0;
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      wr_urgent   |= i_wq_entry[entry].pending && i_wq_entry[entry].urgent;
      wr_starving |= i_wq_entry[entry].pending && i_wq_entry[entry].starving;
    end
  end

  assign alert_fall    = alert_n_r && !i_alert_n;
  assign turn_to_write = !write_mode_r && i_write_mode;
  assign turn_to_read  = write_mode_r && !i_write_mode;

  // ===========================================================================
  // ALERT corner cases and episodes
  // ===========================================================================
  c_alert_in_refresh: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_episode && !episode_r && (ref_busy != '0));
  c_alert_in_refab: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_episode && !episode_r && (ref_busy != '0) && !i_ctrl.ref_same_bank);
  c_alert_in_refsb: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_episode && !episode_r && (ref_busy != '0) && i_ctrl.ref_same_bank);
  c_alert_second_in_burst: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    alert_fall && i_episode_active && i_act_stop);
  c_alert_writes_turnaround: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_episode_active && (turn_to_write || turn_to_read) && (i_wq_count != '0));
  c_alert_writes_pending: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_episode && i_write_mode && (i_wq_count != '0));
  c_episode_first: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_episode && !episode_r);
  c_episode_followon: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_episode && episode_r);
  c_episode_rfm_1: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_rfm && i_episode_active && !i_ctrl.periodic && (i_ctrl.rfm_count == RFM_CNT_1));
  c_episode_rfm_2: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_rfm && i_episode_active && !i_ctrl.periodic && (i_ctrl.rfm_count == RFM_CNT_2));
  c_episode_rfm_4: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_rfm && i_episode_active && !i_ctrl.periodic && (i_ctrl.rfm_count == RFM_CNT_4));
  c_alert_periodic: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_alert_periodic);
  c_periodic_rfm: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_rfm && i_ctrl.periodic && !i_episode_active);
  c_periodic_late: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prd_late);

  // ===========================================================================
  // Configuration changes and reset
  // ===========================================================================
  c_budget_change_in_flight: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    budget_changed && ((i_rq_count != '0) || (i_wq_count != '0)));
  c_reset_banks_open: cover property (@(posedge i_clk)
    !i_rst_n && (i_bank_open != '0));
  c_reset_requests_queued: cover property (@(posedge i_clk)
    !i_rst_n && ((i_rq_count != '0) || (i_wq_count != '0)));

  // ===========================================================================
  // Refresh kinds with postponement and pull-in
  // ===========================================================================
  c_refab: cover property (@(posedge i_clk) disable iff (!i_rst_n) is_refab);
  c_refsb: cover property (@(posedge i_clk) disable iff (!i_rst_n) is_refsb);
  c_refab_postponed: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_refab && (ref_postponed != '0));
  c_refsb_postponed: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_refsb && (ref_postponed != '0));
  c_refab_pulled_in: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_refab && (ref_pulled_in != '0));
  c_refsb_pulled_in: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_refsb && (ref_pulled_in != '0));
  c_rfm_after_refresh: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    is_rfm && (ref_busy_r[row_slot.rank] == REF_SPAN_W'(1)));

  // ===========================================================================
  // Error responses
  // ===========================================================================
  c_bresp_slverr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && i_bready && (i_bresp == RESP_SLVERR));
  c_bresp_decerr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && i_bready && (i_bresp == RESP_DECERR));
  c_rresp_slverr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && i_rready && (i_rresp == RESP_SLVERR));
  c_rresp_decerr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && i_rready && (i_rresp == RESP_DECERR));
  c_pslverr_write: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && i_pready && i_pwrite && i_pslverr);
  c_pslverr_read: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && i_pready && !i_pwrite && i_pslverr);

  // ===========================================================================
  // Direction triggers
  // ===========================================================================
  c_dir_write_high: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_to_write && (wq_count_r >= i_ctrl.wq_high));
  c_dir_write_urgent: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_to_write && (wq_count_r < i_ctrl.wq_high) && wr_urgent_r);
  c_dir_write_starving: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_to_write && (wq_count_r < i_ctrl.wq_high) && !wr_urgent_r && wr_starving_r);
  c_dir_write_cap: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_to_write && (wq_count_r < i_ctrl.wq_high) && !wr_urgent_r && !wr_starving_r &&
    wr_cap_r);
  c_dir_write_idle: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_to_write && (wq_count_r < i_ctrl.wq_high) && !wr_urgent_r && !wr_starving_r &&
    !wr_cap_r);
  c_dir_read_low: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_to_read && (wq_count_r <= i_ctrl.wq_low));
  c_dir_read_no_write: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    turn_to_read && (wq_count_r > i_ctrl.wq_low));

  // ===========================================================================
  // Throttling and quota states
  // ===========================================================================
  c_throttle_set: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_throttle_set_valid);
  c_throttle_two_domains: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(i_dom_at_budget) >= 2);
  c_throttle_released: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_interval_start && (i_dom_at_budget != '0));
  c_quota_set: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quota_set_valid);
  c_quota_over: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_quota_over);

endmodule
