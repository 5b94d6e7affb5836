// =============================================================================
// hz_refresh.sv : refresh grid, maintenance sequencers and arbitration
// =============================================================================

module hz_refresh
  import hz_pkg::*;
  import hz_refresh_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input ctrl_cfg_t                   i_ctrl,
    input timing_cfg_t                 i_timing,
    input issued_t                     i_issued0,
    input issued_t                     i_issued1,
    input rank_ready_t                 i_rank_ready,
    input logic        [NUM_BANKS-1:0] i_bank_open,
    input logic        [NUM_RANKS-1:0] i_rank_pending,

    // Requests from the PRAC/ABO engine
    input logic [NUM_RANKS-1:0] i_rfm_req,
    input logic [NUM_RANKS-1:0] i_prd_quiet,
    input logic [NUM_RANKS-1:0] i_prd_slot,

    // Maintenance command and blocks
    output logic                  o_maint_reserve,
    output slot_t                 o_maint_cmd,
    output logic  [NUM_RANKS-1:0] o_act_block,
    output logic  [NUM_RANKS-1:0] o_col_block,
    output logic  [NUM_BANKS-1:0] o_bank_block,
    output logic  [NUM_RANKS-1:0] o_rfm_busy,
    output logic  [NUM_RANKS-1:0] o_rfm_demand_busy,
    output logic                  o_interval_start,
    output logic                  o_prd_late
);

  // ===========================================================================
  // Interval grid
  // ===========================================================================
  logic [CYC_W-1:0] refi_count_r;
  logic             interval_r;
  logic             refi_wrap;

  assign refi_wrap = (refi_count_r == i_timing.t_refi - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refi_count_r <= '0;
      interval_r   <= 1'b0;
    end else if (!i_ctrl.enable) begin
      refi_count_r <= '0;
      interval_r   <= 1'b0;
    end else begin
      refi_count_r <= refi_wrap ? '0 : refi_count_r + 1'b1;
      interval_r   <= refi_wrap;
    end
  end

  assign o_interval_start = interval_r;

  // ===========================================================================
  // Post-reset quiet time
  // ===========================================================================
  logic [QUIET_W-1:0] quiet_count_r;
  logic               quiet_done;

  assign quiet_done = (int'(quiet_count_r) == RESET_QUIET_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_count_r <= '0;
    end else if (!quiet_done) begin
      quiet_count_r <= quiet_count_r + 1'b1;
    end
  end

  // ===========================================================================
  // Sequencers
  // ===========================================================================
  seq_req_t                      rank_req          [NUM_RANKS];
  seq_req_t                      seq_req           [NUM_RANKS];
  logic     [     NUM_RANKS-1:0] seq_grant;
  logic     [     NUM_RANKS-1:0] seq_act_block;
  logic     [     NUM_RANKS-1:0] seq_col_block;
  logic     [BANKS_PER_RANK-1:0] seq_bank_block    [NUM_RANKS];
  logic     [     NUM_RANKS-1:0] seq_rfm_busy;
  logic     [     NUM_RANKS-1:0] seq_rfm_demand_busy;
  logic     [     NUM_RANKS-1:0] seq_rfm_owed;
  logic     [     NUM_RANKS-1:0] ref_force;
  logic     [     NUM_RANKS-1:0] seq_idle;
  logic     [     NUM_RANKS-1:0] seq_in_refresh;
  logic     [     NUM_RANKS-1:0] seq_ref_hold;
  logic     [     NUM_RANKS-1:0] seq_ref_defer;
  logic     [     NUM_RANKS-1:0] rank_deferred;
  logic     [     NUM_RANKS-1:0] seq_rfm_arm;
  logic     [     NUM_RANKS-1:0] seq_ready;
  logic     [     NUM_RANKS-1:0] seq_ref_done;
  logic     [     NUM_RANKS-1:0] seq_slot_ref_done;
  logic     [     NUM_RANKS-1:0] seq_slot_late;

  logic     [     NUM_RANKS-1:0] ref_start;
  logic     [     NUM_RANKS-1:0] ref_abort;
  logic     [          BA_W-1:0] ref_ba            [NUM_RANKS];
  logic     [     NUM_RANKS-1:0] ref_quiet_r;
  logic     [     NUM_RANKS-1:0] ref_slot_r;
  logic     [     NUM_RANKS-1:0] sched_col_stop;
  logic     [     NUM_RANKS-1:0] sched_prea;
  logic     [     NUM_BANKS-1:0] cap_block_r;
  logic     [     NUM_BANKS-1:0] opened_r;
  logic     [     NUM_BANKS-1:0] deferred_r;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_seq
    localparam int BASE = r * BANKS_PER_RANK;

    logic [BANKS_PER_BG-1:0] rdy_refsb;
    logic [BANKS_PER_BG-1:0] rdy_presb;

    // Every bank of a set carries the same set readiness, bank group 0 is used
    for (genvar ba = 0; ba < BANKS_PER_BG; ba++) begin : g_set
      assign rdy_refsb[ba] = i_rank_ready.refsb[BASE+ba];
      assign rdy_presb[ba] = i_rank_ready.presb[BASE+ba];
    end

    hz_refresh_seq u_seq (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_t_rfc1         (i_timing.t_rfc1),
        .i_t_rfcsb        (i_timing.t_rfcsb),
        .i_t_rfm          (i_timing.t_rfm),
        .i_quiet_done     (quiet_done),
        .i_rfm_count      (i_ctrl.rfm_count),
        .i_ref_start      (ref_start[r]),
        .i_ref_force      (ref_force[r]),
        .i_ref_abort      (ref_abort[r]),
        .i_ref_off        (i_ctrl.periodic),
        .i_ref_same_bank  (i_ctrl.ref_same_bank),
        .i_ref_ba         (ref_ba[r]),
        .i_rfm_req        (i_rfm_req[r]),
        .i_sched_quiet    (i_prd_quiet[r] || ref_quiet_r[r]),
        .i_sched_col_stop (sched_col_stop[r]),
        .i_sched_prea     (sched_prea[r]),
        .i_slot_rfm       (i_prd_slot[r]),
        .i_slot_ref       (ref_slot_r[r]),
        .i_rdy_prea       (i_rank_ready.prea[r]),
        .i_rdy_refab      (i_rank_ready.refab[r]),
        .i_rdy_rfmab      (i_rank_ready.rfmab[r]),
        .i_rdy_refsb      (rdy_refsb),
        .i_rdy_presb      (rdy_presb),
        .i_bank_open      (i_bank_open[BASE+:BANKS_PER_RANK]),
        .i_bank_opened    (opened_r[BASE+:BANKS_PER_RANK]),
        .o_req            (rank_req[r]),
        .i_grant          (seq_grant[r]),
        .o_act_block      (seq_act_block[r]),
        .o_col_block      (seq_col_block[r]),
        .o_bank_block     (seq_bank_block[r]),
        .o_rfm_busy       (seq_rfm_busy[r]),
        .o_rfm_demand_busy(seq_rfm_demand_busy[r]),
        .o_rfm_owed       (seq_rfm_owed[r]),
        .o_rfm_arm        (seq_rfm_arm[r]),
        .o_ready          (seq_ready[r]),
        .o_idle           (seq_idle[r]),
        .o_in_refresh     (seq_in_refresh[r]),
        .o_ref_hold       (seq_ref_hold[r]),
        .o_ref_defer      (seq_ref_defer[r]),
        .o_ref_done       (seq_ref_done[r]),
        .o_slot_ref_done  (seq_slot_ref_done[r]),
        .o_slot_late      (seq_slot_late[r])
    );

    assign rank_deferred[r] = |deferred_r[BASE+:BANKS_PER_RANK];

    assign o_bank_block[BASE+:BANKS_PER_RANK] = seq_bank_block[r] |
                                                cap_block_r[BASE+:BANKS_PER_RANK];

`ifndef SYNTHESIS
    hz_refresh_alert_check #(
        .RANK(r)
    ) u_alert_check (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_arm         (seq_rfm_arm[r]),
        .i_ready       (seq_ready[r]),
        .i_forced      (ref_force[r]),
        .i_same_bank   (i_ctrl.ref_same_bank),
        .i_stop_bound  (i_ctrl.stop_bound),
        .i_timing      (i_timing),
        .i_issued1     (i_issued1)
    );
`endif
  end

  assign o_act_block       = seq_act_block;
  assign o_col_block       = seq_col_block;
  assign o_rfm_busy        = seq_rfm_busy;
  assign o_rfm_demand_busy = seq_rfm_demand_busy;

  // ===========================================================================
  // Demand refresh policy
  // ===========================================================================
  hz_refresh_policy u_policy (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctrl             (i_ctrl),
      .i_timing           (i_timing),
      .i_interval         (interval_r),
      .i_refi_count       (refi_count_r),
      .i_rank_pending     (i_rank_pending),
      .i_rfm_req          (i_rfm_req),
      .i_rank_deferred    (rank_deferred),
      .i_seq_rfm_busy     (seq_rfm_busy),
      .i_seq_rfm_owed     (seq_rfm_owed),
      .i_seq_idle         (seq_idle),
      .i_seq_in_refresh   (seq_in_refresh),
      .i_seq_ref_hold     (seq_ref_hold),
      .i_seq_ref_done     (seq_ref_done),
      .i_seq_slot_ref_done(seq_slot_ref_done),
      .o_ref_start        (ref_start),
      .o_ref_force        (ref_force),
      .o_ref_abort        (ref_abort),
      .o_ref_ba           (ref_ba)
  );

  // ===========================================================================
  // Scheduled refresh grid
  // ===========================================================================

  // Rank 0 refreshes an eighth into each interval and rank 1 half an interval
  // later, so the two tRFC1 windows never meet. At the default settings this
  // also keeps each REFab clear of its rank's RFM slots, which sit at the
  // interval start and half an interval in.
  logic [CYC_W-1:0] ref_offset[NUM_RANKS];
  logic             prd_ref;

  assign prd_ref       = i_ctrl.enable && i_ctrl.ref_enable && i_ctrl.periodic;
  assign ref_offset[0] = i_timing.t_refi >> 3;
  assign ref_offset[1] = (i_timing.t_refi >> 3) + (i_timing.t_refi >> 1);

  // Stages of the quiet windows: activations stop at the start, columns once
  // the last row opened before that has had tRCD, and the PREA goes at a fixed
  // lead that leaves tRP and one lost arbitration before the slot
  logic [       TIM_W:0] rcd_span;
  logic [RULE_CYC_W-1:0] col_delay_r;
  logic [RULE_CYC_W-1:0] prea_lead_r;

  assign rcd_span = {1'b0, i_timing.t_rcd} + (TIM_W + 1)'(ROW_PHASE) - (TIM_W + 1)'(COL_PHASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_delay_r <= '0;
      prea_lead_r <= '0;
    end else begin
      col_delay_r <= RULE_CYC_W'((rcd_span + (TIM_W + 1)'(unsigned'(NCK_PER_CYCLE - 1))) >> 3);
      prea_lead_r <= nck_to_cycles(i_timing.t_rp) + 1'b1;
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_grid
    logic [CYC_W:0] window_end;
    logic           prd_col_stop;
    logic           prd_prea;
    logic           ref_col_stop;
    logic           ref_prea;

    hz_refresh_window u_prd_window (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_quiet    (i_prd_quiet[r]),
        .i_length   (i_ctrl.prd_quiet),
        .i_col_delay(col_delay_r),
        .i_prea_lead(prea_lead_r),
        .o_col_stop (prd_col_stop),
        .o_prea     (prd_prea)
    );

    hz_refresh_window u_ref_window (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_quiet    (ref_quiet_r[r]),
        .i_length   (i_ctrl.prd_quiet),
        .i_col_delay(col_delay_r),
        .i_prea_lead(prea_lead_r),
        .o_col_stop (ref_col_stop),
        .o_prea     (ref_prea)
    );

    assign sched_col_stop[r] = prd_col_stop || ref_col_stop;
    assign sched_prea[r]     = prd_prea || ref_prea;

    assign window_end        = {1'b0, refi_count_r} + (CYC_W + 1)'(i_ctrl.prd_quiet);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ref_quiet_r[r] <= 1'b0;
        ref_slot_r[r]  <= 1'b0;
      end else begin
        ref_quiet_r[r] <= prd_ref && (refi_count_r < ref_offset[r]) &&
                          (window_end >= {1'b0, ref_offset[r]});
        ref_slot_r[r] <= prd_ref && (refi_count_r == ref_offset[r]);
      end
    end
  end

  // ===========================================================================
  // Periodic activation cap
  // ===========================================================================

  // Activations per bank since the last RFMab of its rank. A bank at the cap
  // is blocked once it is closed, so its open row keeps serving hits, until
  // the next RFMab of the rank.
  logic [  COUNT_W-1:0] cap_count_r [NUM_BANKS];
  logic [NUM_BANKS-1:0] cap_reached;
  logic                 cap_on;
  logic                 bus_act;
  logic                 bus_rfm;

  assign cap_on  = i_ctrl.periodic && (i_ctrl.prd_act_cap != '0);
  assign bus_act = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_ACT);
  assign bus_rfm = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_RFMAB);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_cap
    localparam int RANK = b / BANKS_PER_RANK;

    assign cap_reached[b] = cap_on && (cap_count_r[b] >= i_ctrl.prd_act_cap);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cap_count_r[b] <= '0;
        cap_block_r[b] <= 1'b0;
      end else begin
        if (bus_rfm && (i_issued1.slot.rank == RANK_W'(unsigned'(RANK)))) begin
          cap_count_r[b] <= '0;
        end else if (bus_act && (slot_bank(
                i_issued1.slot
            ) == BANK_W'(unsigned'(b))) && (cap_count_r[b] != '1)) begin
          cap_count_r[b] <= cap_count_r[b] + 1'b1;
        end
        cap_block_r[b] <= cap_reached[b] && !i_bank_open[b];
      end
    end
  end

  // ===========================================================================
  // Rows opened and still waiting for their column
  // ===========================================================================
  logic bus_col;
  logic bus_pre;
  logic bus_rank_close;
  logic bus_set_close;

  assign bus_col = i_issued0.slot.valid && is_col_cmd(i_issued0.slot.cmd);
  assign bus_pre = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_PRE);
  assign bus_rank_close = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_PREA);
  assign bus_set_close = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_PRESB);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_opened
    localparam int RANK = b / BANKS_PER_RANK;
    localparam int SET = b % BANKS_PER_BG;

    logic in_rank;
    logic bank_act;
    logic bank_close;

    assign in_rank = (i_issued1.slot.rank == RANK_W'(unsigned'(RANK)));
    assign bank_act = bus_act && (slot_bank(i_issued1.slot) == BANK_W'(unsigned'(b)));
    assign bank_close = (bus_col && (slot_bank(
        i_issued0.slot
    ) == BANK_W'(unsigned'(b)))) || (bus_pre && (slot_bank(
        i_issued1.slot
    ) == BANK_W'(unsigned'(b)))) || (bus_rank_close && in_rank) ||
        (bus_set_close && in_rank && (i_issued1.slot.ba == BA_W'(unsigned'(SET))));

    // A row that made a refresh give way holds off the next refresh of its
    // rank until it has had its column or is closed, unless that refresh is
    // forced
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        opened_r[b]   <= 1'b0;
        deferred_r[b] <= 1'b0;
      end else if (bank_act) begin
        opened_r[b]   <= 1'b1;
        deferred_r[b] <= 1'b0;
      end else if (bank_close) begin
        opened_r[b]   <= 1'b0;
        deferred_r[b] <= 1'b0;
      end else if (seq_ref_defer[RANK] && opened_r[b]) begin
        deferred_r[b] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Command arbitration
  // ===========================================================================

  // Scheduled commands and RFMs first. Ties inside a class alternate between
  // the ranks, except between two scheduled jobs, where rank 0 goes first so
  // that the outcome depends on the grid alone. An RFMab wins a tie against a
  // PREA, because a rank whose RFM job started late (after a forced refresh)
  // would otherwise delay the first RFM on the subchannel by its PREA.
  logic arb_turn_r;
  logic tie;

  // Hold a REFab or REFsb while the other rank is in a refresh job or inside
  // its tRFC1 or tRFCsb window. The demand policy covers only the refreshes it
  // starts, and a scheduled REFab pushed late by its own rank's RFMs can
  // otherwise meet the other rank's.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_ref_wait
    logic ref_cmd;

    assign ref_cmd = (rank_req[r].cmd == CMD_REFAB) || (rank_req[r].cmd == CMD_REFSB);

    always_comb begin
      seq_req[r]       = rank_req[r];
      seq_req[r].valid = rank_req[r].valid && !(ref_cmd && seq_in_refresh[NUM_RANKS-1-r]);
    end
  end

  always_comb begin
    seq_grant = '0;
    tie       = 1'b0;
    if (seq_req[0].valid && seq_req[1].valid) begin
      if (seq_req[0].prio > seq_req[1].prio) begin
        seq_grant[0] = 1'b1;
      end else if (seq_req[1].prio > seq_req[0].prio) begin
        seq_grant[1] = 1'b1;
      end else if (seq_req[0].grid && seq_req[1].grid) begin
        seq_grant[0] = 1'b1;
      end else if ((seq_req[0].cmd == CMD_RFMAB) != (seq_req[1].cmd == CMD_RFMAB)) begin
        seq_grant[0] = (seq_req[0].cmd == CMD_RFMAB);
        seq_grant[1] = (seq_req[1].cmd == CMD_RFMAB);
      end else begin
        tie          = 1'b1;
        seq_grant[0] = !arb_turn_r;
        seq_grant[1] = arb_turn_r;
      end
    end else begin
      seq_grant[0] = seq_req[0].valid;
      seq_grant[1] = seq_req[1].valid;
    end
  end

  // ===========================================================================
  // Command pipeline
  // ===========================================================================
  slot_t pend_cmd_r;
  slot_t pend_cmd_nxt;
  logic  reserve_r;
  slot_t maint_cmd_r;
  logic  prd_late_r;

  always_comb begin
    pend_cmd_nxt       = '0;
    pend_cmd_nxt.cmd   = CMD_NOP;
    pend_cmd_nxt.phase = ROW_PHASE;
    if (seq_grant[1]) begin
      pend_cmd_nxt.valid = 1'b1;
      pend_cmd_nxt.cmd   = seq_req[1].cmd;
      pend_cmd_nxt.rank  = RANK_W'(1);
      pend_cmd_nxt.ba    = seq_req[1].ba;
    end else if (seq_grant[0]) begin
      pend_cmd_nxt.valid = 1'b1;
      pend_cmd_nxt.cmd   = seq_req[0].cmd;
      pend_cmd_nxt.rank  = RANK_W'(0);
      pend_cmd_nxt.ba    = seq_req[0].ba;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arb_turn_r  <= 1'b0;
      reserve_r   <= 1'b0;
      pend_cmd_r  <= '0;
      maint_cmd_r <= '0;
      prd_late_r  <= 1'b0;
    end else begin
      if (tie) begin
        arb_turn_r <= !arb_turn_r;
      end
      reserve_r   <= |seq_grant;
      pend_cmd_r  <= pend_cmd_nxt;
      maint_cmd_r <= pend_cmd_r;
      prd_late_r  <= |seq_slot_late;
    end
  end

  assign o_maint_reserve = reserve_r;
  assign o_maint_cmd     = maint_cmd_r;
  assign o_prd_late      = prd_late_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(seq_grant[0] && seq_grant[1]));
  a_cmd_follows_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_reserve |=> o_maint_cmd.valid);
  a_cmd_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_cmd.valid |-> $past(
      o_maint_reserve
  ));
  a_interval_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       i_ctrl.enable |-> (i_timing.t_refi > CYC_W'(1'b1)));

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_assert
    localparam int OTHER = NUM_RANKS - 1 - r;

    logic bus_refsb;
    logic bus_queue_act;

    assign bus_refsb = i_issued1.slot.valid && !i_issued1.from_queue &&
                       (i_issued1.slot.cmd == CMD_REFSB) &&
                       (i_issued1.slot.rank == RANK_W'(unsigned'(r)));
    assign bus_queue_act = i_issued1.slot.valid && i_issued1.from_queue &&
                           (i_issued1.slot.cmd == CMD_ACT) &&
                           (i_issued1.slot.rank == RANK_W'(unsigned'(r)));

    // No scheduler ACT to the rank lands before readiness has seen a REFsb
    a_refsb_act_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      bus_refsb |=> !bus_queue_act [* BLOCK_COVER]);

    // The two ranks are never inside a refresh together
    a_ref_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       (seq_grant[r] && ((seq_req[r].cmd == CMD_REFAB) ||
                                                         (seq_req[r].cmd == CMD_REFSB)))
                                       |-> !seq_in_refresh[OTHER]);

    // Blocks are honoured by the scheduler once they cover the pipeline
    a_act_block_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        o_act_block[r], BLOCK_COVER
    ) && i_issued1.slot.valid && i_issued1.from_queue) |->
        !((i_issued1.slot.cmd == CMD_ACT) && (i_issued1.slot.rank == RANK_W'(unsigned'(r)))));
    a_col_block_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        o_col_block[r], BLOCK_COVER
    ) && i_issued0.slot.valid) |-> (i_issued0.slot.rank != RANK_W'(unsigned'(r))));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_bank
    // Periodic mode never exceeds the activation cap of a bank. Blocks need
    // three cycles to reach the bus after a mode change.
    a_cap_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
        cap_on, BLOCK_COVER + 1
    ) && cap_on && bus_act && (slot_bank(
        i_issued1.slot
    ) == BANK_W'(unsigned'(b)))) |-> (cap_count_r[b] < i_ctrl.prd_act_cap));

    a_bank_block_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        o_bank_block[b], BLOCK_COVER
    ) |-> !(i_issued0.slot.valid && (slot_bank(
        i_issued0.slot
    ) == BANK_W'(unsigned'(b)))) && !(i_issued1.slot.valid && i_issued1.from_queue && (slot_bank(
        i_issued1.slot
    ) == BANK_W'(unsigned'(b)))));
  end
`endif

endmodule
