// =============================================================================
// hz_fv_alert_rfm.sv : ALERT-to-RFM bound harness
// =============================================================================

module hz_fv_alert_rfm
  import hz_pkg::*;
#(
    parameter int STOP_BOUND = -1  // -1 takes the stop bound from i_stop_bound
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_alert_n,

    // Configuration, sampled while in reset
    input logic [2:0] i_stop_bound,
    input logic [1:0] i_rfm_count,
    input logic [1:0] i_settle,
    input logic       i_ref_enable,
    input logic       i_ref_same_bank,
    input logic [2:0] i_ref_postpone,
    input logic [2:0] i_ref_pullin,

    // Scheduler choices
    input logic                 i_col_valid,
    input logic                 i_col_write,
    input logic                 i_col_auto_pre,
    input logic [          1:0] i_col_bank,
    input logic                 i_row_valid,
    input logic                 i_row_act,
    input logic [          1:0] i_row_bank,
    input logic [NUM_RANKS-1:0] i_rank_pending
);

  // ===========================================================================
  // Scaled timing set
  // ===========================================================================
  // Every rule is cut to about a quarter of DDR5-5600 so that the proof
  // converges. The drain (CWL + 8 + tWR) and tRAS keep their order.
  localparam timing_cfg_t TIMING_FV = '{
      t_rcd: 11'd12,
      t_rp: 11'd12,
      t_ras: 11'd24,
      t_rc: 11'd36,
      t_cl: 11'd12,
      t_cwl: 11'd12,
      t_rrd_s: 11'd8,
      t_rrd_l: 11'd8,
      t_faw: 11'd16,
      t_ccd_s: 11'd8,
      t_ccd_l: 11'd8,
      t_ccd_l_wr: 11'd8,
      t_wr: 11'd12,
      t_rtp: 11'd8,
      t_rtw: 11'd8,
      t_wtr_s: 11'd4,
      t_wtr_l: 11'd8,
      t_rtrs: 11'd2,
      t_rdrd_dr: 11'd8,
      t_wrwr_dr: 11'd8,
      t_rdwr_dr: 11'd8,
      t_wrrd_dr: 11'd8,
      t_rfc1: 11'd48,
      t_rfcsb: 11'd24,
      t_rrefd: 11'd8,
      t_rfm: 11'd40,
      t_refi: 16'd96,
      t_wrdata: 4'd1,
      t_rddata_en: 4'd1
  };

  // ===========================================================================
  // Bound
  // ===========================================================================
  localparam int SYNC_CYCLES = 3;
  localparam int BLOCK_CYCLES = 4;
  localparam int MARGIN_CYCLES = 2;
  localparam int DRAIN_CYCLES  = (int'(TIMING_FV.t_cwl) + NCK_PER_CYCLE + int'(TIMING_FV.t_wr) +
                                  NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  localparam int RP_CYCLES = (int'(TIMING_FV.t_rp) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  localparam int RFC_CYCLES = (int'(TIMING_FV.t_rfc1) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  localparam int RFCSB_CYCLES = (int'(TIMING_FV.t_rfcsb) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  localparam int BOUND_BASE = SYNC_CYCLES + BLOCK_CYCLES + DRAIN_CYCLES + RP_CYCLES + MARGIN_CYCLES;
  localparam int STOP_MAX = 7;
  localparam int MON_W = 6;
  localparam int WINDOW_W = 4;
  localparam int REF_WINDOW = RFC_CYCLES + BLOCK_COVER;

  // The four banks the scheduler may use: two ranks, two bank groups, two sets
  localparam bank_idx_t BANK_0 = {1'b0, 3'd0, 2'd0};
  localparam bank_idx_t BANK_1 = {1'b0, 3'd1, 2'd1};
  localparam bank_idx_t BANK_2 = {1'b1, 3'd0, 2'd0};
  localparam bank_idx_t BANK_3 = {1'b1, 3'd1, 2'd1};

  function automatic bank_idx_t pick_bank(logic [1:0] index);
    case (index)
      2'd0:    return BANK_0;
      2'd1:    return BANK_1;
      2'd2:    return BANK_2;
      default: return BANK_3;
    endcase
  endfunction

  function automatic logic [RANK_W-1:0] bank_rank(bank_idx_t bank);
    return bank[BANK_W-1-:RANK_W];
  endfunction

  function automatic logic [RANK_W+BG_W-1:0] bank_group(bank_idx_t bank);
    return bank[BANK_W-1:BA_W];
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Refresh is enabled once the post-reset sequence is over, as software
  // would, so that no refresh debt builds up during the quiet time.
  logic      [2:0] stop_bound_r;
  logic      [1:0] rfm_count_r;
  logic      [1:0] settle_r;
  logic            ref_enable_r;
  logic            ref_same_bank_r;
  logic      [2:0] ref_postpone_r;
  logic      [2:0] ref_pullin_r;
  ctrl_cfg_t       ctrl;
  dom_cfg_t        dom_cfg         [NUM_DOMAINS];
  rfm_cnt_e        rfm_count;
  logic            init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_bound_r    <= (STOP_BOUND < 0) ? i_stop_bound : 3'(STOP_BOUND);
      rfm_count_r     <= i_rfm_count;
      settle_r        <= i_settle;
      ref_enable_r    <= i_ref_enable;
      ref_same_bank_r <= i_ref_same_bank;
      ref_postpone_r  <= i_ref_postpone;
      ref_pullin_r    <= i_ref_pullin;
    end
  end

  always_comb begin
    case (rfm_count_r)
      2'd0:    rfm_count = RFM_CNT_1;
      2'd1:    rfm_count = RFM_CNT_2;
      default: rfm_count = RFM_CNT_4;
    endcase
  end

  always_comb begin
    ctrl                = '0;
    ctrl.enable         = 1'b1;
    ctrl.ref_enable     = ref_enable_r && init_done_r;
    ctrl.ref_same_bank  = ref_same_bank_r;
    ctrl.periodic       = 1'b0;
    ctrl.ref_postpone   = ref_postpone_r;
    ctrl.ref_pullin     = ref_pullin_r;
    ctrl.stop_bound     = 6'(stop_bound_r);
    ctrl.rfm_count      = rfm_count;
    ctrl.abo_settle     = 8'(settle_r);
    ctrl.wq_high        = 6'd24;
    ctrl.wq_low         = 6'd8;
    ctrl.rd_idle        = 16'd64;
    ctrl.wr_full_margin = 6'd4;
    ctrl.prd_period     = 16'd682;
    ctrl.prd_quiet      = 8'd32;
    ctrl.prd_act_cap    = 8'd0;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    assign dom_cfg[d] = DOM_CFG_RESET;
  end

  // ===========================================================================
  // Units under proof
  // ===========================================================================
  issued_t                                 issued0_r;
  issued_t                                 issued1_r;
  bank_ready_t                             bank_ready;
  rank_ready_t                             rank_ready;
  logic        [            NUM_BANKS-1:0] bank_open;
  logic                                    maint_reserve;
  slot_t                                   maint_cmd;
  logic        [            NUM_RANKS-1:0] act_block;
  logic        [            NUM_RANKS-1:0] col_block;
  logic        [            NUM_BANKS-1:0] bank_block;
  logic        [            NUM_RANKS-1:0] rfm_busy;
  logic        [            NUM_RANKS-1:0] rfm_demand_busy;
  logic                                    interval_start;
  logic                                    prd_late;
  logic                                    act_stop;
  logic        [            NUM_RANKS-1:0] rfm_req;
  logic        [            NUM_RANKS-1:0] prd_quiet;
  logic        [            NUM_RANKS-1:0] prd_slot;
  logic                                    episode_active;

  logic        [NUM_DOMAINS*NUM_BANKS-1:0] at_budget;
  logic                                    throttle_set_valid;
  domain_t                                 throttle_set_domain;
  bank_idx_t                               throttle_set_bank;
  logic        [          NUM_DOMAINS-1:0] dom_at_budget;
  logic        [          NUM_DOMAINS-1:0] evt_alert;
  logic                                    evt_stall_valid;
  domain_t                                 evt_stall_domain;
  logic                                    evt_rfm_valid;
  domain_t                                 evt_rfm_domain;
  logic                                    evt_episode;
  logic                                    evt_prd_rfm;
  logic                                    evt_alert_periodic;

  hz_bank_timing u_bank_timing (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_timing    (TIMING_FV),
      .i_issued0   (issued0_r),
      .i_issued1   (issued1_r),
      .o_bank_ready(bank_ready),
      .o_rank_ready(rank_ready),
      .o_bank_open (bank_open)
  );

  hz_refresh u_refresh (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctrl           (ctrl),
      .i_timing         (TIMING_FV),
      .i_issued0        (issued0_r),
      .i_issued1        (issued1_r),
      .i_rank_ready     (rank_ready),
      .i_bank_open      (bank_open),
      .i_rank_pending   (i_rank_pending),
      .i_rfm_req        (rfm_req),
      .i_prd_quiet      (prd_quiet),
      .i_prd_slot       (prd_slot),
      .o_maint_reserve  (maint_reserve),
      .o_maint_cmd      (maint_cmd),
      .o_act_block      (act_block),
      .o_col_block      (col_block),
      .o_bank_block     (bank_block),
      .o_rfm_busy       (rfm_busy),
      .o_rfm_demand_busy(rfm_demand_busy),
      .o_interval_start (interval_start),
      .o_prd_late       (prd_late)
  );

  hz_prac u_prac (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_ctrl               (ctrl),
      .i_dom_cfg            (dom_cfg),
      .i_alert_n            (i_alert_n),
      .i_issued0            (issued0_r),
      .i_issued1            (issued1_r),
      .i_interval_start     (interval_start),
      .i_rfm_busy           (rfm_busy),
      .i_rfm_demand_busy    (rfm_demand_busy),
      .o_act_stop           (act_stop),
      .o_rfm_req            (rfm_req),
      .o_prd_quiet          (prd_quiet),
      .o_prd_slot           (prd_slot),
      .o_episode_active     (episode_active),
      .o_at_budget          (at_budget),
      .o_throttle_set_valid (throttle_set_valid),
      .o_throttle_set_domain(throttle_set_domain),
      .o_throttle_set_bank  (throttle_set_bank),
      .o_dom_at_budget      (dom_at_budget),
      .o_evt_alert          (evt_alert),
      .o_evt_stall_valid    (evt_stall_valid),
      .o_evt_stall_domain   (evt_stall_domain),
      .o_evt_rfm_valid      (evt_rfm_valid),
      .o_evt_rfm_domain     (evt_rfm_domain),
      .o_evt_episode        (evt_episode),
      .o_evt_prd_rfm        (evt_prd_rfm),
      .o_evt_alert_periodic (evt_alert_periodic)
  );

  // ===========================================================================
  // Scheduler stand-in, stage 1
  // ===========================================================================
  // Any command that readiness, the blocks and the in-flight masks of the
  // real stage 1 allow may be picked, so every pick of hz_sched is covered.
  logic      s1_col_valid_r;
  logic      s1_col_write_r;
  logic      s1_col_auto_pre_r;
  bank_idx_t s1_col_bank_r;
  logic      s1_row_valid_r;
  logic      s1_row_act_r;
  bank_idx_t s1_row_bank_r;

  logic      grant_col_valid_r;
  logic      grant_col_write_r;
  logic      grant_col_auto_pre_r;
  bank_idx_t grant_col_bank_r;
  logic      grant_row_valid_r;
  logic      grant_row_act_r;
  bank_idx_t grant_row_bank_r;

  bank_idx_t col_bank;
  bank_idx_t row_bank;
  logic      bus_col;
  logic      bus_col_write;
  logic      bus_col_auto_pre;
  bank_idx_t bus_col_bank;
  logic      bus_row;
  bank_idx_t bus_row_bank;
  logic      bus_maint_rank;
  logic      bus_maint_set;
  logic      maint_mask_col;
  logic      maint_mask_row;
  logic      col_row_flight;
  logic      col_ap_flight;
  logic      col_wr_flight;
  logic      row_row_flight;
  logic      row_col_flight;
  logic      col_ok;
  logic      act_ok;
  logic      pre_ok;
  logic      s1_col_valid_nxt;
  logic      s1_row_valid_nxt;

  assign col_bank = pick_bank(i_col_bank);
  assign row_bank = pick_bank(i_row_bank);

  assign bus_col = issued0_r.slot.valid;
  assign bus_col_write = is_write_cmd(issued0_r.slot.cmd);
  assign bus_col_auto_pre = (issued0_r.slot.cmd == CMD_RDA) || (issued0_r.slot.cmd == CMD_WRA);
  assign bus_col_bank = slot_bank(issued0_r.slot);
  assign bus_row          = issued1_r.slot.valid && ((issued1_r.slot.cmd == CMD_ACT) ||
                                                     (issued1_r.slot.cmd == CMD_PRE));
  assign bus_row_bank = slot_bank(issued1_r.slot);
  assign bus_maint_rank   = issued1_r.slot.valid && ((issued1_r.slot.cmd == CMD_PREA) ||
                                                     (issued1_r.slot.cmd == CMD_REFAB) ||
                                                     (issued1_r.slot.cmd == CMD_RFMAB));
  assign bus_maint_set    = issued1_r.slot.valid && ((issued1_r.slot.cmd == CMD_PRESB) ||
                                                     (issued1_r.slot.cmd == CMD_REFSB));

  // Masks for bus cycles t and t + 1
  always_comb begin
    maint_mask_col = (issued1_r.slot.rank == bank_rank(col_bank)) &&
        (bus_maint_rank || (bus_maint_set && (issued1_r.slot.ba == col_bank[BA_W-1:0])));
    maint_mask_row = (issued1_r.slot.rank == bank_rank(row_bank)) &&
        (bus_maint_rank || (bus_maint_set && (issued1_r.slot.ba == row_bank[BA_W-1:0])));

    col_row_flight = (bus_row && (bus_row_bank == col_bank)) ||
                     (grant_row_valid_r && (grant_row_bank_r == col_bank));
    col_ap_flight  = (bus_col && bus_col_auto_pre && (bus_col_bank == col_bank)) ||
                     (grant_col_valid_r && grant_col_auto_pre_r && (grant_col_bank_r == col_bank));
    if (i_col_write) begin
      col_wr_flight = (bus_col && bus_col_write && (bank_group(bus_col_bank) == bank_group(col_bank)
                       )) || (grant_col_valid_r && grant_col_write_r &&
                              (bank_group(grant_col_bank_r) == bank_group(col_bank)));
    end else begin
      col_wr_flight = (bus_col && bus_col_write && (bank_rank(bus_col_bank) == bank_rank(col_bank)))
          || (grant_col_valid_r && grant_col_write_r &&
              (bank_rank(grant_col_bank_r) == bank_rank(col_bank)));
    end

    row_row_flight = (bus_row && (bus_row_bank == row_bank)) ||
                     (grant_row_valid_r && (grant_row_bank_r == row_bank));
    row_col_flight = (bus_col && (bus_col_bank == row_bank)) ||
                     (grant_col_valid_r && (grant_col_bank_r == row_bank));
  end

  // Permissions
  always_comb begin
    col_ok = (i_col_write ? bank_ready.wr[col_bank] : bank_ready.rd[col_bank]) &&
             bank_open[col_bank] && !bank_block[col_bank] && !col_block[bank_rank(col_bank)] &&
        !col_row_flight && !col_ap_flight && !col_wr_flight && !maint_mask_col;
    act_ok = bank_ready.act[row_bank] && !bank_open[row_bank] && !bank_block[row_bank] &&
             !act_block[bank_rank(row_bank)] && !act_stop && !row_row_flight && !maint_mask_row;
    pre_ok = bank_ready.pre[row_bank] && bank_open[row_bank] && !bank_block[row_bank] &&
             !act_block[bank_rank(row_bank)] && !col_block[bank_rank(row_bank)] &&
        !row_row_flight && !row_col_flight && !maint_mask_row;

    s1_col_valid_nxt = i_col_valid && col_ok;
    s1_row_valid_nxt = i_row_valid && (i_row_act ? act_ok : pre_ok) &&
                       !(s1_col_valid_nxt && (col_bank == row_bank));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_col_valid_r    <= 1'b0;
      s1_col_write_r    <= 1'b0;
      s1_col_auto_pre_r <= 1'b0;
      s1_col_bank_r     <= '0;
      s1_row_valid_r    <= 1'b0;
      s1_row_act_r      <= 1'b0;
      s1_row_bank_r     <= '0;
    end else begin
      s1_col_valid_r    <= s1_col_valid_nxt;
      s1_col_write_r    <= i_col_write;
      s1_col_auto_pre_r <= i_col_auto_pre;
      s1_col_bank_r     <= col_bank;
      s1_row_valid_r    <= s1_row_valid_nxt;
      s1_row_act_r      <= i_row_act;
      s1_row_bank_r     <= row_bank;
    end
  end

  // ===========================================================================
  // Scheduler stand-in, stage 2
  // ===========================================================================
  // Candidates that conflict with the previous grant (bus cycle t + 2) are
  // dropped, and no row grant follows a maintenance reserve.
  logic grant_col_valid_nxt;
  logic grant_row_valid_nxt;
  logic col_conflict;
  logic row_conflict;

  always_comb begin
    col_conflict = (grant_row_valid_r && (grant_row_bank_r == s1_col_bank_r)) ||
                   (grant_col_valid_r && grant_col_auto_pre_r &&
                    (grant_col_bank_r == s1_col_bank_r)) ||
                   (grant_col_valid_r && grant_col_write_r && s1_col_write_r &&
                    (bank_group(grant_col_bank_r) == bank_group(s1_col_bank_r))) ||
        (grant_col_valid_r && grant_col_write_r && !s1_col_write_r &&
         (bank_rank(grant_col_bank_r) == bank_rank(s1_col_bank_r)));
    row_conflict = (grant_row_valid_r && (grant_row_bank_r == s1_row_bank_r)) ||
                   (grant_col_valid_r && (grant_col_bank_r == s1_row_bank_r));

    grant_col_valid_nxt = s1_col_valid_r && !col_conflict;
    grant_row_valid_nxt = s1_row_valid_r && !row_conflict && !maint_reserve &&
                          !(grant_col_valid_nxt && (s1_col_bank_r == s1_row_bank_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_col_valid_r    <= 1'b0;
      grant_col_write_r    <= 1'b0;
      grant_col_auto_pre_r <= 1'b0;
      grant_col_bank_r     <= '0;
      grant_row_valid_r    <= 1'b0;
      grant_row_act_r      <= 1'b0;
      grant_row_bank_r     <= '0;
    end else begin
      grant_col_valid_r    <= grant_col_valid_nxt;
      grant_col_write_r    <= s1_col_write_r;
      grant_col_auto_pre_r <= s1_col_auto_pre_r;
      grant_col_bank_r     <= s1_col_bank_r;
      grant_row_valid_r    <= grant_row_valid_nxt;
      grant_row_act_r      <= s1_row_act_r;
      grant_row_bank_r     <= s1_row_bank_r;
    end
  end

  // ===========================================================================
  // Issue stage, as in the command interface
  // ===========================================================================
  issued_t issued0_nxt;
  issued_t issued1_nxt;

  always_comb begin
    issued0_nxt = '0;
    if (grant_col_valid_r) begin
      issued0_nxt.slot.valid = 1'b1;
      if (grant_col_write_r) begin
        issued0_nxt.slot.cmd = grant_col_auto_pre_r ? CMD_WRA : CMD_WR;
      end else begin
        issued0_nxt.slot.cmd = grant_col_auto_pre_r ? CMD_RDA : CMD_RD;
      end
      {issued0_nxt.slot.rank, issued0_nxt.slot.bg, issued0_nxt.slot.ba} = grant_col_bank_r;
      issued0_nxt.slot.phase                                            = COL_PHASE;
      issued0_nxt.slot.trace.valid                                      = 1'b1;
      issued0_nxt.from_queue                                            = 1'b1;
      issued0_nxt.is_write                                              = grant_col_write_r;
    end

    issued1_nxt = '0;
    if (maint_cmd.valid) begin
      issued1_nxt.slot = maint_cmd;
    end else if (grant_row_valid_r) begin
      issued1_nxt.slot.valid = 1'b1;
      issued1_nxt.slot.cmd = grant_row_act_r ? CMD_ACT : CMD_PRE;
      {issued1_nxt.slot.rank, issued1_nxt.slot.bg, issued1_nxt.slot.ba} = grant_row_bank_r;
      issued1_nxt.slot.phase = ROW_PHASE;
      issued1_nxt.slot.trace.valid = 1'b1;
      issued1_nxt.from_queue = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued0_r <= '0;
      issued1_r <= '0;
    end else begin
      issued0_r <= issued0_nxt;
      issued1_r <= issued1_nxt;
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  logic                alert_n_prev_r;
  logic [WINDOW_W-1:0] ref_window_r;
  logic [         2:0] episode_hist_r;
  logic                alert_fall;
  logic                maint_quiet;
  logic                arm_quiet;
  logic                arm_any;
  logic                rfm_on_bus;
  logic                act_on_bus;
  logic                ref_on_bus;
  logic [   MON_W-1:0] bound;
  logic [   MON_W-1:0] stop_cycles;

  assign alert_fall = alert_n_prev_r && !i_alert_n;
  assign rfm_on_bus = issued1_r.slot.valid && (issued1_r.slot.cmd == CMD_RFMAB);
  assign act_on_bus = issued1_r.slot.valid && (issued1_r.slot.cmd == CMD_ACT);
  assign ref_on_bus  = issued1_r.slot.valid && ((issued1_r.slot.cmd == CMD_REFAB) ||
                                                (issued1_r.slot.cmd == CMD_REFSB));
  assign maint_quiet = !(|act_block) && !(|col_block) && !(|bank_block) && !(|rfm_busy) &&
                       (ref_window_r == '0) && !ref_on_bus;
  assign arm_any = i_rst_n && init_done_r && alert_fall && !episode_active;
  assign arm_quiet = arm_any && maint_quiet;
  assign bound = MON_W'(BOUND_BASE) + MON_W'(stop_bound_r);
  assign stop_cycles = MON_W'(SYNC_CYCLES + BLOCK_CYCLES) + MON_W'(stop_bound_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_n_prev_r <= 1'b1;
      init_done_r    <= 1'b0;
      ref_window_r   <= '0;
      episode_hist_r <= '0;
    end else begin
      alert_n_prev_r <= i_alert_n;
      if ((act_block == '0) && (col_block == '0)) begin
        init_done_r <= 1'b1;
      end
      if (ref_on_bus) begin
        ref_window_r <= WINDOW_W'(REF_WINDOW);
      end else if (ref_window_r != '0) begin
        ref_window_r <= ref_window_r - 1'b1;
      end
      episode_hist_r <= {episode_hist_r[1:0], episode_active};
    end
  end

  // First RFMab after an ALERT that finds no maintenance under way
  logic             quiet_active_r;
  logic [MON_W-1:0] quiet_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_active_r <= 1'b0;
      quiet_count_r  <= '0;
    end else if (arm_quiet && !quiet_active_r) begin
      quiet_active_r <= 1'b1;
      quiet_count_r  <= MON_W'(1);
    end else if (quiet_active_r) begin
      if (rfm_on_bus) begin
        quiet_active_r <= 1'b0;
      end else if (quiet_count_r != '1) begin
        quiet_count_r <= quiet_count_r + 1'b1;
      end
    end
  end

  // First RFMab on the subchannel after any ALERT that finds no episode
  logic             any_active_r;
  logic [MON_W-1:0] any_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_active_r <= 1'b0;
      any_count_r  <= '0;
    end else if (arm_any && !any_active_r) begin
      any_active_r <= 1'b1;
      any_count_r  <= MON_W'(1);
    end else if (any_active_r) begin
      if (rfm_on_bus) begin
        any_active_r <= 1'b0;
      end else if (any_count_r != '1) begin
        any_count_r <= any_count_r + 1'b1;
      end
    end
  end

  // Activations stay stopped from the stop bound until the episode has
  // been over for the three cycles that grants need to drain
  logic             stop_active_r;
  logic [MON_W-1:0] stop_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_active_r <= 1'b0;
      stop_count_r  <= '0;
    end else if (arm_any && !stop_active_r) begin
      stop_active_r <= 1'b1;
      stop_count_r  <= MON_W'(1);
    end else if (stop_active_r) begin
      if ((stop_count_r >= stop_cycles) && !episode_hist_r[2]) begin
        stop_active_r <= 1'b0;
      end else if (stop_count_r != '1) begin
        stop_count_r <= stop_count_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Corner cases of the ALERT bound
  // ===========================================================================
  // A refresh is in progress from its command until tRFC1 or tRFCsb has
  // passed. A write drains from its column command for the drain time. A
  // turnaround is a column of the other direction than the last one on the
  // bus, granted or picked but not yet on the bus.
  logic [WINDOW_W-1:0] refab_left_r;
  logic [WINDOW_W-1:0] refsb_left_r;
  logic [WINDOW_W-1:0] drain_left_r;
  logic                last_col_write_r;
  logic                rfm_seen_r;
  logic                refab_on_bus;
  logic                refsb_on_bus;
  logic                refab_busy;
  logic                refsb_busy;
  logic                drain_busy;
  logic                turn_to_read;
  logic                turn_to_write;
  logic                burst_open;
  logic                second_fall;

  assign refab_on_bus = issued1_r.slot.valid && (issued1_r.slot.cmd == CMD_REFAB);
  assign refsb_on_bus = issued1_r.slot.valid && (issued1_r.slot.cmd == CMD_REFSB);
  assign refab_busy = refab_on_bus || (refab_left_r != '0);
  assign refsb_busy = refsb_on_bus || (refsb_left_r != '0);
  assign drain_busy = (bus_col && bus_col_write) || (drain_left_r != '0);
  assign turn_to_read = last_col_write_r &&
      ((grant_col_valid_r && !grant_col_write_r) || (s1_col_valid_r && !s1_col_write_r));
  assign turn_to_write = !last_col_write_r &&
      ((grant_col_valid_r && grant_col_write_r) || (s1_col_valid_r && s1_col_write_r));
  assign burst_open = episode_active && (!rfm_seen_r || (rfm_busy != '0));
  assign second_fall = i_rst_n && init_done_r && alert_fall && burst_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refab_left_r     <= '0;
      refsb_left_r     <= '0;
      drain_left_r     <= '0;
      last_col_write_r <= 1'b0;
      rfm_seen_r       <= 1'b0;
    end else begin
      if (refab_on_bus) begin
        refab_left_r <= WINDOW_W'(RFC_CYCLES - 1);
      end else if (refab_left_r != '0) begin
        refab_left_r <= refab_left_r - 1'b1;
      end
      if (refsb_on_bus) begin
        refsb_left_r <= WINDOW_W'(RFCSB_CYCLES - 1);
      end else if (refsb_left_r != '0) begin
        refsb_left_r <= refsb_left_r - 1'b1;
      end
      if (bus_col && bus_col_write) begin
        drain_left_r <= WINDOW_W'(DRAIN_CYCLES - 1);
      end else if (drain_left_r != '0) begin
        drain_left_r <= drain_left_r - 1'b1;
      end
      if (bus_col) begin
        last_col_write_r <= bus_col_write;
      end
      if (!episode_active) begin
        rfm_seen_r <= 1'b0;
      end else if (rfm_on_bus) begin
        rfm_seen_r <= 1'b1;
      end
    end
  end

  // Corner found by the ALERT that is waiting for its first RFMab
  logic refab_alert_r;
  logic refsb_alert_r;
  logic turn_alert_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refab_alert_r <= 1'b0;
      refsb_alert_r <= 1'b0;
      turn_alert_r  <= 1'b0;
    end else if (arm_any && !any_active_r) begin
      refab_alert_r <= refab_busy;
      refsb_alert_r <= refsb_busy;
      turn_alert_r  <= drain_busy && (turn_to_read || turn_to_write);
    end else if (rfm_on_bus) begin
      refab_alert_r <= 1'b0;
      refsb_alert_r <= 1'b0;
      turn_alert_r  <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (quiet_active_r && !rfm_on_bus) begin
        a_quiet_bound_imm : assert (quiet_count_r < bound);
      end
      if (any_active_r && !rfm_on_bus) begin
        a_any_bound_imm : assert (any_count_r < bound);
      end
      if (stop_active_r && (stop_count_r >= stop_cycles) && episode_hist_r[2]) begin
        a_act_stopped_imm : assert (!(act_on_bus && issued1_r.from_queue));
      end
    end
  end

  // Reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_quiet_rfm : cover (quiet_active_r && rfm_on_bus && (quiet_count_r == bound - 1'b1));
      c_any_rfm : cover (any_active_r && rfm_on_bus && !quiet_active_r);
      c_last_act : cover (stop_active_r && (stop_count_r == stop_cycles - 2'd2) && act_on_bus);
      c_alert_refab : cover (arm_any && refab_busy);
      c_alert_refsb : cover (arm_any && refsb_busy);
      c_alert_second_stop : cover (second_fall && !rfm_seen_r);
      c_alert_second_burst : cover (second_fall && rfm_seen_r);
      c_alert_turn_read : cover (arm_any && drain_busy && turn_to_read);
      c_alert_turn_write : cover (arm_any && drain_busy && turn_to_write);
      c_refab_rfm : cover (any_active_r && refab_alert_r && rfm_on_bus);
      c_refsb_rfm : cover (any_active_r && refsb_alert_r && rfm_on_bus);
      c_turn_rfm : cover (any_active_r && turn_alert_r && rfm_on_bus);
    end
  end

`ifdef YOSYS
  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end
`else
  for (genvar b = 0; b <= STOP_MAX; b++) begin : g_sva
    localparam int BOUND_B = BOUND_BASE + b;
    localparam int STOP_B = SYNC_CYCLES + BLOCK_CYCLES + b;

    a_quiet_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (arm_quiet && !quiet_active_r && (int'(stop_bound_r) == b))
                                     |-> ##[1:BOUND_B] rfm_on_bus);
    a_any_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                   (arm_any && !any_active_r && (int'(stop_bound_r) == b))
                                   |-> ##[1:BOUND_B] rfm_on_bus);
    a_act_stopped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (arm_any && !stop_active_r && (int'(stop_bound_r) == b))
                                     |-> ##STOP_B (!(act_on_bus && issued1_r.from_queue)
                                                   until !episode_hist_r[2]));
  end
`endif

endmodule
