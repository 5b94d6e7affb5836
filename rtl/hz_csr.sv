// =============================================================================
// hz_csr.sv : APB4 register file, shadow and apply, counters
// =============================================================================

module hz_csr
  import hz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Live configuration
    output timing_cfg_t o_timing,
    output ctrl_cfg_t   o_ctrl,
    output dom_cfg_t    o_dom_cfg[NUM_DOMAINS],

    // Status and events
    input logic                      i_interval_start,
    input logic                      i_episode_active,
    input logic                      i_write_mode,
    input issued_t                   i_issued0,
    input issued_t                   i_issued1,
    input logic    [NUM_DOMAINS-1:0] i_evt_alert,
    input logic                      i_evt_stall_valid,
    input domain_t                   i_evt_stall_domain,
    input logic                      i_evt_rfm_valid,
    input domain_t                   i_evt_rfm_domain,
    input logic                      i_evt_episode,
    input logic                      i_evt_prd_rfm,
    input logic                      i_evt_alert_periodic,
    input logic                      i_prd_late,
    input logic                      i_quota_over,
    input logic                      i_rd_unexpected
);

  import hz_csr_pkg::*;

  localparam int NUM_FLAGS = 4;
  localparam int FLAG_ALERT = 0;
  localparam int FLAG_LATE = 1;
  localparam int FLAG_UNEXP = 2;
  localparam int FLAG_QUOTA = 3;
  localparam int STATUS_EPISODE_BIT = 8;
  localparam int STATUS_WRMODE_BIT = 9;
  localparam int STATUS_PERIODIC_BIT = 10;
  localparam int STATUS_PENDING_BIT = 11;
  localparam int NUM_DOM_REGS = 5;
  localparam int NUM_TIM_W_FIELDS = 26;
  localparam int GLOBAL_FIELD_W = 24;
  localparam int DOM_FIELD_W = 19;
  localparam int ROT_MAX = 8;
  localparam logic [1:0] RFM_COUNT_RSVD = 2'd3;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic    [APB_ADDR_W-1:0] addr;
  logic    [APB_ADDR_W-3:0] timing_offset;
  logic                     hit_ctrl;
  logic                     hit_apply;
  logic                     hit_mode;
  logic                     hit_status;
  logic                     hit_sched;
  logic                     hit_rdidle;
  logic                     hit_abo;
  logic                     hit_ref;
  logic                     hit_prd_period;
  logic                     hit_prd_cfg;
  logic                     hit_prd_rot;
  logic                     hit_id;
  logic                     hit_timing;
  logic    [           4:0] timing_index;
  logic                     hit_dom;
  domain_t                  dom_index;
  logic    [           2:0] dom_reg;
  logic    [           2:0] dom_sel;
  logic                     hit_cnt;
  logic                     cnt_high;
  cnt_id_t                  cnt_id;
  logic                     hit_cfg;
  logic                     hit_any;

  // The two low address bits are ignored
  assign addr           = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign timing_offset  = addr[APB_ADDR_W-1:2] - REG_TIMING_BASE[APB_ADDR_W-1:2];

  assign hit_ctrl       = (addr == REG_CTRL);
  assign hit_apply      = (addr == REG_APPLY);
  assign hit_mode       = (addr == REG_MODE);
  assign hit_status     = (addr == REG_STATUS);
  assign hit_sched      = (addr == REG_SCHED);
  assign hit_rdidle     = (addr == REG_RDIDLE);
  assign hit_abo        = (addr == REG_ABO);
  assign hit_ref        = (addr == REG_REF);
  assign hit_prd_period = (addr == REG_PRD_PERIOD);
  assign hit_prd_cfg    = (addr == REG_PRD_CFG);
  assign hit_prd_rot    = (addr == REG_PRD_ROT);
  assign hit_id         = (addr == REG_ID);

  assign hit_timing     = (addr >= REG_TIMING_BASE) && (int'(timing_offset) < NUM_TIMING_REGS);
  assign timing_index   = timing_offset[4:0];

  // Per-domain shadow blocks, 0x200 to 0x3FF
  assign dom_index      = addr[8:5];
  assign dom_reg        = addr[4:2];
  assign hit_dom        = (addr[11:9] == REG_DOM_BASE[11:9]) && (int'(dom_reg) < NUM_DOM_REGS);
  assign dom_sel        = hit_dom ? dom_reg : '0;

  // Counters, per domain at 0x400 to 0x7FF and global from 0x800
  always_comb begin
    cnt_id   = '0;
    cnt_high = addr[2];
    hit_cnt  = 1'b0;
    if (addr[11:10] == REG_CNT_BASE[11:10]) begin
      cnt_id.domain = addr[9:6];
      cnt_id.kind   = addr[5:3];
      hit_cnt       = (int'(addr[5:3]) < NUM_DOM_CNT);
    end else if (addr[11:6] == REG_GCNT_BASE[11:6]) begin
      cnt_id.is_global = 1'b1;
      cnt_id.kind      = addr[5:3];
      hit_cnt          = (int'(addr[5:3]) < NUM_GLOBAL_CNT);
    end
  end

  assign hit_cfg = hit_sched || hit_rdidle || hit_abo || hit_ref || hit_prd_period ||
                   hit_prd_cfg || hit_timing;
  assign hit_any = hit_ctrl || hit_apply || hit_mode || hit_status || hit_id || hit_cfg ||
                   hit_prd_rot || hit_dom || hit_cnt;

  // ===========================================================================
  // APB transfer
  // ===========================================================================
  // Read data and the error response are looked up in every cycle with PSEL
  // and registered, so the access phase drives them from flops. The address
  // is stable from the setup phase on, which is what makes this exact. A
  // transfer whose setup phase fell in reset gets one wait state while the
  // lookup is made.
  logic                  fetch_valid_r;
  logic [APB_DATA_W-1:0] fetch_data_r;
  logic                  fetch_err_r;
  logic [CNT_HALF_W-1:0] fetch_high_r;
  logic [APB_DATA_W-1:0] fetch_data_nxt;
  logic                  fetch_err_nxt;
  logic                  ctrl_enable_r;
  logic                  access_done;
  logic                  wr_done;
  logic                  rd_done;

  assign o_apb_pready  = i_rst_n && fetch_valid_r;
  assign o_apb_prdata  = fetch_data_r;
  assign o_apb_pslverr = i_apb_psel && i_apb_penable && fetch_err_r;

  assign access_done   = i_apb_psel && i_apb_penable && o_apb_pready;
  assign wr_done       = access_done && i_apb_pwrite && !fetch_err_r;
  assign rd_done       = access_done && !i_apb_pwrite;

  assign fetch_err_nxt = !hit_any || (i_apb_pwrite && hit_cfg && ctrl_enable_r);

  // ===========================================================================
  // Byte lane merge
  // ===========================================================================
  function automatic logic [APB_DATA_W-1:0] merge_lanes(
      logic [APB_DATA_W-1:0] old_word, logic [APB_DATA_W-1:0] new_word, logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  // ===========================================================================
  // Global registers
  // ===========================================================================
  logic                      ctrl_ref_en_r;
  logic                      mode_shadow_r;
  logic                      mode_live_r;
  logic                      apply_pending_r;
  logic [     NUM_FLAGS-1:0] flags_r;
  logic [      WQ_CNT_W-1:0] wq_high_r;
  logic [      WQ_CNT_W-1:0] wq_low_r;
  logic [      WQ_CNT_W-1:0] wr_full_margin_r;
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
  logic [      WQ_CNT_W-1:0] wq_high_nxt;
  logic [      WQ_CNT_W-1:0] wq_low_nxt;
  logic [      WQ_CNT_W-1:0] wr_full_margin_nxt;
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

  assign flag_clear    = {NUM_FLAGS{wr_done && hit_status && i_apb_pstrb[0]}} &
                         i_apb_pwdata[NUM_FLAGS-1:0];
  assign apply_request = wr_done && hit_apply && i_apb_pstrb[0] && i_apb_pwdata[0];

  // Shadow copy at the next interval boundary, or at once while disabled
  assign apply_now = apply_pending_r && (!ctrl_enable_r || i_interval_start);

  always_comb begin
    merged_word = '0;
    if (hit_ctrl) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(ctrl_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_mode) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(mode_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_sched) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(sched_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_rdidle) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(rdidle_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_abo) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(abo_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_ref) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(ref_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_prd_period) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(prd_period_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_prd_cfg) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(prd_cfg_word, i_apb_pwdata, i_apb_pstrb));
    end else if (hit_prd_rot) begin
      merged_word = GLOBAL_FIELD_W'(merge_lanes(prd_rot_word, i_apb_pwdata, i_apb_pstrb));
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

    if (wr_done) begin
      if (hit_ctrl) begin
        ctrl_enable_nxt = merged_word[0];
        ctrl_ref_en_nxt = merged_word[1];
      end
      if (hit_mode) begin
        mode_shadow_nxt = merged_word[0];
      end
      if (hit_sched) begin
        wq_high_nxt        = merged_word[5:0];
        wq_low_nxt         = merged_word[13:8];
        wr_full_margin_nxt = merged_word[21:16];
      end
      if (hit_rdidle) begin
        rd_idle_nxt = merged_word[15:0];
      end
      if (hit_abo) begin
        stop_bound_nxt = merged_word[5:0];
        abo_settle_nxt = merged_word[23:16];

        // The reserved count reads back as four RFMs
        rfm_count_nxt  = (merged_word[9:8] == RFM_COUNT_RSVD) ? 2'(RFM_CNT_4) : merged_word[9:8];
      end
      if (hit_ref) begin
        ref_same_bank_nxt = merged_word[0];
        ref_postpone_nxt  = merged_word[6:4];
        ref_pullin_nxt    = merged_word[10:8];
      end
      if (hit_prd_period) begin
        prd_period_nxt = merged_word[15:0];
      end
      if (hit_prd_cfg) begin
        prd_quiet_nxt   = merged_word[7:0];
        prd_act_cap_nxt = merged_word[15:8];
      end

      // A rotation length of 0 is stored as 1, and one above 8 as 8
      if (hit_prd_rot) begin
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
  // Timing registers
  // ===========================================================================
  // Register i holds field i of timing_cfg_t, counted from the MSB. Fields
  // 0 to 25 are TIM_W wide, then t_refi and the two DFI latencies.
  function automatic int timing_width(int index);
    if (index < NUM_TIM_W_FIELDS) begin
      return TIM_W;
    end else if (index == NUM_TIM_W_FIELDS) begin
      return CYC_W;
    end
    return 4;
  endfunction

  function automatic int timing_lsb(int index);
    int lsb = 0;
    for (int j = index + 1; j < NUM_TIMING_REGS; j++) begin
      lsb += timing_width(j);
    end
    return lsb;
  endfunction

  timing_cfg_t                  timing_live;
  logic        [APB_DATA_W-1:0] timing_word [NUM_TIMING_REGS];

  for (genvar i = 0; i < NUM_TIMING_REGS; i++) begin : g_timing
    localparam int FIELD_W = timing_width(i);
    localparam int FIELD_LSB = timing_lsb(i);

    logic [FIELD_W-1:0] merged;
    logic [FIELD_W-1:0] field_r;
    logic [FIELD_W-1:0] field_nxt;

    assign merged = FIELD_W'(merge_lanes(timing_word[i], i_apb_pwdata, i_apb_pstrb));

    always_comb begin
      field_nxt = field_r;
      if (wr_done && hit_timing && (int'(timing_index) == i)) begin
        field_nxt = merged;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        field_r <= TIMING_RESET[FIELD_LSB+:FIELD_W];
      end else begin
        field_r <= field_nxt;
      end
    end

    assign timing_live[FIELD_LSB+:FIELD_W] = field_r;
    assign timing_word[i]                  = APB_DATA_W'(field_r);
  end

  // ===========================================================================
  // Per-domain shadow and live registers
  // ===========================================================================
  // The rotation phase resets to the domain index modulo the reset length
  function automatic dom_cfg_t dom_reset(int domain);
    dom_cfg_t value;
    value           = DOM_CFG_RESET;
    value.prd_phase = PRD_PHASE_W'(unsigned'(domain % PRD_ROT_RESET));
    return value;
  endfunction

  dom_cfg_t                  dom_shadow_r[NUM_DOMAINS];
  dom_cfg_t                  dom_live_r  [NUM_DOMAINS];
  logic     [APB_DATA_W-1:0] dom_word    [NUM_DOMAINS] [NUM_DOM_REGS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    dom_cfg_t                   shadow_nxt;
    dom_cfg_t                   live_nxt;
    logic     [DOM_FIELD_W-1:0] merged;
    logic                       write_hit;

    assign dom_word[d][0] = {16'b0, dom_shadow_r[d].weight, 7'b0, dom_shadow_r[d].enable};
    assign dom_word[d][1] = {18'b0, dom_shadow_r[d].wr_cap, 1'b0, dom_shadow_r[d].rd_cap};
    assign dom_word[d][2] = {24'b0, dom_shadow_r[d].budget};
    assign dom_word[d][3] = {16'b0, dom_shadow_r[d].starve};
    assign dom_word[d][4] = {13'b0, dom_shadow_r[d].prd_phase, 8'b0, dom_shadow_r[d].prd_quota};

    assign write_hit = wr_done && hit_dom && (int'(dom_index) == d);
    assign merged = DOM_FIELD_W'(merge_lanes(dom_word[d][dom_sel], i_apb_pwdata, i_apb_pstrb));

    always_comb begin
      shadow_nxt = dom_shadow_r[d];
      if (write_hit) begin
        case (dom_sel)
          3'd0: begin
            shadow_nxt.enable = merged[0];
            shadow_nxt.weight = merged[15:8];
          end
          3'd1: begin
            shadow_nxt.rd_cap = merged[6:0];
            shadow_nxt.wr_cap = merged[13:8];
          end
          3'd2: begin
            shadow_nxt.budget = merged[7:0];
          end
          3'd3: begin
            shadow_nxt.starve = merged[15:0];
          end
          default: begin
            // A quota of 0 is stored as 1
            shadow_nxt.prd_quota = (merged[7:0] == '0) ? QUOTA_W'(1) : merged[7:0];
            shadow_nxt.prd_phase = merged[18:16];
          end
        endcase
      end
    end

    assign live_nxt = apply_now ? dom_shadow_r[d] : dom_live_r[d];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dom_shadow_r[d] <= dom_reset(d);
        dom_live_r[d]   <= dom_reset(d);
      end else begin
        dom_shadow_r[d] <= shadow_nxt;
        dom_live_r[d]   <= live_nxt;
      end
    end
  end

  // ===========================================================================
  // Counters and high word snapshot
  // ===========================================================================
  logic    [     CNT_W-1:0] sel_count;
  logic                     cnt_clear;
  logic                     snap_valid_r;
  cnt_id_t                  snap_id_r;
  logic    [CNT_HALF_W-1:0] snap_r;
  logic                     snap_hit;

  assign cnt_clear = wr_done && hit_cnt;

  hz_csr_counters u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_issued0         (i_issued0),
      .i_issued1         (i_issued1),
      .i_evt_alert       (i_evt_alert),
      .i_evt_stall_valid (i_evt_stall_valid),
      .i_evt_stall_domain(i_evt_stall_domain),
      .i_evt_rfm_valid   (i_evt_rfm_valid),
      .i_evt_rfm_domain  (i_evt_rfm_domain),
      .i_evt_episode     (i_evt_episode),
      .i_evt_prd_rfm     (i_evt_prd_rfm),
      .i_clear_valid     (cnt_clear),
      .i_clear_id        (cnt_id),
      .i_sel_id          (cnt_id),
      .o_sel_count       (sel_count)
  );

  // One snapshot register serves every counter. A HI read of the counter whose
  // LO was read last returns it, and a HI read of any other counter returns
  // that counter's live high word.
  assign snap_hit = snap_valid_r && (snap_id_r == cnt_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_r <= 1'b0;
      snap_id_r    <= '0;
      snap_r       <= '0;
    end else if (rd_done && hit_cnt && !cnt_high) begin
      snap_valid_r <= 1'b1;
      snap_id_r    <= cnt_id;
      snap_r       <= fetch_high_r;
    end else if (cnt_clear && snap_hit) begin
      snap_valid_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  always_comb begin
    fetch_data_nxt = '0;
    if (hit_ctrl) begin
      fetch_data_nxt = ctrl_word;
    end else if (hit_apply) begin
      fetch_data_nxt = apply_word;
    end else if (hit_mode) begin
      fetch_data_nxt = mode_word;
    end else if (hit_status) begin
      fetch_data_nxt = status_word;
    end else if (hit_sched) begin
      fetch_data_nxt = sched_word;
    end else if (hit_rdidle) begin
      fetch_data_nxt = rdidle_word;
    end else if (hit_abo) begin
      fetch_data_nxt = abo_word;
    end else if (hit_ref) begin
      fetch_data_nxt = ref_word;
    end else if (hit_prd_period) begin
      fetch_data_nxt = prd_period_word;
    end else if (hit_prd_cfg) begin
      fetch_data_nxt = prd_cfg_word;
    end else if (hit_prd_rot) begin
      fetch_data_nxt = prd_rot_word;
    end else if (hit_id) begin
      fetch_data_nxt = ID_VALUE;
    end else if (hit_timing) begin
      fetch_data_nxt = timing_word[timing_index];
    end else if (hit_dom) begin
      fetch_data_nxt = dom_word[dom_index][dom_sel];
    end else if (hit_cnt) begin
      if (!cnt_high) begin
        fetch_data_nxt = sel_count[CNT_HALF_W-1:0];
      end else if (snap_hit) begin
        fetch_data_nxt = snap_r;
      end else begin
        fetch_data_nxt = sel_count[CNT_W-1:CNT_HALF_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      fetch_data_r  <= '0;
      fetch_err_r   <= 1'b0;
      fetch_high_r  <= '0;
    end else begin
      fetch_valid_r <= i_apb_psel;
      if (i_apb_psel) begin
        fetch_data_r <= fetch_data_nxt;
        fetch_err_r  <= fetch_err_nxt;
        fetch_high_r <= sel_count[CNT_W-1:CNT_HALF_W];
      end
    end
  end

  // ===========================================================================
  // Live configuration
  // ===========================================================================
  assign o_timing = timing_live;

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
    o_ctrl.wq_high        = wq_high_r;
    o_ctrl.wq_low         = wq_low_r;
    o_ctrl.rd_idle        = rd_idle_r;
    o_ctrl.wr_full_margin = wr_full_margin_r;
    o_ctrl.prd_period     = prd_period_r;
    o_ctrl.prd_quiet      = prd_quiet_r;
    o_ctrl.prd_act_cap    = prd_act_cap_r;
    o_ctrl.prd_rot_len    = rot_live_r;
  end

  assign o_dom_cfg = dom_live_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_apb_penable
  ) |-> $past(
      i_apb_psel && !i_apb_penable
  ));
  a_apb_access_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable);
  a_apb_enable_in_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  a_apb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ));
  a_apb_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable && $past(
      i_apb_psel
  ) && $past(
      i_rst_n
  ) |-> o_apb_pready);
  a_apb_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_done && !i_apb_pwrite && o_apb_pslverr |-> (o_apb_prdata == '0));
  a_timing_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_enable_r |=> $stable(
      timing_live
  ) || $past(
      !ctrl_enable_r
  ));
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
  a_write_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_done |-> $onehot(
      {
        hit_ctrl,
        hit_apply,
        hit_mode,
        hit_status,
        hit_sched,
        hit_rdidle,
        hit_abo,
        hit_ref,
        hit_prd_period,
        hit_prd_cfg,
        hit_prd_rot,
        hit_id,
        hit_timing,
        hit_dom,
        hit_cnt
      }
  ));

  a_pprot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel |-> !$isunknown(i_apb_pprot));

  // The previous value is kept in a flop, see hz_csr_counter_bank
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom_check
    dom_cfg_t live;
    dom_cfg_t live_q;

    assign live = dom_live_r[d];

    always_ff @(posedge i_clk) begin
      live_q <= live;
    end

    a_live_at_apply :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !apply_now |=> (live == live_q));
    a_quota_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live.prd_quota != '0);
  end
`endif

endmodule
