// =============================================================================
// hz_csr_global.sv : global registers, apply point and status flags
// =============================================================================

module hz_csr_global
  import hz_pkg::*;
  import hz_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register write, one cycle per completed transfer
    input logic                         i_write,
    input global_hit_t                  i_hit,
    input logic        [APB_DATA_W-1:0] i_wdata,
    input logic        [           3:0] i_strb,

    // Status and events
    input logic i_interval_start,
    input logic i_episode_active,
    input logic i_write_mode,
    input logic i_evt_alert_periodic,
    input logic i_prd_late,
    input logic i_quota_over,
    input logic i_rd_unexpected,

    output logic      [APB_DATA_W-1:0] o_rd_data,
    output ctrl_cfg_t                  o_ctrl,
    output logic                       o_enable,
    output logic                       o_apply_now
);

  localparam int NUM_FLAGS = 4;
  localparam int FLAG_ALERT = 0;
  localparam int FLAG_LATE = 1;
  localparam int FLAG_UNEXP = 2;
  localparam int FLAG_QUOTA = 3;
  localparam int STATUS_EPISODE_BIT = 8;
  localparam int STATUS_WRMODE_BIT = 9;
  localparam int STATUS_PERIODIC_BIT = 10;
  localparam int STATUS_PENDING_BIT = 11;
  localparam int GLOBAL_FIELD_W = 24;
  localparam int ROT_MAX = 8;
  localparam logic [1:0] RFM_COUNT_RSVD = 2'd3;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                      ctrl_enable_r;
  logic                      ctrl_ref_en_r;
  logic                      mode_shadow_r;
  logic                      mode_live_r;
  logic                      apply_pending_r;
  logic [     NUM_FLAGS-1:0] flags_r;
  wq_field_t                 wq_high_r;
  wq_field_t                 wq_low_r;
  wq_field_t                 wr_full_margin_r;
  logic [         CYC_W-1:0] rd_idle_r;
  logic [               5:0] stop_bound_r;
  logic [               1:0] rfm_count_r;
  logic [               7:0] abo_settle_r;
  logic                      ref_same_bank_r;
  logic [               2:0] ref_postpone_r;
  logic [               2:0] ref_pullin_r;
  logic [         CYC_W-1:0] prd_period_r;
  logic [               7:0] prd_quiet_r;
  logic [               7:0] prd_act_cap_r;
  logic [     PRD_ROT_W-1:0] rot_shadow_r;
  logic [     PRD_ROT_W-1:0] rot_live_r;

  logic                      ctrl_enable_nxt;
  logic                      ctrl_ref_en_nxt;
  logic                      mode_shadow_nxt;
  logic                      mode_live_nxt;
  logic                      apply_pending_nxt;
  logic [     NUM_FLAGS-1:0] flags_nxt;
  wq_field_t                 wq_high_nxt;
  wq_field_t                 wq_low_nxt;
  wq_field_t                 wr_full_margin_nxt;
  logic [         CYC_W-1:0] rd_idle_nxt;
  logic [               5:0] stop_bound_nxt;
  logic [               1:0] rfm_count_nxt;
  logic [               7:0] abo_settle_nxt;
  logic                      ref_same_bank_nxt;
  logic [               2:0] ref_postpone_nxt;
  logic [               2:0] ref_pullin_nxt;
  logic [         CYC_W-1:0] prd_period_nxt;
  logic [               7:0] prd_quiet_nxt;
  logic [               7:0] prd_act_cap_nxt;
  logic [     PRD_ROT_W-1:0] rot_shadow_nxt;
  logic [     PRD_ROT_W-1:0] rot_live_nxt;

  logic [    APB_DATA_W-1:0] ctrl_word;
  logic [    APB_DATA_W-1:0] apply_word;
  logic [    APB_DATA_W-1:0] mode_word;
  logic [    APB_DATA_W-1:0] status_word;
  logic [    APB_DATA_W-1:0] sched_word;
  logic [    APB_DATA_W-1:0] rdidle_word;
  logic [    APB_DATA_W-1:0] abo_word;
  logic [    APB_DATA_W-1:0] ref_word;
  logic [    APB_DATA_W-1:0] prd_period_word;
  logic [    APB_DATA_W-1:0] prd_cfg_word;
  logic [    APB_DATA_W-1:0] prd_rot_word;
  logic [    APB_DATA_W-1:0] rd_word;
  logic [GLOBAL_FIELD_W-1:0] merged_word;
  logic [     NUM_FLAGS-1:0] flag_events;
  logic [     NUM_FLAGS-1:0] flag_clear;
  logic                      apply_request;
  logic                      apply_now;

  assign ctrl_word  = {30'b0, ctrl_ref_en_r, ctrl_enable_r};
  assign apply_word = {31'b0, apply_pending_r};
  assign mode_word  = {31'b0, mode_shadow_r};
  always_comb begin
    status_word                      = '0;
    status_word[NUM_FLAGS-1:0]       = flags_r;
    status_word[STATUS_EPISODE_BIT]  = i_episode_active;
    status_word[STATUS_WRMODE_BIT]   = i_write_mode;
    status_word[STATUS_PERIODIC_BIT] = mode_live_r;
    status_word[STATUS_PENDING_BIT]  = apply_pending_r;
  end
  assign sched_word = {10'b0, wr_full_margin_r, 2'b0, wq_low_r, 2'b0, wq_high_r};
  assign rdidle_word = {16'b0, rd_idle_r};
  assign abo_word = {8'b0, abo_settle_r, 6'b0, rfm_count_r, 2'b0, stop_bound_r};
  assign ref_word = {21'b0, ref_pullin_r, 1'b0, ref_postpone_r, 3'b0, ref_same_bank_r};
  assign prd_period_word = {16'b0, prd_period_r};
  assign prd_cfg_word = {16'b0, prd_act_cap_r, prd_quiet_r};
  assign prd_rot_word = {{(APB_DATA_W - PRD_ROT_W) {1'b0}}, rot_shadow_r};

  assign flag_events[FLAG_ALERT] = i_evt_alert_periodic;
  assign flag_events[FLAG_LATE] = i_prd_late;
  assign flag_events[FLAG_UNEXP] = i_rd_unexpected;
  assign flag_events[FLAG_QUOTA] = i_quota_over;

  assign flag_clear = {NUM_FLAGS{i_write && i_hit.status && i_strb[0]}} & i_wdata[NUM_FLAGS-1:0];
  assign apply_request = i_write && i_hit.apply && i_strb[0] && i_wdata[0];

  // Shadow copy at the next interval boundary, or at once while disabled
  assign apply_now = apply_pending_r && (!ctrl_enable_r || i_interval_start);

  always_comb begin
    merged_word = '0;
    if (i_hit.ctrl) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(ctrl_word, i_wdata, i_strb));
    end else if (i_hit.mode) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(mode_word, i_wdata, i_strb));
    end else if (i_hit.sched) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(sched_word, i_wdata, i_strb));
    end else if (i_hit.rdidle) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(rdidle_word, i_wdata, i_strb));
    end else if (i_hit.abo) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(abo_word, i_wdata, i_strb));
    end else if (i_hit.refresh) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(ref_word, i_wdata, i_strb));
    end else if (i_hit.prd_period) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(prd_period_word, i_wdata, i_strb));
    end else if (i_hit.prd_cfg) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(prd_cfg_word, i_wdata, i_strb));
    end else if (i_hit.prd_rot) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(prd_rot_word, i_wdata, i_strb));
    end
  end

  always_comb begin
    ctrl_enable_nxt    = ctrl_enable_r;
    ctrl_ref_en_nxt    = ctrl_ref_en_r;
    mode_shadow_nxt    = mode_shadow_r;
    wq_high_nxt        = wq_high_r;
    wq_low_nxt         = wq_low_r;
    wr_full_margin_nxt = wr_full_margin_r;
    rd_idle_nxt        = rd_idle_r;
    stop_bound_nxt     = stop_bound_r;
    rfm_count_nxt      = rfm_count_r;
    abo_settle_nxt     = abo_settle_r;
    ref_same_bank_nxt  = ref_same_bank_r;
    ref_postpone_nxt   = ref_postpone_r;
    ref_pullin_nxt     = ref_pullin_r;
    prd_period_nxt     = prd_period_r;
    prd_quiet_nxt      = prd_quiet_r;
    prd_act_cap_nxt    = prd_act_cap_r;
    rot_shadow_nxt     = rot_shadow_r;

    if (i_write) begin
      if (i_hit.ctrl) begin
        ctrl_enable_nxt = merged_word[0];
        ctrl_ref_en_nxt = merged_word[1];
      end
      if (i_hit.mode) begin
        mode_shadow_nxt = merged_word[0];
      end
      if (i_hit.sched) begin
        wq_high_nxt        = merged_word[5:0];
        wq_low_nxt         = merged_word[13:8];
        wr_full_margin_nxt = merged_word[21:16];
      end
      if (i_hit.rdidle) begin
        rd_idle_nxt = merged_word[15:0];
      end
      if (i_hit.abo) begin
        stop_bound_nxt = merged_word[5:0];
        abo_settle_nxt = merged_word[23:16];

        // The reserved count reads back as four RFMs
        rfm_count_nxt  = (merged_word[9:8] == RFM_COUNT_RSVD) ? 2'(RFM_CNT_4) : merged_word[9:8];
      end
      if (i_hit.refresh) begin
        ref_same_bank_nxt = merged_word[0];
        ref_postpone_nxt  = merged_word[6:4];
        ref_pullin_nxt    = merged_word[10:8];
      end
      if (i_hit.prd_period) begin
        prd_period_nxt = merged_word[15:0];
      end
      if (i_hit.prd_cfg) begin
        prd_quiet_nxt   = merged_word[7:0];
        prd_act_cap_nxt = merged_word[15:8];
      end

      // A rotation length of 0 is stored as 1, and one above 8 as 8
      if (i_hit.prd_rot) begin
        if (merged_word[PRD_ROT_W-1:0] == '0) begin
          rot_shadow_nxt = PRD_ROT_W'(1);
        end else if (merged_word[PRD_ROT_W-1:0] > PRD_ROT_W'(unsigned'(ROT_MAX))) begin
          rot_shadow_nxt = PRD_ROT_W'(unsigned'(ROT_MAX));
        end else begin
          rot_shadow_nxt = merged_word[PRD_ROT_W-1:0];
        end
      end
    end
  end

  // A flag event in the cycle of its clear wins, so no event is lost
  assign flags_nxt         = flag_events | (flags_r & ~flag_clear);

  assign apply_pending_nxt = apply_request || (apply_pending_r && !apply_now);
  assign mode_live_nxt     = apply_now ? mode_shadow_r : mode_live_r;
  assign rot_live_nxt      = apply_now ? rot_shadow_r : rot_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_enable_r    <= 1'b0;
      ctrl_ref_en_r    <= 1'b0;
      mode_shadow_r    <= 1'b0;
      mode_live_r      <= 1'b0;
      apply_pending_r  <= 1'b0;
      flags_r          <= '0;
      wq_high_r        <= 6'd24;
      wq_low_r         <= 6'd8;
      wr_full_margin_r <= 6'd4;
      rd_idle_r        <= 16'd64;
      stop_bound_r     <= 6'd16;
      rfm_count_r      <= 2'(RFM_CNT_1);
      abo_settle_r     <= 8'd8;
      ref_same_bank_r  <= 1'b0;
      ref_postpone_r   <= 3'd4;
      ref_pullin_r     <= 3'd4;
      prd_period_r     <= 16'd682;
      prd_quiet_r      <= 8'd32;
      prd_act_cap_r    <= 8'd5;
      rot_shadow_r     <= PRD_ROT_W'(PRD_ROT_RESET);
      rot_live_r       <= PRD_ROT_W'(PRD_ROT_RESET);
    end else begin
      ctrl_enable_r    <= ctrl_enable_nxt;
      ctrl_ref_en_r    <= ctrl_ref_en_nxt;
      mode_shadow_r    <= mode_shadow_nxt;
      mode_live_r      <= mode_live_nxt;
      apply_pending_r  <= apply_pending_nxt;
      flags_r          <= flags_nxt;
      wq_high_r        <= wq_high_nxt;
      wq_low_r         <= wq_low_nxt;
      wr_full_margin_r <= wr_full_margin_nxt;
      rd_idle_r        <= rd_idle_nxt;
      stop_bound_r     <= stop_bound_nxt;
      rfm_count_r      <= rfm_count_nxt;
      abo_settle_r     <= abo_settle_nxt;
      ref_same_bank_r  <= ref_same_bank_nxt;
      ref_postpone_r   <= ref_postpone_nxt;
      ref_pullin_r     <= ref_pullin_nxt;
      prd_period_r     <= prd_period_nxt;
      prd_quiet_r      <= prd_quiet_nxt;
      prd_act_cap_r    <= prd_act_cap_nxt;
      rot_shadow_r     <= rot_shadow_nxt;
      rot_live_r       <= rot_live_nxt;
    end
  end


  // ===========================================================================
  // Read data
  // ===========================================================================
  always_comb begin
    rd_word = '0;
    if (i_hit.ctrl) begin
      rd_word = ctrl_word;
    end else if (i_hit.apply) begin
      rd_word = apply_word;
    end else if (i_hit.mode) begin
      rd_word = mode_word;
    end else if (i_hit.status) begin
      rd_word = status_word;
    end else if (i_hit.sched) begin
      rd_word = sched_word;
    end else if (i_hit.rdidle) begin
      rd_word = rdidle_word;
    end else if (i_hit.abo) begin
      rd_word = abo_word;
    end else if (i_hit.refresh) begin
      rd_word = ref_word;
    end else if (i_hit.prd_period) begin
      rd_word = prd_period_word;
    end else if (i_hit.prd_cfg) begin
      rd_word = prd_cfg_word;
    end else if (i_hit.prd_rot) begin
      rd_word = prd_rot_word;
    end
  end

  assign o_rd_data   = rd_word;
  assign o_enable    = ctrl_enable_r;
  assign o_apply_now = apply_now;

  // ===========================================================================
  // Live configuration
  // ===========================================================================
  always_comb begin
    o_ctrl                = '0;
    o_ctrl.enable         = ctrl_enable_r;
    o_ctrl.ref_enable     = ctrl_ref_en_r;
    o_ctrl.ref_same_bank  = ref_same_bank_r;
    o_ctrl.periodic       = mode_live_r;
    o_ctrl.ref_postpone   = ref_postpone_r;
    o_ctrl.ref_pullin     = ref_pullin_r;
    o_ctrl.stop_bound     = stop_bound_r;
    o_ctrl.rfm_count      = rfm_cnt_e'(rfm_count_r);
    o_ctrl.abo_settle     = abo_settle_r;
    o_ctrl.wq_high        = wq_limit(wq_high_r);
    o_ctrl.wq_low         = wq_limit(wq_low_r);
    o_ctrl.rd_idle        = rd_idle_r;
    o_ctrl.wr_full_margin = wq_limit(wr_full_margin_r);
    o_ctrl.prd_period     = prd_period_r;
    o_ctrl.prd_quiet      = prd_quiet_r;
    o_ctrl.prd_act_cap    = prd_act_cap_r;
    o_ctrl.prd_rot_len    = rot_live_r;
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_mode_at_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !apply_now |=> $stable(mode_live_r));
  a_pending_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apply_pending_r && !apply_now |=> apply_pending_r);
  a_apply_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apply_now && !apply_request |=> !apply_pending_r);
  a_flag_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flag_events != '0) |=> ((flags_r & $past(
      flag_events
  )) == $past(
      flag_events
  )));
  a_rot_len_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rot_live_r != '0) && (rot_live_r <= PRD_ROT_W'(unsigned'(ROT_MAX))));
  a_rfm_count_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rfm_count_r != RFM_COUNT_RSVD);
`endif

endmodule
