// =============================================================================
// tb_hz_sched.sv : scheduler unit testbench
// =============================================================================

module tb_hz_sched;
  import hz_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int NUM_ENTRIES = RQ_DEPTH + WQ_DEPTH;
  localparam longint NEVER = -100000;
  localparam int HIST = 8;
  localparam int NUM_DOM_USE = 4;
  // Column commands that an open row may take ahead of a waiting miss
  localparam int HIT_CAP = 8;

  // Timing set in nCK
  localparam longint T_RCD = longint'(TIMING_RESET.t_rcd);
  localparam longint T_RP = longint'(TIMING_RESET.t_rp);
  localparam longint T_RAS = longint'(TIMING_RESET.t_ras);
  localparam longint T_RC = longint'(TIMING_RESET.t_rc);
  localparam longint T_CWL = longint'(TIMING_RESET.t_cwl);
  localparam longint T_RRD_S = longint'(TIMING_RESET.t_rrd_s);
  localparam longint T_RRD_L = longint'(TIMING_RESET.t_rrd_l);
  localparam longint T_FAW = longint'(TIMING_RESET.t_faw);
  localparam longint T_CCD_S = longint'(TIMING_RESET.t_ccd_s);
  localparam longint T_CCD_L = longint'(TIMING_RESET.t_ccd_l);
  localparam longint T_CCD_LW = longint'(TIMING_RESET.t_ccd_l_wr);
  localparam longint T_WR = longint'(TIMING_RESET.t_wr);
  localparam longint T_RTP = longint'(TIMING_RESET.t_rtp);
  localparam longint T_RTW = longint'(TIMING_RESET.t_rtw);
  localparam longint T_WTR_S = longint'(TIMING_RESET.t_wtr_s);
  localparam longint T_WTR_L = longint'(TIMING_RESET.t_wtr_l);
  localparam longint T_RDRD = longint'(TIMING_RESET.t_rdrd_dr);
  localparam longint T_WRWR = longint'(TIMING_RESET.t_wrwr_dr);
  localparam longint T_RDWR = longint'(TIMING_RESET.t_rdwr_dr);
  localparam longint T_WRRD = longint'(TIMING_RESET.t_wrrd_dr);
  localparam longint WR_DATA = T_CWL + 8;

  // Service bound per entry past its threshold: every other entry ahead of it
  // closing and opening a bank after a write, plus a turnaround and the hold
  localparam longint ROW_SERVICE = (WR_DATA + T_WR + T_RP + T_RCD + 7) / 8 + 4;
  localparam longint SERVICE = longint'(NUM_ENTRIES) * ROW_SERVICE + 16 + 14 + 64;

  // ===========================================================================
  // Model state
  // ===========================================================================
  typedef struct {
    bit     valid;
    bit     pending;
    bit     is_write;
    int     domain;
    int     bank;
    int     row;
    int     col;
    longint seq;
    longint enq;
    bit     hit;
    bit     miss;
    bit     hold;
    bit     granted;
    longint free_at;
    longint wait_from;
  } tb_entry_t;

  typedef struct {
    bit is_write;
    int domain;
    int bank;
    int row;
    int col;
    bit hold;
  } enq_req_t;

  // Command on the bus, for directed checks of the order on a bank
  typedef struct {
    longint cycle;
    int     entry;
    int     bank;
    cmd_e   cmd;
  } bus_log_t;

  typedef struct {
    bit mode;
    int hits_rd[NUM_BANKS];
    int hits_wr[NUM_BANKS];
    bit starve_miss[NUM_BANKS];
    bit col_block[NUM_RANKS];
    bit act_block[NUM_RANKS];
    bit act_stop;
    bit bank_block[NUM_BANKS];
    bit act_lag[NUM_BANKS];
    bit throttle[NUM_ENTRIES];
    bit starving[NUM_ENTRIES];
    bit hit_entry[NUM_ENTRIES];
  } snap_t;

  tb_entry_t                     ent              [     NUM_ENTRIES];
  enq_req_t                      enq_fifo         [               $];
  snap_t                         snap             [            HIST];

  bit                            bank_open        [       NUM_BANKS];
  int                            open_row         [       NUM_BANKS];
  longint                        t_act            [       NUM_BANKS];
  longint                        t_pre            [       NUM_BANKS];
  longint                        t_rd             [       NUM_BANKS];
  longint                        t_wr             [       NUM_BANKS];
  longint                        t_act_bg         [NUM_RANKS*NUM_BG];
  longint                        t_rd_bg          [NUM_RANKS*NUM_BG];
  longint                        t_wr_bg          [NUM_RANKS*NUM_BG];
  longint                        t_act_rk         [       NUM_RANKS];
  longint                        t_rd_rk          [       NUM_RANKS];
  longint                        t_wr_rk          [       NUM_RANKS];
  longint                        act_hist         [       NUM_RANKS] [        4];
  int                            cols_since_row   [       NUM_BANKS];

  // Throttle per (domain, bank), block windows, and which cycle each block began
  bit                            throttle_pair    [     NUM_DOMAINS] [NUM_BANKS];
  longint                        throttle_until   [     NUM_DOMAINS] [NUM_BANKS];
  longint                        col_block_from   [       NUM_RANKS];
  longint                        act_block_from   [       NUM_RANKS];
  longint                        act_stop_from;
  longint                        bank_block_from  [       NUM_BANKS];

  longint                        seq_next;
  int                            test_errors;

  `include "tb_unit_report.svh"

  // Statistics
  longint                        col_cmds;
  longint                        col_by_dom       [     NUM_DOMAINS];
  longint                        act_cmds;
  longint                        pre_cmds;
  longint                        ap_cmds;
  longint                        mode_flips;
  longint                        max_wait;
  longint                        max_wait_dom     [     NUM_DOMAINS];
  longint                        served;
  longint                        lag_holds;
  longint                        lag_grants;
  longint                        last_grant_cycle;
  int                            grant_order      [               $];
  int                            act_order        [               $];
  bus_log_t                      col_log          [               $];
  bus_log_t                      row_log          [               $];

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================
  bit                            random_traffic;
  int                            rd_percent;
  int                            enq_percent;
  int                            num_domains;
  int                            rows_per_bank;
  int                            rank_mask;
  bit                            random_blocks;
  bit                            random_reserve;
  bit                            random_throttle;
  bit                            random_lag;
  int                            lag_left         [       NUM_BANKS];
  int                            rd_free_min;
  int                            rd_free_max;
  bit                            free_ready;
  bit                            force_cap        [     NUM_DOMAINS];
  int                            slow_bank;
  int                            backlog_target   [     NUM_DOMAINS];

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                          clk;
  logic                          rst_n;
  ctrl_cfg_t                     ctrl;
  dom_cfg_t                      dom_cfg          [     NUM_DOMAINS];
  timing_cfg_t                   timing;
  entry_t                        rq_entry         [        RQ_DEPTH];
  entry_t                        wq_entry         [        WQ_DEPTH];
  logic        [   RQ_DEPTH-1:0] rq_older         [        RQ_DEPTH];
  logic        [   WQ_DEPTH-1:0] wq_older         [        WQ_DEPTH];
  logic        [   RQ_CNT_W-1:0] rq_count;
  logic        [   WQ_CNT_W-1:0] wq_count;
  logic        [NUM_DOMAINS-1:0] wr_dom_at_cap;
  bank_ready_t                   bank_ready;
  logic        [  NUM_BANKS-1:0] bank_open_vec;
  logic                          act_stop;
  logic        [  NUM_RANKS-1:0] act_block;
  logic        [  NUM_RANKS-1:0] col_block;
  logic        [  NUM_BANKS-1:0] bank_block;
  logic                          maint_reserve;
  logic        [  NUM_BANKS-1:0] act_lag;
  issued_t                       issued0;
  issued_t                       issued1;
  logic                          interval_start;
  col_grant_t                    col_grant;
  row_grant_t                    row_grant;
  logic                          write_mode;

  hz_sched u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_ctrl          (ctrl),
    .i_dom_cfg       (dom_cfg),
    .i_timing        (timing),
    .i_rq_entry      (rq_entry),
    .i_wq_entry      (wq_entry),
    .i_rq_older      (rq_older),
    .i_wq_older      (wq_older),
    .i_rq_count      (rq_count),
    .i_wq_count      (wq_count),
    .i_wr_dom_at_cap (wr_dom_at_cap),
    .i_bank_ready    (bank_ready),
    .i_bank_open     (bank_open_vec),
    .i_act_stop      (act_stop),
    .i_act_block     (act_block),
    .i_col_block     (col_block),
    .i_bank_block    (bank_block),
    .i_maint_reserve (maint_reserve),
    .i_act_lag       (act_lag),
    .i_issued0       (issued0),
    .i_issued1       (issued1),
    .i_interval_start(interval_start),
    .o_col_grant     (col_grant),
    .o_row_grant     (row_grant),
    .o_write_mode    (write_mode)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int rank_of(int bank);
    return bank / BANKS_PER_RANK;
  endfunction

  function automatic int rank_bg_of(int bank);
    return bank / BANKS_PER_BG;
  endfunction

  function automatic int slot_of(bit is_write, int index);
    return is_write ? RQ_DEPTH + index : index;
  endfunction

  function automatic bit same_block(int a, int b);
    return (ent[a].bank == ent[b].bank) && (ent[a].row == ent[b].row) && (ent[a].col == ent[b].col);
  endfunction

  // Same-block order: a read waits for older writes, a write for every older entry
  function automatic bit order_ok(int k);
    for (int j = 0; j < NUM_ENTRIES; j++) begin
      if (j != k && ent[j].valid && ent[j].pending && ent[j].seq < ent[k].seq && same_block(
          j, k
        ) && (ent[k].is_write || ent[j].is_write)) begin
        return 1'b0;
      end
    end
    return !ent[k].hold;
  endfunction

  function automatic bit urgent(int k);
    if (!ent[k].is_write) begin
      return 1'b0;
    end
    for (int j = 0; j < RQ_DEPTH; j++) begin
      if (ent[j].valid && ent[j].pending && ent[j].seq > ent[k].seq && same_block(j, k)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit starving(int k);
    return ent[k].pending && (cycle + 1 - ent[k].enq > longint'(dom_cfg[ent[k].domain].starve));
  endfunction

  function automatic bit throttled(int k);
    return throttle_pair[ent[k].domain][ent[k].bank];
  endfunction

  // ===========================================================================
  // Timing model
  // ===========================================================================
  function automatic void timing_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = 1'b0;
      open_row[b]  = 0;
      t_act[b]     = NEVER;
      t_pre[b]     = NEVER;
      t_rd[b]      = NEVER;
      t_wr[b]      = NEVER;
      cols_since_row[b] = 0;
    end
    for (int g = 0; g < NUM_RANKS * NUM_BG; g++) begin
      t_act_bg[g] = NEVER;
      t_rd_bg[g]  = NEVER;
      t_wr_bg[g]  = NEVER;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      t_act_rk[r] = NEVER;
      t_rd_rk[r]  = NEVER;
      t_wr_rk[r]  = NEVER;
      for (int h = 0; h < 4; h++) begin
        act_hist[r][h] = NEVER;
      end
    end
  endfunction

  // Empty string when the command is legal at nCK time t
  function automatic string rule_check(cmd_e cmd, int b, longint t);
    int r;
    int o;
    int g;
    r = rank_of(b);
    o = 1 - r;
    g = rank_bg_of(b);
    case (cmd)
      CMD_ACT: begin
        if (bank_open[b]) return "ACT to an open bank";
        if (t < t_pre[b] + T_RP) return "tRP";
        if (t < t_act[b] + T_RC) return "tRC";
        if (t < t_act_rk[r] + T_RRD_S) return "tRRD_S";
        if (t < t_act_bg[g] + T_RRD_L) return "tRRD_L";
        if (t < act_hist[r][0] + T_FAW) return "tFAW";
      end
      CMD_PRE: begin
        if (!bank_open[b]) return "PRE to a closed bank";
        if (t < t_act[b] + T_RAS) return "tRAS";
        if (t < t_rd[b] + T_RTP) return "tRTP";
        if (t < t_wr[b] + WR_DATA + T_WR) return "tWR";
      end
      CMD_RD, CMD_RDA: begin
        if (!bank_open[b]) return "RD to a closed bank";
        if (t < t_act[b] + T_RCD) return "tRCD";
        if (t < t_rd_bg[g] + T_CCD_L) return "tCCD_L";
        if (t < t_wr_bg[g] + WR_DATA + T_WTR_L) return "tWTR_L";
        if (t < t_rd_rk[r] + T_CCD_S) return "tCCD_S";
        if (t < t_wr_rk[r] + WR_DATA + T_WTR_S) return "tWTR_S";
        if (t < t_rd_rk[o] + T_RDRD) return "RD to RD other rank";
        if (t < t_wr_rk[o] + T_WRRD) return "WR to RD other rank";
      end
      CMD_WR, CMD_WRA: begin
        if (!bank_open[b]) return "WR to a closed bank";
        if (t < t_act[b] + T_RCD) return "tRCD";
        if (t < t_wr_bg[g] + T_CCD_LW) return "tCCD_L_WR";
        if (t < t_rd_rk[r] + T_RTW) return "tRTW";
        if (t < t_wr_rk[r] + T_CCD_S) return "tCCD_S";
        if (t < t_wr_rk[o] + T_WRWR) return "WR to WR other rank";
        if (t < t_rd_rk[o] + T_RDWR) return "RD to WR other rank";
      end
      default: return "unexpected command";
    endcase
    return "";
  endfunction

  function automatic void timing_apply(cmd_e cmd, int b, longint t, int row);
    int r;
    int g;
    r = rank_of(b);
    g = rank_bg_of(b);
    case (cmd)
      CMD_ACT: begin
        bank_open[b] = 1'b1;
        open_row[b]  = row;
        t_act[b]     = t;
        t_act_bg[g]  = t;
        t_act_rk[r]  = t;
        for (int h = 0; h < 3; h++) begin
          act_hist[r][h] = act_hist[r][h+1];
        end
        act_hist[r][3] = t;
      end
      CMD_PRE: begin
        bank_open[b] = 1'b0;
        t_pre[b]     = t;
      end
      CMD_RD, CMD_RDA: begin
        t_rd[b]    = t;
        t_rd_bg[g] = t;
        t_rd_rk[r] = t;
        if (cmd == CMD_RDA) begin
          bank_open[b] = 1'b0;
          t_pre[b]     = (t + T_RTP > t_act[b] + T_RAS) ? t + T_RTP : t_act[b] + T_RAS;
        end
      end
      CMD_WR, CMD_WRA: begin
        t_wr[b]    = t;
        t_wr_bg[g] = t;
        t_wr_rk[r] = t;
        if (cmd == CMD_WRA) begin
          bank_open[b] = 1'b0;
          t_pre[b]     = (t + WR_DATA + T_WR > t_act[b] + T_RAS) ? t + WR_DATA + T_WR :
                                                                   t_act[b] + T_RAS;
        end
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Snapshot of what stage 1 sees in a cycle
  // ===========================================================================
  // Entry state is recorded when it is driven, signals in the cycle they hold
  function automatic void record_signals();
    int s;
    s                = int'(cycle % HIST);
    snap[s].mode     = write_mode;
    snap[s].act_stop = act_stop;
    for (int b = 0; b < NUM_BANKS; b++) begin
      snap[s].bank_block[b] = bank_block[b];
      snap[s].act_lag[b]    = act_lag[b];
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      snap[s].col_block[r] = col_block[r];
      snap[s].act_block[r] = act_block[r];
    end

    // A hit granted in this cycle no longer counts as queued for its row
    if (col_grant.valid) begin
      int k;
      k = slot_of(col_grant.is_write, int'(col_grant.entry));
      if (k < NUM_ENTRIES && snap[s].hit_entry[k]) begin
        snap[s].hit_entry[k] = 1'b0;
        if (ent[k].is_write) begin
          snap[s].hits_wr[ent[k].bank]--;
        end else begin
          snap[s].hits_rd[ent[k].bank]--;
        end
      end
    end
  endfunction

  function automatic void take_snapshot(longint c);
    int s;
    s = int'(c % HIST);
    for (int b = 0; b < NUM_BANKS; b++) begin
      snap[s].hits_rd[b]     = 0;
      snap[s].hits_wr[b]     = 0;
      snap[s].starve_miss[b] = 1'b0;
    end
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      snap[s].throttle[k]  = ent[k].valid && throttled(k);
      snap[s].starving[k]  = ent[k].valid && starving(k);
      snap[s].hit_entry[k] = ent[k].valid && ent[k].pending && ent[k].hit && !ent[k].granted;
      if (snap[s].hit_entry[k]) begin
        if (ent[k].is_write) begin
          snap[s].hits_wr[ent[k].bank]++;
        end else begin
          snap[s].hits_rd[ent[k].bank]++;
        end
      end
      if (ent[k].valid && ent[k].pending && ent[k].miss && snap[s].starving[k] &&
          !snap[s].throttle[k]) begin
        snap[s].starve_miss[ent[k].bank] = 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Checks of grants in the cycle they are visible
  // ===========================================================================
  function automatic void check_grants();
    int s;
    int k;
    int b;
    s = int'((cycle + HIST - 2) % HIST);

    if ((col_grant.valid || row_grant.valid) && !ctrl.enable) begin
      fail("grant while disabled");
    end

    if (col_grant.valid) begin
      k = slot_of(col_grant.is_write, int'(col_grant.entry));
      b = ent[k].bank;
      if (col_grant.is_write && int'(col_grant.entry) >= WQ_DEPTH) begin
        fail("write grant index out of range");
      end else if (!ent[k].valid || !ent[k].pending) begin
        fail($sformatf("column grant of entry %0d that is not pending", k));
      end else if (!ent[k].hit) begin
        fail($sformatf("column grant of entry %0d without a row hit", k));
      end else if (!order_ok(k)) begin
        fail($sformatf("column grant of entry %0d against its same-block order", k));
      end else if (ent[k].granted) begin
        fail($sformatf("entry %0d granted a second column command", k));
      end
      if (cycle >= 2 && col_grant.is_write != snap[s].mode) begin
        fail("column grant of the other direction");
      end
      if (cycle >= 2 && (snap[s].col_block[rank_of(b)] || snap[s].bank_block[b])) begin
        fail("column grant for a blocked rank or bank");
      end
      if (cycle >= 2) begin
        int hits;
        hits = snap[s].hits_rd[b] + snap[s].hits_wr[b];
        if (col_grant.auto_pre != (hits <= 1)) begin
          fail($sformatf(
               "auto-precharge %0d with %0d queued hits in bank %0d", col_grant.auto_pre, hits, b));
        end
      end
      ent[k].granted = 1'b1;
      grant_order.push_back(k);
      cols_since_row[b]++;
    end

    if (row_grant.valid) begin
      k = slot_of(row_grant.is_write, int'(row_grant.entry));
      b = ent[k].bank;
      if (!ent[k].valid || !ent[k].pending) begin
        fail($sformatf("row grant of entry %0d that is not pending", k));
      end else if (ent[k].hit) begin
        fail($sformatf("row grant of entry %0d that already hits", k));
      end else if (row_grant.is_act == ent[k].miss) begin
        fail($sformatf("row grant of entry %0d with the wrong command", k));
      end
      if (cycle >= 2 && snap[s].throttle[k]) begin
        fail($sformatf("row grant of throttled entry %0d", k));
      end
      if (cycle >= 2 && row_grant.is_act && (snap[s].act_stop || snap[s].act_block[rank_of(
          b
        )] || snap[s].bank_block[b])) begin
        fail("ACT grant while activations are blocked");
      end
      if (cycle >= 2 && snap[s].act_lag[b]) begin
        fail($sformatf("%s grant to bank %0d in its activation lag",
                       row_grant.is_act ? "ACT" : "PRE", b));
      end
      if (cycle >= 3 && snap[(s+HIST-1)%HIST].act_lag[b]) begin
        lag_grants++;
      end
      if (cycle >= 2 && !row_grant.is_act) begin
        int hits;
        hits = snap[s].mode ? snap[s].hits_wr[b] : snap[s].hits_rd[b];
        if (hits != 0 && !snap[s].starve_miss[b] && cols_since_row[b] < HIT_CAP) begin
          fail($sformatf("PRE of bank %0d with %0d queued hits", b, hits));
        end
      end
      if (row_grant.is_act) begin
        act_order.push_back(k);
      end
      cols_since_row[b] = 0;
    end
  endfunction

  // ===========================================================================
  // Checks and effects of the commands on the bus
  // ===========================================================================
  function automatic void check_block(string what, longint from);
    if (from != NEVER && cycle >= from + BLOCK_COVER) begin
      fail($sformatf("%s on the bus %0d cycles into its block", what, cycle - from));
    end
  endfunction

  function automatic void bus_cycle();
    longint t;
    string  why;
    int     b0;
    int     b1;

    b0 = int'({issued0.slot.rank, issued0.slot.bg, issued0.slot.ba});
    b1 = int'({issued1.slot.rank, issued1.slot.bg, issued1.slot.ba});

    if (issued0.slot.valid && issued1.slot.valid && b0 == b1) begin
      fail($sformatf("both slots on bank %0d", b0));
    end

    // Slot 0 at phase 0 comes before slot 1 at phase 4
    if (issued0.slot.valid) begin
      int k;
      t   = 8 * cycle + longint'(COL_PHASE);
      k   = slot_of(issued0.is_write, int'(issued0.entry));
      why = rule_check(issued0.slot.cmd, b0, t);
      if (why != "" && !free_ready) begin
        fail($sformatf("%s to bank %0d breaks %s", issued0.slot.cmd.name(), b0, why));
      end
      check_block("column command", col_block_from[rank_of(b0)]);
      check_block("column command", bank_block_from[b0]);
      timing_apply(issued0.slot.cmd, b0, t, 0);
      if (issued0.slot.cmd inside {CMD_RDA, CMD_WRA}) begin
        close_bank(b0);
        ap_cmds++;
      end
      col_log.push_back('{cycle: cycle, entry: k, bank: b0, cmd: issued0.slot.cmd});
      ent[k].pending = 1'b0;
      ent[k].free_at = issued0.is_write ? cycle + longint'(TIMING_RESET.t_wrdata) :
                                          cycle + longint'($urandom_range(rd_free_max, rd_free_min))
        ;
      col_cmds++;
      col_by_dom[ent[k].domain]++;
      served++;
      if (cycle - ent[k].enq > max_wait) begin
        max_wait = cycle - ent[k].enq;
      end
      if (cycle - ent[k].enq > max_wait_dom[ent[k].domain]) begin
        max_wait_dom[ent[k].domain] = cycle - ent[k].enq;
      end
      if (cycle - ent[k].wait_from > longint'(dom_cfg[ent[k].domain].starve) + SERVICE) begin
        fail($sformatf(
             "entry %0d served %0d cycles after its last block or throttle",
             k,
             cycle - ent[k].wait_from
             ));
      end
    end

    if (issued1.slot.valid) begin
      int k;
      t   = 8 * cycle + longint'(ROW_PHASE);
      k   = slot_of(issued1.is_write, int'(issued1.entry));
      row_log.push_back('{cycle: cycle, entry: k, bank: b1, cmd: issued1.slot.cmd});
      why = rule_check(issued1.slot.cmd, b1, t);
      if (why != "" && !free_ready) begin
        fail($sformatf("%s to bank %0d breaks %s", issued1.slot.cmd.name(), b1, why));
      end
      check_block("row command", bank_block_from[b1]);
      if (issued1.slot.cmd == CMD_ACT) begin
        check_block("ACT", act_block_from[rank_of(b1)]);
        check_block("ACT", act_stop_from);
        act_cmds++;
      end else begin
        pre_cmds++;
      end
      timing_apply(issued1.slot.cmd, b1, t, int'(issued1.slot.row));
      if (issued1.slot.cmd == CMD_ACT) begin
        open_bank(b1, int'(issued1.slot.row));
      end else begin
        close_bank(b1);
      end
      if (ent[k].bank != b1) begin
        fail("row command bank differs from its entry");
      end
    end
  endfunction

  function automatic void open_bank(int b, int row);
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      if (ent[k].valid && ent[k].bank == b) begin
        ent[k].hit  = (ent[k].row == row);
        ent[k].miss = (ent[k].row != row);
      end
    end
  endfunction

  function automatic void close_bank(int b);
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      if (ent[k].valid && ent[k].bank == b) begin
        ent[k].hit  = 1'b0;
        ent[k].miss = 1'b0;
      end
    end
  endfunction

  // ===========================================================================
  // Issue stage model: a grant visible in cycle g is on the bus in g + 1
  // ===========================================================================
  function automatic void issue_next(output issued_t slot0, output issued_t slot1);
    slot0 = '0;
    slot1 = '0;
    if (col_grant.valid) begin
      int k;
      k = slot_of(col_grant.is_write, int'(col_grant.entry));
      slot0.slot.valid = 1'b1;
      slot0.slot.cmd    = col_grant.is_write ? (col_grant.auto_pre ? CMD_WRA : CMD_WR) :
                                               (col_grant.auto_pre ? CMD_RDA : CMD_RD);
      slot0.slot.rank = 1'(ent[k].bank / BANKS_PER_RANK);
      slot0.slot.bg = 3'((ent[k].bank / BANKS_PER_BG) % NUM_BG);
      slot0.slot.ba = 2'(ent[k].bank % BANKS_PER_BG);
      slot0.slot.row = 16'(ent[k].row);
      slot0.slot.col = 10'(ent[k].col * 16);
      slot0.slot.phase = COL_PHASE;
      slot0.slot.trace = '{valid: 1'b1, domain: 4'(ent[k].domain)};
      slot0.from_queue = 1'b1;
      slot0.is_write = col_grant.is_write;
      slot0.entry = col_grant.entry;
    end
    if (row_grant.valid) begin
      int k;
      k                = slot_of(row_grant.is_write, int'(row_grant.entry));
      slot1.slot.valid = 1'b1;
      slot1.slot.cmd   = row_grant.is_act ? CMD_ACT : CMD_PRE;
      slot1.slot.rank  = 1'(ent[k].bank / BANKS_PER_RANK);
      slot1.slot.bg    = 3'((ent[k].bank / BANKS_PER_BG) % NUM_BG);
      slot1.slot.ba    = 2'(ent[k].bank % BANKS_PER_BG);
      slot1.slot.row   = 16'(ent[k].row);
      slot1.slot.phase = ROW_PHASE;
      slot1.slot.trace = '{valid: 1'b1, domain: 4'(ent[k].domain)};
      slot1.from_queue = 1'b1;
      slot1.is_write   = row_grant.is_write;
      slot1.entry      = row_grant.entry;
    end
  endfunction

  // ===========================================================================
  // Queue model
  // ===========================================================================
  function automatic int count_dom(bit is_write, int domain);
    int n;
    n = 0;
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      if (ent[k].valid && ent[k].is_write == is_write && ent[k].domain == domain) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int free_slot(bit is_write);
    int first;
    int last;
    int start;
    first = is_write ? RQ_DEPTH : 0;
    last  = is_write ? NUM_ENTRIES : RQ_DEPTH;
    start = $urandom_range(last - 1, first);
    for (int n = 0; n < last - first; n++) begin
      int k;
      k = first + (start - first + n) % (last - first);
      if (!ent[k].valid) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic bit enqueue(enq_req_t req);
    int k;
    k = free_slot(req.is_write);
    if (k < 0) begin
      return 1'b0;
    end
    ent[k].valid     = 1'b1;
    ent[k].pending   = 1'b1;
    ent[k].is_write  = req.is_write;
    ent[k].domain    = req.domain;
    ent[k].bank      = req.bank;
    ent[k].row       = req.row;
    ent[k].col       = req.col;
    ent[k].seq       = seq_next++;
    ent[k].enq       = cycle + 1;
    ent[k].hit       = bank_open[req.bank] && (open_row[req.bank] == req.row);
    ent[k].miss      = bank_open[req.bank] && (open_row[req.bank] != req.row);
    ent[k].hold      = req.hold;
    ent[k].granted   = 1'b0;
    ent[k].free_at   = 0;
    ent[k].wait_from = cycle + 1;
    return 1'b1;
  endfunction

  function automatic enq_req_t random_request(int domain, bit is_write);
    enq_req_t req;
    int       rank;
    rank         = (rank_mask == 3) ? $urandom_range(1, 0) : ((rank_mask == 2) ? 1 : 0);
    req.is_write = is_write;
    req.domain   = domain;
    req.bank     = rank * BANKS_PER_RANK + $urandom_range(BANKS_PER_RANK - 1, 0);
    req.row      = $urandom_range(rows_per_bank - 1, 0);
    req.col      = $urandom_range(63, 0);
    req.hold     = 1'b0;
    return req;
  endfunction

  function automatic void queue_cycle();
    // Frees
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      if (ent[k].valid && !ent[k].pending && ent[k].free_at <= cycle) begin
        ent[k].valid = 1'b0;
        ent[k].hit   = 1'b0;
        ent[k].miss  = 1'b0;
      end
    end

    // Directed enqueues, at most one read and one write per cycle
    begin
      bit took_rd;
      bit took_wr;
      took_rd = 1'b0;
      took_wr = 1'b0;
      while (enq_fifo.size() > 0) begin
        enq_req_t req;
        req = enq_fifo[0];
        if ((req.is_write && took_wr) || (!req.is_write && took_rd)) begin
          break;
        end
        if (!enqueue(req)) begin
          break;
        end
        void'(enq_fifo.pop_front());
        if (req.is_write) begin
          took_wr = 1'b1;
        end else begin
          took_rd = 1'b1;
        end
      end
    end

    // Random traffic under the per-domain caps
    if (random_traffic && $urandom_range(99, 0) < enq_percent) begin
      int domain;
      bit is_write;
      domain   = $urandom_range(num_domains - 1, 0);
      is_write = ($urandom_range(99, 0) >= rd_percent);
      if (count_dom(
          is_write, domain
        ) < (is_write ? int'(dom_cfg[domain].wr_cap) : int'(dom_cfg[domain].rd_cap))) begin
        void'(enqueue(random_request(domain, is_write)));
      end
    end

    // Backlogged domains keep a fixed number of reads queued
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (backlog_target[d] > 0 && count_dom(1'b0, d) < backlog_target[d]) begin
        void'(enqueue(random_request(d, 1'b0)));
      end
    end
  endfunction

  // ===========================================================================
  // Random blocks, reservations and throttles
  // ===========================================================================
  function automatic void block_cycle();
    if (random_blocks) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (col_block[r] ? ($urandom_range(19, 0) == 0) : ($urandom_range(599, 0) == 0)) begin
          col_block[r] <= !col_block[r];
          act_block[r] <= !col_block[r];
        end
      end
      if (act_stop ? ($urandom_range(29, 0) == 0) : ($urandom_range(999, 0) == 0)) begin
        act_stop <= !act_stop;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_block[b] ? ($urandom_range(9, 0) == 0) : ($urandom_range(9999, 0) == 0)) begin
          bank_block[b] <= !bank_block[b];
        end
      end
    end
    if (random_lag) begin
      if ($urandom_range(1, 0) == 0) begin
        int k;
        k = $urandom_range(NUM_ENTRIES - 1, 0);
        if (ent[k].valid && ent[k].pending && !ent[k].hit && lag_left[ent[k].bank] == 0) begin
          lag_left[ent[k].bank] = $urandom_range(6, 1);
          lag_holds++;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_lag[b] <= (lag_left[b] != 0);
        if (lag_left[b] != 0) begin
          lag_left[b]--;
        end
      end
    end
    if (random_reserve) begin
      maint_reserve <= ($urandom_range(49, 0) == 0);
    end
    if (random_throttle) begin
      if ($urandom_range(199, 0) == 0) begin
        int d;
        int b;
        d = $urandom_range(num_domains - 1, 0);
        b = $urandom_range(NUM_BANKS - 1, 0);
        throttle_pair[d][b] = 1'b1;
        throttle_until[d][b] = cycle + longint'($urandom_range(500, 50));
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (throttle_pair[d][b] && throttle_until[d][b] <= cycle) begin
            throttle_pair[d][b] = 1'b0;
          end
        end
      end
    end
  endfunction

  // Begin cycle of each continuous block, for the bus checks. The service bound
  // of an entry counts from the end of its last throttle or block.
  function automatic void track_blocks();
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      int r;
      r = rank_of(ent[k].bank);
      if (ent[k].valid && (throttled(
          k
        ) || col_block[r] || act_block[r] || act_stop || bank_block[ent[k].bank] ||
          ent[k].bank == slow_bank || act_lag[ent[k].bank])) begin
        ent[k].wait_from = cycle + 1;
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      col_block_from[r] = col_block[r] ? ((col_block_from[r] == NEVER) ? cycle : col_block_from[r]) :
                                         NEVER;
      act_block_from[r] = act_block[r] ? ((act_block_from[r] == NEVER) ? cycle : act_block_from[r]) :
                                         NEVER;
    end
    act_stop_from = act_stop ? ((act_stop_from == NEVER) ? cycle : act_stop_from) : NEVER;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_block_from[b] = bank_block[b] ?
                           ((bank_block_from[b] == NEVER) ? cycle : bank_block_from[b]) : NEVER;
    end
  endfunction

  // ===========================================================================
  // Inputs for the next cycle
  // ===========================================================================
  function automatic void drive_inputs();
    int rd_total;
    int wr_total;
    rd_total = 0;
    wr_total = 0;
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      entry_t e;
      e = '0;
      if (ent[k].valid) begin
        e.pending  = ent[k].pending;
        e.domain   = 4'(ent[k].domain);
        e.bank     = 6'(ent[k].bank);
        e.row      = 16'(ent[k].row);
        e.col      = 6'(ent[k].col);
        e.row_hit  = ent[k].hit;
        e.row_miss = ent[k].miss;
        e.order_ok = ent[k].pending && order_ok(k);
        e.throttle = throttled(k);
        e.urgent   = ent[k].pending && urgent(k);
        e.starving = starving(k);
      end
      if (k < RQ_DEPTH) begin
        rq_entry[k] <= e;
        rd_total += int'(ent[k].valid);
        for (int j = 0; j < RQ_DEPTH; j++) begin
          rq_older[k][j] <= ent[k].valid && ent[j].valid && (ent[j].seq < ent[k].seq);
        end
      end else begin
        wq_entry[k-RQ_DEPTH] <= e;
        wr_total += int'(ent[k].valid);
        for (int j = 0; j < WQ_DEPTH; j++) begin
          wq_older[k-RQ_DEPTH][j] <= ent[k].valid && ent[RQ_DEPTH+j].valid &&
                                     (ent[RQ_DEPTH+j].seq < ent[k].seq);
        end
      end
    end
    rq_count <= RQ_CNT_W'(rd_total);
    wq_count <= WQ_CNT_W'(wr_total);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      wr_dom_at_cap[d] <= force_cap[d] || (count_dom(1'b1, d) >= int'(dom_cfg[d].wr_cap));
    end

    // Readiness for the bus three cycles after the next one
    for (int b = 0; b < NUM_BANKS; b++) begin
      longint t_next;
      t_next = 8 * (cycle + 1 + SCHED_LOOKAHEAD);
      if (free_ready) begin
        bank_ready.act[b] <= !bank_open[b];
        bank_ready.pre[b] <= bank_open[b];
        bank_ready.rd[b]  <= bank_open[b];
        bank_ready.wr[b]  <= bank_open[b];
      end else begin
        bank_ready.act[b] <= (rule_check(CMD_ACT, b, t_next + longint'(ROW_PHASE)) == "");
        bank_ready.pre[b] <= (rule_check(CMD_PRE, b, t_next + longint'(ROW_PHASE)) == "");
        bank_ready.rd[b]  <= (rule_check(CMD_RD, b, t_next + longint'(COL_PHASE)) == "");
        bank_ready.wr[b]  <= (rule_check(CMD_WR, b, t_next + longint'(COL_PHASE)) == "");
      end
      bank_open_vec[b]  <= bank_open[b];
    end

    // A bank held not ready, as a DRAM with long timing would
    if (slow_bank >= 0) begin
      bank_ready.act[slow_bank] <= 1'b0;
      bank_ready.pre[slow_bank] <= 1'b0;
      bank_ready.rd[slow_bank]  <= 1'b0;
      bank_ready.wr[slow_bank]  <= 1'b0;
    end
  endfunction

  // ===========================================================================
  // Cycle process
  // ===========================================================================
  bit running;
  bit last_mode;
  bit reserve_prev;

  always @(posedge clk) begin
    if (running) begin
      issued_t slot0;
      issued_t slot1;
      record_signals();
      if (row_grant.valid && reserve_prev) begin
        fail("row grant in the cycle after a maintenance reservation");
      end
      reserve_prev = maint_reserve;
      check_grants();
      bus_cycle();
      issue_next(slot0, slot1);
      issued0 <= slot0;
      issued1 <= slot1;
      if (col_grant.valid || row_grant.valid) begin
        last_grant_cycle = cycle;
      end
      if (write_mode != last_mode) begin
        mode_flips++;
        if ($test$plusargs("TRACE")) $display("cycle %0d mode %0d", cycle, write_mode);
      end
      if ($test$plusargs("TRACE") && col_grant.valid)
        $display("cycle %0d col grant w%0d e%0d", cycle, col_grant.is_write, col_grant.entry);
      last_mode = write_mode;
      track_blocks();
      queue_cycle();
      block_cycle();
      drive_inputs();
      take_snapshot(cycle + 1);
      cycle++;
    end
  end

  // ===========================================================================
  // Test control
  // ===========================================================================
  function automatic void set_defaults();
    ctrl                = '0;
    ctrl.enable         = 1'b1;
    ctrl.wq_high        = 6'd24;
    ctrl.wq_low         = 6'd8;
    ctrl.rd_idle        = 16'd64;
    ctrl.wr_full_margin = 6'd4;
    timing              = TIMING_RESET;
    slow_bank           = -1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d]        = DOM_CFG_RESET;
      force_cap[d]      = 1'b0;
      backlog_target[d] = 0;
      col_by_dom[d]     = 0;
      max_wait_dom[d]   = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        throttle_pair[d][b]  = 1'b0;
        throttle_until[d][b] = 0;
      end
    end
    random_traffic  = 1'b0;
    rd_percent      = 70;
    enq_percent     = 60;
    num_domains     = NUM_DOM_USE;
    rows_per_bank   = 4;
    rank_mask       = 3;
    random_blocks   = 1'b0;
    random_reserve  = 1'b0;
    random_throttle = 1'b0;
    random_lag      = 1'b0;
    rd_free_min     = 2;
    rd_free_max     = 12;
    free_ready      = 1'b0;
  endfunction

  task automatic start();
    rst_n          = 1'b0;
    act_stop       = 1'b0;
    act_block      = '0;
    col_block      = '0;
    bank_block     = '0;
    maint_reserve  = 1'b0;
    act_lag        = '0;
    interval_start = 1'b0;
    issued0        = '0;
    issued1        = '0;
    bank_ready     = '0;
    bank_open_vec  = '0;
    rq_count       = '0;
    wq_count       = '0;
    wr_dom_at_cap  = '0;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      rq_entry[k] = '0;
      rq_older[k] = '0;
    end
    for (int k = 0; k < WQ_DEPTH; k++) begin
      wq_entry[k] = '0;
      wq_older[k] = '0;
    end
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      ent[k] = '{default: 0};
    end
    timing_reset();
    for (int r = 0; r < NUM_RANKS; r++) begin
      col_block_from[r] = NEVER;
      act_block_from[r] = NEVER;
    end
    act_stop_from = NEVER;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_block_from[b] = NEVER;
      lag_left[b]        = 0;
    end
    cycle        = 0;
    seq_next     = 0;
    col_cmds     = 0;
    act_cmds     = 0;
    pre_cmds     = 0;
    ap_cmds      = 0;
    mode_flips   = 0;
    max_wait     = 0;
    served       = 0;
    lag_holds    = 0;
    lag_grants   = 0;
    last_mode    = 1'b0;
    reserve_prev = 1'b0;
    grant_order.delete();
    act_order.delete();
    col_log.delete();
    row_log.delete();
    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    running <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int pending_count();
    int n;
    n = 0;
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      n += int'(ent[k].valid && ent[k].pending);
    end
    return n;
  endfunction

  // Stop new traffic and wait until every entry has been served
  task automatic drain(int limit);
    random_traffic = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      backlog_target[d] = 0;
    end
    for (int n = 0; n < limit && (pending_count() != 0 || enq_fifo.size() != 0); n++) begin
      @(posedge clk);
    end
    if (pending_count() != 0 || enq_fifo.size() != 0) begin
      fail($sformatf("%0d entries still pending after draining", pending_count()));
    end
  endtask

  function automatic void push(bit is_write, int domain, int bank, int row, int col, bit hold);
    enq_req_t req;
    req.is_write = is_write;
    req.domain   = domain;
    req.bank     = bank;
    req.row      = row;
    req.col      = col;
    req.hold     = hold;
    enq_fifo.push_back(req);
  endfunction

  function automatic int bank_index(int rank, int bg, int ba);
    return rank * BANKS_PER_RANK + bg * BANKS_PER_BG + ba;
  endfunction

  task automatic wait_mode(bit mode, int limit, output int waited);
    waited = 0;
    while (write_mode != mode && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  `include "tb_hz_sched_tests.svh"

  initial begin
    int seed;
    running     = 1'b0;
    errors      = 0;
    test_errors = 0;
    first_error = "";
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random_mix";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    set_defaults();
    run_test(test_name);
    report();
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL watchdog");
    $finish;
  end

endmodule
