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

  localparam int NUM_DOM_REGS = 5;
  localparam int NUM_TIM_W_FIELDS = 26;
  localparam int DOM_FIELD_W = 19;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic        [APB_ADDR_W-1:0] addr;
  logic        [APB_ADDR_W-3:0] timing_offset;
  global_hit_t                  global_hit;
  logic                         hit_id;
  logic                         hit_timing;
  logic        [           4:0] timing_index;
  logic                         hit_dom;
  domain_t                      dom_index;
  logic        [           2:0] dom_reg;
  logic        [           2:0] dom_sel;
  logic                         hit_cnt;
  logic                         cnt_high;
  cnt_id_t                      cnt_id;
  logic                         hit_cfg;
  logic                         hit_any;

  // The two low address bits are ignored
  assign addr = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign timing_offset = addr[APB_ADDR_W-1:2] - REG_TIMING_BASE[APB_ADDR_W-1:2];

  assign global_hit.ctrl = (addr == REG_CTRL);
  assign global_hit.apply = (addr == REG_APPLY);
  assign global_hit.mode = (addr == REG_MODE);
  assign global_hit.status = (addr == REG_STATUS);
  assign global_hit.sched = (addr == REG_SCHED);
  assign global_hit.rdidle = (addr == REG_RDIDLE);
  assign global_hit.abo = (addr == REG_ABO);
  assign global_hit.refresh = (addr == REG_REF);
  assign global_hit.prd_period = (addr == REG_PRD_PERIOD);
  assign global_hit.prd_cfg = (addr == REG_PRD_CFG);
  assign global_hit.prd_rot = (addr == REG_PRD_ROT);
  assign hit_id = (addr == REG_ID);

  assign hit_timing = (addr >= REG_TIMING_BASE) && (int'(timing_offset) < NUM_TIMING_REGS);
  assign timing_index = timing_offset[4:0];

  // Per-domain shadow blocks, 0x200 to 0x3FF. The map has a block for each of
  // 16 domains, and a build with fewer decodes the low bits of the index, so
  // the upper blocks answer as the lower ones.
  assign dom_index = domain_t'(addr[8:5]);
  assign dom_reg = addr[4:2];
  assign hit_dom = (addr[11:9] == REG_DOM_BASE[11:9]) && (int'(dom_reg) < NUM_DOM_REGS);
  assign dom_sel = hit_dom ? dom_reg : '0;

  // Counters, per domain at 0x400 to 0x7FF and global from 0x800
  always_comb begin
    cnt_id   = '0;
    cnt_high = addr[2];
    hit_cnt  = 1'b0;
    if (addr[11:10] == REG_CNT_BASE[11:10]) begin
      cnt_id.domain = domain_t'(addr[9:6]);
      cnt_id.kind   = addr[5:3];
      hit_cnt       = (int'(addr[5:3]) < NUM_DOM_CNT);
    end else if (addr[11:6] == REG_GCNT_BASE[11:6]) begin
      cnt_id.is_global = 1'b1;
      cnt_id.kind      = addr[5:3];
      hit_cnt          = (int'(addr[5:3]) < NUM_GLOBAL_CNT);
    end
  end

  assign hit_cfg = global_hit.sched || global_hit.rdidle || global_hit.abo ||
                   global_hit.refresh || global_hit.prd_period || global_hit.prd_cfg || hit_timing;
  assign hit_any = global_hit.ctrl || global_hit.apply || global_hit.mode || global_hit.status ||
                   global_hit.prd_rot || hit_id || hit_cfg || hit_dom || hit_cnt;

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
  logic                  ctrl_enable;
  logic                  access_done;
  logic                  wr_done;
  logic                  rd_done;

  assign o_apb_pready  = i_rst_n && fetch_valid_r;
  assign o_apb_prdata  = fetch_data_r;
  assign o_apb_pslverr = i_apb_psel && i_apb_penable && fetch_err_r;

  assign access_done   = i_apb_psel && i_apb_penable && o_apb_pready;
  assign wr_done       = access_done && i_apb_pwrite && !fetch_err_r;
  assign rd_done       = access_done && !i_apb_pwrite;

  assign fetch_err_nxt = !hit_any || (i_apb_pwrite && hit_cfg && ctrl_enable);

  // ===========================================================================
  // Global registers
  // ===========================================================================
  logic                  apply_now;
  logic [APB_DATA_W-1:0] global_rd_data;

  hz_csr_global u_global (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_write             (wr_done),
      .i_hit               (global_hit),
      .i_wdata             (i_apb_pwdata),
      .i_strb              (i_apb_pstrb),
      .i_interval_start    (i_interval_start),
      .i_episode_active    (i_episode_active),
      .i_write_mode        (i_write_mode),
      .i_evt_alert_periodic(i_evt_alert_periodic),
      .i_prd_late          (i_prd_late),
      .i_quota_over        (i_quota_over),
      .i_rd_unexpected     (i_rd_unexpected),
      .o_rd_data           (global_rd_data),
      .o_ctrl              (o_ctrl),
      .o_enable            (ctrl_enable),
      .o_apply_now         (apply_now)
  );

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
  function automatic dom_shadow_t dom_reset(int domain);
    dom_shadow_t value;
    value.enable    = DOM_CFG_RESET.enable;
    value.weight    = DOM_CFG_RESET.weight;
    value.rd_cap    = RD_CAP_FIELD_W'(16);
    value.wr_cap    = WQ_FIELD_W'(8);
    value.budget    = DOM_CFG_RESET.budget;
    value.starve    = DOM_CFG_RESET.starve;
    value.prd_quota = DOM_CFG_RESET.prd_quota;
    value.prd_phase = PRD_PHASE_W'(unsigned'(domain % PRD_ROT_RESET));
    return value;
  endfunction

  function automatic dom_cfg_t dom_live(dom_shadow_t shadow);
    dom_cfg_t value;
    value.enable    = shadow.enable;
    value.weight    = shadow.weight;
    value.rd_cap    = rq_limit(shadow.rd_cap);
    value.wr_cap    = wq_limit(shadow.wr_cap);
    value.budget    = shadow.budget;
    value.starve    = shadow.starve;
    value.prd_quota = shadow.prd_quota;
    value.prd_phase = shadow.prd_phase;
    return value;
  endfunction

  dom_shadow_t                  dom_shadow_r[NUM_DOMAINS];
  dom_cfg_t                     dom_live_r  [NUM_DOMAINS];
  logic        [APB_DATA_W-1:0] dom_word    [NUM_DOMAINS] [NUM_DOM_REGS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    dom_shadow_t                   shadow_nxt;
    dom_cfg_t                      live_nxt;
    logic        [DOM_FIELD_W-1:0] merged;
    logic                          write_hit;
    logic        [ APB_DATA_W-1:0] words     [NUM_DOM_REGS];

    // Fields are placed by bit position, never by concatenation, because
    // their widths are those of the build
    always_comb begin
      for (int r = 0; r < NUM_DOM_REGS; r++) begin
        words[r] = '0;
      end
      words[0][0]                 = dom_shadow_r[d].enable;
      words[0][8+:WEIGHT_W]       = dom_shadow_r[d].weight;
      words[1][0+:RD_CAP_FIELD_W] = dom_shadow_r[d].rd_cap;
      words[1][8+:WQ_FIELD_W]     = dom_shadow_r[d].wr_cap;
      words[2][0+:BUDGET_W]       = dom_shadow_r[d].budget;
      words[3][0+:CYC_W]          = dom_shadow_r[d].starve;
      words[4][0+:QUOTA_W]        = dom_shadow_r[d].prd_quota;
      words[4][16+:PRD_PHASE_W]   = dom_shadow_r[d].prd_phase;
    end

    assign dom_word[d] = words;

    assign write_hit = wr_done && hit_dom && (int'(dom_index) == d);
    assign merged = DOM_FIELD_W'(merge_lanes(dom_word[d][dom_sel], i_apb_pwdata, i_apb_pstrb));

    always_comb begin
      shadow_nxt = dom_shadow_r[d];
      if (write_hit) begin
        case (dom_sel)
          3'd0: begin
            shadow_nxt.enable = merged[0];
            shadow_nxt.weight = merged[8+:WEIGHT_W];
          end
          3'd1: begin
            shadow_nxt.rd_cap = merged[0+:RD_CAP_FIELD_W];
            shadow_nxt.wr_cap = merged[8+:WQ_FIELD_W];
          end
          3'd2: begin
            shadow_nxt.budget = merged[0+:BUDGET_W];
          end
          3'd3: begin
            shadow_nxt.starve = merged[0+:CYC_W];
          end
          default: begin
            // A quota of 0 is stored as 1
            shadow_nxt.prd_quota = (merged[0+:QUOTA_W] == '0) ? QUOTA_W'(1) : merged[0+:QUOTA_W];
            shadow_nxt.prd_phase = merged[16+:PRD_PHASE_W];
          end
        endcase
      end
    end

    assign live_nxt = apply_now ? dom_live(dom_shadow_r[d]) : dom_live_r[d];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dom_shadow_r[d] <= dom_reset(d);
        dom_live_r[d]   <= dom_live(dom_reset(d));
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
    if (global_hit != '0) begin
      fetch_data_nxt = global_rd_data;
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
  assign o_timing  = timing_live;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_enable |=> $stable(
      timing_live
  ) || $past(
      !ctrl_enable
  ));
  a_write_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_done |-> $onehot(
      {
        global_hit.ctrl,
        global_hit.apply,
        global_hit.mode,
        global_hit.status,
        global_hit.sched,
        global_hit.rdidle,
        global_hit.abo,
        global_hit.refresh,
        global_hit.prd_period,
        global_hit.prd_cfg,
        global_hit.prd_rot,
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
