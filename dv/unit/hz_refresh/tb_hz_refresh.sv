// =============================================================================
// tb_hz_refresh.sv : maintenance sequencing and ABO unit testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_hz_refresh;

  import hz_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam time CLK_PERIOD = 2857ps;
  localparam int QUIET = 256;  // largest tRFC1 or tRFM, in cycles
  localparam int HOLD_FROM = 6;  // no new refresh on the bus from fall + 6
  localparam int SB_BANKS = NUM_BG;
  localparam int TRIES = 6;

  // ===========================================================================
  // Clock, reset and DUT signals
  // ===========================================================================
  logic                                    clk;
  logic                                    rst_n;
  ctrl_cfg_t                               ctrl;
  timing_cfg_t                             timing;
  dom_cfg_t                                dom_cfg             [NUM_DOMAINS];
  issued_t                                 issued0;
  issued_t                                 issued1;
  rank_ready_t                             rank_ready;
  logic        [            NUM_BANKS-1:0] bank_open;
  logic        [            NUM_RANKS-1:0] rank_pending;
  logic                                    alert_n;
  logic        [            NUM_RANKS-1:0] tb_rfm_req;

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

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  hz_refresh u_refresh (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_ctrl           (ctrl),
      .i_timing         (timing),
      .i_issued0        (issued0),
      .i_issued1        (issued1),
      .i_rank_ready     (rank_ready),
      .i_bank_open      (bank_open),
      .i_rank_pending   (rank_pending),
      .i_rfm_req        (rfm_req | tb_rfm_req),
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
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_ctrl               (ctrl),
      .i_dom_cfg            (dom_cfg),
      .i_alert_n            (alert_n),
      .i_issued0            (issued0),
      .i_issued1            (issued1),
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
  // Test knobs
  // ===========================================================================
  `include "tb_unit_report.svh"

  int seed;
  int run_cycles;
  bit traffic_on[NUM_RANKS];
  int wr_percent;
  int    alert_mode;  // 0 none, 1 random, 2 during REF, 3 after REF, 4 burst, 5 reset, 6 REF due, 7 held
  bit alert_sb_ref;  // mode 2/3 trigger on REFsb instead of REFab
  int alert_delay;
  int needed;  // RFMs before ALERT_n release
  bit release_at_end;
  bit check_pending_rank;  // rank 0 always pending: refresh only when urgent
  bit check_idle_rank;  // rank 1 idle: pulls in to the limit
  int ref_enable_at;
  int stop_override;
  bit prd_check;  // scheduled commands land exactly on the grid
  int periodic_at_tick;  // switch to periodic mode at this interval boundary
  int pre_percent;  // chance that a stub row pick to an open bank is a PRE
  bit col_first;  // stub columns serve freshly opened rows first
  int stall_bank;  // bank whose opened row never gets a column (a write in read mode)
  bit drain_check;  // no unforced refresh closes a row before its column
  bit probe_on;  // ACTs placed around the quiet-window activation stop of rank 0
  bit probe_pair;  // a second probe ACT of another domain one cycle after the first
  int cap_flips;  // mode changes at the interval boundaries from the second one on
  int switch_mode;  // 1 demand to periodic with an episode in force, 2 periodic to demand,
                    // 3 as 1 with the episode's end checked
  int late_allowed;  // scheduled commands that may issue late
  int switch_lead;  // ALERT_n falls this many cycles before the switch boundary
  int alert_low;  // cycles ALERT_n stays low, or 0 for release by the source rank's RFMs
  bit order_check;  // no traffic: refresh starts follow forced, urgent, then alternating
  int enable_at;  // cycle in which ENABLE is set
  int disable_at;  // ENABLE cleared in this cycle and set again in reenable_at, or -1
  int reenable_at;
  int expect_rank;  // rank whose REFab must be on the bus at the first enable + expect_at
  int expect_at;
  bit bound_hold;  // first RFMab of rank 0 held to the ALERT bound, rank 1's to one cycle before

  // ===========================================================================
  // Bank model at nCK precision
  // ===========================================================================
  class bank_model;
    bit          open_b  [NUM_BANKS];
    bit          opened  [NUM_BANKS];  // activated, no column yet
    longint      act_ok  [NUM_BANKS];
    longint      pre_ok  [NUM_BANKS];
    longint      col_ok  [NUM_BANKS];
    longint      busy    [NUM_BANKS];
    longint      rrefd   [NUM_RANKS];
    int          rrefd_ba[NUM_RANKS];
    timing_cfg_t tim;

    function new(timing_cfg_t t);
      tim = t;
      for (int b = 0; b < NUM_BANKS; b++) begin
        open_b[b] = 1'b0;
        opened[b] = 1'b0;
        act_ok[b] = 0;
        pre_ok[b] = 0;
        col_ok[b] = 0;
        busy[b]   = 0;
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        rrefd[r]    = 0;
        rrefd_ba[r] = 0;
      end
    endfunction

    // Empty when the command is legal at nCK n
    function string legal(cmd_e cmd, int rank, int bg, int ba, longint n);
      int b;
      b = bank_of(rank, bg, ba);
      case (cmd)
        CMD_ACT: begin
          if (open_b[b]) return "ACT to an open bank";
          if (n < act_ok[b]) return "ACT before tRP/tRC/tRFC";
          if ((n < rrefd[rank]) && (ba != rrefd_ba[rank])) return "ACT before tRREFD";
        end
        CMD_RD, CMD_WR: begin
          if (!open_b[b]) return "column command to a closed bank";
          if (n < col_ok[b]) return "column command before tRCD";
          if (n < busy[b]) return "column command inside refresh";
        end
        CMD_PRE: begin
          if (open_b[b] && (n < pre_ok[b])) return "PRE before tRAS/tRTP/tWR";
          if (n < busy[b]) return "PRE inside refresh";
        end
        CMD_PREA, CMD_REFAB, CMD_RFMAB: begin
          for (int i = 0; i < BANKS_PER_RANK; i++) begin
            int k;
            k = rank * BANKS_PER_RANK + i;
            if (n < busy[k]) return "command inside refresh";
            if (cmd == CMD_PREA) begin
              if (open_b[k] && (n < pre_ok[k])) return "PREA before tRAS/tRTP/tWR";
            end else begin
              if (open_b[k]) return "REFab/RFMab with an open bank";
              if (n < act_ok[k]) return "REFab/RFMab before tRP";
            end
          end
        end
        CMD_PRESB, CMD_REFSB: begin
          for (int g = 0; g < NUM_BG; g++) begin
            int k;
            k = bank_of(rank, g, ba);
            if (n < busy[k]) return "same-bank command inside refresh";
            if (cmd == CMD_PRESB) begin
              if (open_b[k] && (n < pre_ok[k])) return "PREsb before tRAS/tRTP/tWR";
            end else begin
              if (open_b[k]) return "REFsb with an open bank";
              if (n < act_ok[k]) return "REFsb before tRP";
            end
          end
          if ((cmd == CMD_REFSB) && (n < rrefd[rank])) return "REFsb before tRREFD";
        end
        default: begin
        end
      endcase
      return "";
    endfunction

    function void close_bank(int k, longint n);
      opened[k] = 1'b0;
      if (open_b[k]) begin
        open_b[k] = 1'b0;
        act_ok[k] = max2(act_ok[k], n + tim.t_rp);
      end
    endfunction

    function void apply(cmd_e cmd, int rank, int bg, int ba, longint n);
      int b;
      b = bank_of(rank, bg, ba);
      case (cmd)
        CMD_ACT: begin
          open_b[b] = 1'b1;
          opened[b] = 1'b1;
          act_ok[b] = n + tim.t_rc;
          pre_ok[b] = n + tim.t_ras;
          col_ok[b] = n + tim.t_rcd;
        end
        CMD_RD: begin
          pre_ok[b] = max2(pre_ok[b], n + tim.t_rtp);
          opened[b] = 1'b0;
        end
        CMD_WR: begin
          pre_ok[b] = max2(pre_ok[b], n + tim.t_cwl + 8 + tim.t_wr);
          opened[b] = 1'b0;
        end
        CMD_PRE: close_bank(b, n);
        CMD_PREA: begin
          for (int i = 0; i < BANKS_PER_RANK; i++) close_bank(rank * BANKS_PER_RANK + i, n);
        end
        CMD_PRESB: begin
          for (int g = 0; g < NUM_BG; g++) close_bank(bank_of(rank, g, ba), n);
        end
        CMD_REFAB, CMD_RFMAB: begin
          for (int i = 0; i < BANKS_PER_RANK; i++) begin
            int k;
            longint t;
            k = rank * BANKS_PER_RANK + i;
            t = n + ((cmd == CMD_REFAB) ? tim.t_rfc1 : tim.t_rfm);
            act_ok[k] = max2(act_ok[k], t);
            busy[k] = max2(busy[k], t);
          end
        end
        CMD_REFSB: begin
          for (int g = 0; g < NUM_BG; g++) begin
            int k;
            k = bank_of(rank, g, ba);
            act_ok[k] = max2(act_ok[k], n + tim.t_rfcsb);
            busy[k] = max2(busy[k], n + tim.t_rfcsb);
          end
          rrefd[rank]    = n + tim.t_rrefd;
          rrefd_ba[rank] = ba;
        end
        default: begin
        end
      endcase
    endfunction
  endclass

  bank_model bus_model;
  bank_model proj_model;

  function automatic int bank_of(int rank, int bg, int ba);
    return rank * BANKS_PER_RANK + bg * BANKS_PER_BG + ba;
  endfunction

  function automatic int random_bank(output int rank, output int bg, output int ba);
    rank = $urandom_range(0, NUM_RANKS - 1);
    bg   = $urandom_range(0, NUM_BG - 1);
    ba   = $urandom_range(0, BANKS_PER_BG - 1);
    return bank_of(rank, bg, ba);
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic int cyc_of(int nck);
    return (nck + 7) / 8;
  endfunction

  // The drain and tRP steps of the ALERT bound last at least four cycles
  function automatic int step_cycles(int nck);
    return (cyc_of(nck) < 4) ? 4 : cyc_of(nck);
  endfunction

  // First rule of the ALERT-to-RFM bound, counted from the fall of ALERT_n
  function automatic int alert_bound();
    int stop;
    stop = int'(max2(longint'(ctrl.stop_bound), ctrl.ref_same_bank ? 4 : 2));
    return 3 + stop + 2 + step_cycles(int'(timing.t_cwl) + 8 + int'(timing.t_wr)) +
        step_cycles(int'(timing.t_rp)) + 1;
  endfunction

  function automatic longint held_until(int r);
    return fall_cycle + alert_bound() - ((r == 0) ? 0 : 1);
  endfunction

  // Readiness for the bus of cycle t + 3, from the bus up to t - 1
  function automatic void compute_ready(longint t);
    longint target;
    target = 8 * (t + 3) + ROW_PHASE;
    rank_ready = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_ready.prea[r]  = (bus_model.legal(CMD_PREA, r, 0, 0, target) == "");
      rank_ready.refab[r] = (bus_model.legal(CMD_REFAB, r, 0, 0, target) == "");
      rank_ready.rfmab[r] = (bus_model.legal(CMD_RFMAB, r, 0, 0, target) == "");
      for (int ba = 0; ba < BANKS_PER_BG; ba++) begin
        logic rs;
        logic ps;
        rs = (bus_model.legal(CMD_REFSB, r, 0, ba, target) == "");
        ps = (bus_model.legal(CMD_PRESB, r, 0, ba, target) == "");
        for (int g = 0; g < NUM_BG; g++) begin
          rank_ready.refsb[bank_of(r, g, ba)] = rs;
          rank_ready.presb[bank_of(r, g, ba)] = ps;
        end
      end
    end
    // First RFMabs held to the bound
    if (bound_hold && fresh && fall_cycle >= 0) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (first_rfm[r] < 0 && t + 3 < held_until(r)) rank_ready.rfmab[r] = 1'b0;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) bank_open[b] = bus_model.open_b[b];
  endfunction

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  longint                 enable_cycle;
  longint                 first_enable;
  int                     expect_seen;
  longint                 next_tick;
  int                     ticks;
  int                     debt             [NUM_RANKS];
  bit                     debt_live;
  bit                     catchup          [NUM_RANKS];
  int                     min_debt         [NUM_RANKS];
  int                     ref_units        [NUM_RANKS];
  int                     refsb_count      [NUM_RANKS];
  int                     rfm_total        [NUM_RANKS];
  int                     prea_total       [NUM_RANKS];
  longint                 ref_end_nck      [NUM_RANKS];
  longint                 ref_bus          [NUM_RANKS];
  bit                     ref_was_ab       [NUM_RANKS];
  longint                 last_rfm         [NUM_RANKS];
  longint                 last_rfm_before  [NUM_RANKS];
  bit                     ref_forced       [NUM_RANKS];
  int                     first_delay      [NUM_RANKS];

  // ALERT scenario
  longint                 fall_cycle;
  bit                     fresh;
  bit                     ep_live;
  int                     owed             [NUM_RANKS];
  longint                 first_rfm        [NUM_RANKS];
  longint                 forced_end       [NUM_RANKS];
  int                     src_rank;
  int                     src_got;
  longint                 release_at;
  int                     episodes_checked;
  int                     followon_checked;
  longint                 followon_from;
  int                     followon_state;
  int                     followon_seen    [NUM_RANKS];
  bit                     stop_seen;

  // Scheduled commands expected per rank, as (command, grid bus cycle)
  longint                 sched_grid       [NUM_RANKS] [$];
  bit                     sched_is_ref     [NUM_RANKS] [$];
  longint                 sched_busy       [NUM_RANKS];
  longint                 sched_last       [NUM_RANKS];
  longint                 periodic_since;
  bit                     switch_req;
  int                     sched_seen;
  int                     late_seen;
  int                     cap_count        [NUM_BANKS];
  int                     prd_alerts;
  int                     prd_falls;

  // Opened-row drain and quiet-window probes
  bit                     wasted           [NUM_RANKS];
  int                     hold_cols;
  int                     hold_run         [NUM_RANKS];
  int                     hold_longest;
  int                     forced_waste;
  longint                 probe_target;
  longint                 probe_stop;
  longint                 probe_slot;
  longint                 last_probe_at;
  int                     probe_next;
  int                     probe_bank;
  int                     probe_planned;
  int                     probe_round;
  int                     probe_acts       [        2];
  int                     probe_bank2;
  int                     probe_dom        [        2];
  int                     probe_acts2      [        2];
  int                     probe_split;
  int                     probe_early;
  longint                 periodic_from;
  bit                     periodic_prev;
  int                     cap_carried;
  int                     cap_demand_over;
  int                     flips_done;
  int                     debt_low         [NUM_RANKS];
  int                     prea_checked;
  int                     late_used;
  longint                 inject_at;

  // Episode end after a switch to periodic mode, and refresh start order
  longint                 episode_done     [NUM_RANKS];
  longint                 end_expected;
  int                     end_checks;
  int                     acts_after_end;
  longint                 tick_at;
  int                     last_start;
  int                     order_checks;

  // Stub pipeline
  slot_t                  plan_row1;
  slot_t                  plan_col1;
  logic   [NUM_RANKS-1:0] act_block_prev;
  logic   [NUM_RANKS-1:0] col_block_prev;
  logic   [NUM_BANKS-1:0] bank_block_prev;
  logic                   act_stop_prev;

  // Maintenance commands reach the stub only through readiness
  slot_t                  maint_seen       [        $];
  longint                 maint_seen_cycle [        $];

  function automatic slot_t make_slot(cmd_e cmd, int rank, int bg, int ba, logic [2:0] phase);
    slot_t s;
    s = '0;
    s.valid = 1'b1;
    s.cmd   = cmd;
    s.rank  = RANK_W'(rank);
    s.bg    = BG_W'(bg);
    s.ba    = BA_W'(ba);
    s.phase = phase;
    s.row   = ROW_W'($urandom_range(0, 255));
    s.trace = '{valid: 1'b1, domain: domain_t'($urandom_range(0, NUM_DOMAINS - 1))};
    return s;
  endfunction

  // Probe ACTs go to rank 0 and carry the probe's own domain
  function automatic bit probe_act_ok(int b, longint u);
    return !act_block_prev[0] && !act_stop_prev && !bank_block_prev[b] &&
        (proj_model.legal(CMD_ACT, 0, b / BANKS_PER_BG, b % BANKS_PER_BG, 8 * u + ROW_PHASE) == "");
  endfunction

  function automatic slot_t probe_act(int b, int domain);
    slot_t s;
    s = make_slot(CMD_ACT, 0, b / BANKS_PER_BG, b % BANKS_PER_BG, ROW_PHASE);
    s.trace.domain = domain_t'(domain);
    return s;
  endfunction

  // Row command for bus cycle u, decided with the blocks stage 1 saw in u - 3
  function automatic slot_t stub_row(longint u);
    slot_t s;
    s = '0;
    if (probe_on && u == probe_target) begin
      probe_planned++;
      for (int k = 0; k < BANKS_PER_RANK; k++) begin
        int b;
        b = (probe_next + k) % BANKS_PER_RANK;
        if (probe_act_ok(b, u)) begin
          probe_next = b + 1;
          probe_bank = b;
          last_probe_at = u;
          return probe_act(b, probe_dom[0]);
        end
      end
      if (probe_pair && act_block_prev[0] && u <= probe_stop) begin
        probe_early++;
      end
    end
    if (probe_pair && u == probe_target + 1) begin
      if (act_block_prev[0] && u <= probe_stop) begin
        probe_early++;
      end
      if (act_block_prev[0] && u == probe_stop + 1 && last_probe_at == probe_target) begin
        probe_split++;
      end
      for (int k = 0; k < BANKS_PER_RANK; k++) begin
        int b;
        b = (probe_next + 3 * BANKS_PER_BG + k) % BANKS_PER_RANK;
        if (b / BANKS_PER_BG == probe_bank / BANKS_PER_BG) continue;
        if (probe_act_ok(b, u)) begin
          probe_bank2 = b;
          return probe_act(b, probe_dom[1]);
        end
      end
    end
    for (int i = 0; i < TRIES; i++) begin
      int r;
      int g;
      int a;
      int b;
      longint n;
      b = random_bank(r, g, a);
      n = 8 * u + ROW_PHASE;
      if (!traffic_on[r] || bank_block_prev[b]) continue;
      if (!proj_model.open_b[b]) begin
        if (!act_block_prev[r] && !act_stop_prev && (proj_model.legal(
                CMD_ACT, r, g, a, n
            ) == "")) begin
          s = make_slot(CMD_ACT, r, g, a, ROW_PHASE);
          break;
        end
      end else if (!act_block_prev[r] && !col_block_prev[r] && b != stall_bank && ($urandom_range(
              0, 99
          ) < pre_percent) && (proj_model.legal(
              CMD_PRE, r, g, a, n
          ) == "")) begin
        s = make_slot(CMD_PRE, r, g, a, ROW_PHASE);
        break;
      end
    end
    return s;
  endfunction

  function automatic slot_t stub_col(longint u, slot_t row);
    slot_t s;
    s = '0;
    if (col_first) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        int   r;
        cmd_e c;
        r = b / BANKS_PER_RANK;
        c = ($urandom_range(0, 99) < wr_percent) ? CMD_WR : CMD_RD;
        if (!proj_model.opened[b] || b == stall_bank || bank_block_prev[b] || col_block_prev[r])
          continue;
        if (row.valid && (slot_bank(row) == BANK_W'(b))) continue;
        if (proj_model.legal(
                c, r, (b % BANKS_PER_RANK) / BANKS_PER_BG, b % BANKS_PER_BG, 8 * u + COL_PHASE
            ) == "") begin
          return make_slot(c, r, (b % BANKS_PER_RANK) / BANKS_PER_BG, b % BANKS_PER_BG, COL_PHASE);
        end
      end
    end
    for (int i = 0; i < TRIES; i++) begin
      int r;
      int g;
      int a;
      int b;
      longint n;
      cmd_e c;
      b = random_bank(r, g, a);
      n = 8 * u + COL_PHASE;
      c = ($urandom_range(0, 99) < wr_percent) ? CMD_WR : CMD_RD;
      if (!traffic_on[r] || bank_block_prev[b] || col_block_prev[r] || b == stall_bank) continue;
      if (row.valid && (slot_bank(row) == BANK_W'(b))) continue;
      if (proj_model.open_b[b] && (proj_model.legal(c, r, g, a, n) == "")) begin
        s = make_slot(c, r, g, a, COL_PHASE);
        break;
      end
    end
    return s;
  endfunction

  // ===========================================================================
  // Bus checks
  // ===========================================================================
  task automatic check_bus(slot_t s, bit from_queue);
    longint n;
    string  why;
    int     r;
    n   = 8 * cycle + s.phase;
    r   = int'(s.rank);
    why = bus_model.legal(s.cmd, r, int'(s.bg), int'(s.ba), n);
    if (why != "") fail($sformatf("%s rank %0d bg %0d ba %0d", why, r, s.bg, s.ba));
    if (from_queue) begin
      if (is_col_cmd(
              s.cmd
          ) && bus_model.opened[int'(slot_bank(
              s
          ))] && act_block[r] && !col_block[r]) begin
        hold_cols++;
      end
      if (probe_on && s.cmd == CMD_ACT && r == 0 && int'(slot_bank(
              s
          )) == probe_bank && cycle == probe_target) begin
        probe_acts[(cycle<=probe_stop)?0 : 1]++;
        if (cycle > probe_stop)
          fail($sformatf("ACT on rank 0 %0d cycles after the stop", cycle - probe_stop));
      end
      if (probe_pair && s.cmd == CMD_ACT && r == 0 && int'(slot_bank(
              s
          )) == probe_bank2 && cycle == probe_target + 1) begin
        probe_acts2[(cycle<=probe_stop)?0 : 1]++;
        if (int'(s.trace.domain) != probe_dom[1]) fail("second probe ACT lost its domain");
        if (cycle > probe_stop)
          fail($sformatf("ACT of domain %0d on rank 0 %0d cycles after the stop", probe_dom[1],
                         cycle - probe_stop));
      end
      if (s.cmd == CMD_ACT && end_expected >= 0 && cycle > end_expected + 1) acts_after_end++;
      if (s.cmd == CMD_ACT) begin
        int b;
        b = int'(slot_bank(s));
        cap_count[b]++;
        // Cap from x + 4, x being the first cycle of periodic mode
        if (ctrl.periodic && periodic_prev && cycle >= periodic_from + 4 &&
            ctrl.prd_act_cap != 0 &&
            cap_count[b] > int'(ctrl.prd_act_cap)) begin
          fail($sformatf("bank %0d activated %0d times between scheduled RFMs", b, cap_count[b]));
        end
        if (!ctrl.periodic && periodic_since >= 0 && cap_count[b] > int'(ctrl.prd_act_cap)) begin
          cap_demand_over++;
        end
      end
      return;
    end
    if (s.cmd == CMD_RFMAB) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) cap_count[r*BANKS_PER_RANK+i] = 0;
    end

    if (cycle < QUIET) fail($sformatf("%s inside the post-reset quiet time", s.cmd.name()));

    // Rows closed by maintenance before their column
    if (s.cmd == CMD_PREA || s.cmd == CMD_PRESB) begin
      for (int i = 0; i < BANKS_PER_RANK; i++) begin
        int k;
        k = r * BANKS_PER_RANK + i;
        if (bus_model.opened[k] && (s.cmd == CMD_PREA || i % BANKS_PER_BG == int'(s.ba))) begin
          wasted[r] = 1'b1;
          if (probe_on && r == 0 && k == probe_bank && probe_acts[0] > 0 &&
              cycle > probe_target && cycle < probe_slot) begin
            fail($sformatf(
                 "row opened %0d cycles before the stop closed before its column",
                 probe_stop - probe_target
                 ));
          end
        end
      end
    end
    if (probe_on && r == 0 && s.cmd == CMD_PREA && probe_slot > cycle && probe_slot < cycle + 40) begin
      prea_checked++;
      if (cycle - probe_slot != -(cyc_of(int'(timing.t_rp)) + 1)) begin
        fail($sformatf("quiet-window PREA %0d cycles before its slot", probe_slot - cycle));
      end
    end
    // A demand refresh already started when the mode changed still completes
    if (prd_check && periodic_since >= 0 && ((s.cmd == CMD_RFMAB) || (s.cmd == CMD_REFAB)) &&
        !(cycle < periodic_since + 200 && (sched_grid[r].size() == 0 || sched_grid[r][0] > cycle + 10))) begin
      check_sched(r, s.cmd == CMD_REFAB);
    end
    case (s.cmd)
      CMD_PREA: prea_total[r]++;
      CMD_REFAB, CMD_REFSB: begin
        if (ref_end_nck[1-r] > n) fail("both ranks inside a refresh");
        // A refresh at the postponement limit goes ahead of a later episode
        if (fall_cycle >= 0 && cycle >= fall_cycle + HOLD_FROM && owed[r] > 0 && !forced_ok(r)) begin
          fail($sformatf("refresh on rank %0d before its RFMs", r));
        end
        ref_end_nck[r] = n + ((s.cmd == CMD_REFAB) ? timing.t_rfc1 : timing.t_rfcsb);
        if (fall_cycle >= 0 && first_rfm[r] < 0 && forced_ok(r)) begin
          forced_end[r] = cyc_of(int'(ref_end_nck[r] - ROW_PHASE)) + step_cycles(int'(timing.t_rp)) + 2;
        end
        // No REF inside the other rank's window, counted from its REF decision
        if (cycle < ref_bus[1-r] + cyc_of(
                int'(ref_was_ab[1-r] ? timing.t_rfc1 : timing.t_rfcsb)
            )) begin
          fail($sformatf("REF on rank %0d %0d cycles after the REF of rank %0d", r,
                         cycle - ref_bus[1-r], 1 - r));
        end
        if (r == expect_rank && s.cmd == CMD_REFAB && cycle == first_enable + expect_at) begin
          expect_seen++;
        end
        ref_bus[r]    = cycle;
        ref_was_ab[r] = (s.cmd == CMD_REFAB);
        ref_forced[r] = forced_ok(r);
        if (drain_check && wasted[r]) begin
          if (!ref_forced[r])
            fail($sformatf("unforced refresh on rank %0d closed an opened row", r));
          else forced_waste++;
        end
        wasted[r] = 1'b0;
        if (s.cmd == CMD_REFSB) begin
          if (int'(s.ba) != refsb_count[r] % BANKS_PER_BG) fail("REFsb bank sets out of order");
          refsb_count[r]++;
        end
        if ((s.cmd == CMD_REFAB) || (refsb_count[r] % BANKS_PER_BG == 0)) begin
          if (check_pending_rank && r == 0 && !catchup[0] && debt[0] < int'(ctrl.ref_postpone)) begin
            fail($sformatf("rank 0 refreshed with debt %0d while busy", debt[0]));
          end
          ref_units[r]++;
          if (debt_live) begin
            debt[r]--;
            if (debt[r] <= 0) catchup[r] = 1'b0;
          end
        end
      end
      CMD_RFMAB: begin
        wasted[r] = 1'b0;
        rfm_total[r]++;
        last_rfm_before[r] = last_rfm[r];
        last_rfm[r] = cycle;
        if (owed[r] > 0) begin
          owed[r]--;
          if (owed[r] == 0) episode_done[r] = cycle;
        end
        if (fall_cycle >= 0 && first_rfm[r] < 0) begin
          longint limit;
          first_rfm[r]   = cycle;
          first_delay[r] = int'(cycle - fall_cycle);
          if (fresh) begin
            limit = fall_cycle + alert_bound();
            // A rank inside tRFC1 at detection is served when it ends
            if (ref_was_ab[r] && ref_bus[r] <= fall_cycle + HOLD_FROM - 1 && cyc_of(
                    int'(ref_end_nck[r] - ROW_PHASE)
                ) + 1 > limit) begin
              limit = cyc_of(int'(ref_end_nck[r] - ROW_PHASE)) + 1;
            end
            // A REFsb adds a PREA and tRP after its tRFCsb
            if (!ref_was_ab[r] && ref_bus[r] <= fall_cycle + HOLD_FROM - 1 && cyc_of(
                    int'(ref_end_nck[r] - ROW_PHASE)
                ) + step_cycles(int'(timing.t_rp)) + 2 > limit) begin
              limit = cyc_of(int'(ref_end_nck[r] - ROW_PHASE)) + step_cycles(int'(timing.t_rp)) + 2;
            end
            // A refresh past the postponement limit goes first
            if (forced_end[r] > limit) limit = forced_end[r];
            if (cycle > limit) begin
              fail($sformatf(
                   "rank %0d first RFM %0d cycles after ALERT (limit %0d)",
                   r,
                   cycle - fall_cycle,
                   limit - fall_cycle
                   ));
            end
            if (bound_hold && cycle != held_until(r)) begin
              fail($sformatf("rank %0d first RFM %0d cycles after ALERT, held to %0d", r,
                             cycle - fall_cycle, held_until(r) - fall_cycle));
            end
          end
        end
        if (followon_state == 2) begin
          followon_seen[r]++;
          // A forced refresh claimed between the episodes goes first
          if (followon_seen[r] == 1 && cycle > followon_from &&
              !(ref_bus[r] >= last_rfm_before[r] && ref_forced[r] &&
                cycle <= cyc_of(
                  int'(ref_end_nck[r] - ROW_PHASE)
              ) + cyc_of(
                  int'(timing.t_rp)
              ) + 2)) begin
            fail($sformatf("rank %0d follow-on RFM late by %0d", r, cycle - followon_from));
          end
        end
        if (fall_cycle >= 0 && r == src_rank) begin
          src_got++;
          if (src_got == needed) begin
            release_at = release_at_end ? cycle + cyc_of(int'(timing.t_rfm)) : cycle + 1;
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  // A scheduled command issues at its grid cycle, or after the rank's earlier
  // scheduled command when the two collide; rank 0 wins a same-cycle tie
  task automatic check_sched(int r, bit is_ref);
    longint due;
    if (sched_grid[r].size() == 0) begin
      fail($sformatf("unscheduled %s on rank %0d", is_ref ? "REFab" : "RFMab", r));
      return;
    end
    if (sched_is_ref[r][0] != is_ref)
      fail($sformatf("rank %0d scheduled commands out of order", r));
    due = max2(sched_grid[r][0], sched_busy[r]);
    // A REFab also waits for the window of the other rank's REF
    if (is_ref) begin
      due = max2(due, ref_bus[1-r] + cyc_of(
                 int'(ref_was_ab[1-r] ? timing.t_rfc1 : timing.t_rfcsb)
             ));
    end
    void'(sched_grid[r].pop_front());
    void'(sched_is_ref[r].pop_front());
    if (cycle != due && !(cycle == due + 1 && sched_last[1-r] == due) && late_used < late_allowed &&
        cycle <= due + cyc_of(
            int'(timing.t_rfm)
        ) + 8) begin
      late_used++;
    end else if (cycle != due && !(cycle == due + 1 && sched_last[1-r] == due)) begin
      fail($sformatf(
           "rank %0d scheduled %s at %0d, grid %0d", r, is_ref ? "REFab" : "RFMab", cycle, due));
    end
    sched_busy[r] = cycle + cyc_of(int'(is_ref ? timing.t_rfc1 : timing.t_rfm));
    sched_last[r] = cycle;
    sched_seen++;
  endtask

  task automatic push_grid();
    longint e;
    longint p;
    longint h;
    longint q;
    if (enable_cycle < 0) return;
    e = enable_cycle;
    p = ctrl.prd_period;
    h = p >> 1;
    q = ctrl.prd_quiet;
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint first;
      longint off;
      first = e + ((r == 0) ? p : h) + 3;
      if (cycle >= first && (cycle - first) % p == 0 &&
          periodic_since >= 0 && periodic_since <= cycle - 4 - q) begin
        for (int i = 0; i < rfm_count_num(); i++) begin
          sched_grid[r].push_back(cycle);
          sched_is_ref[r].push_back(1'b0);
        end
      end
      off = (timing.t_refi >> 3) + ((r == 0) ? 0 : (timing.t_refi >> 1)) + 4;
      if (cycle >= e + off && (cycle - e - off) % timing.t_refi == 0 && ctrl.ref_enable &&
          cycle - 4 > ref_enable_at + 2 && periodic_since >= 0 && periodic_since <= cycle - 4) begin
        sched_grid[r].push_back(cycle);
        sched_is_ref[r].push_back(1'b1);
      end
    end
  endtask

  // Forced-refresh window of the specification, in cycles
  function automatic longint force_window();
    longint unit;
    unit = ctrl.ref_same_bank ? 4 * cyc_of(int'(timing.t_rfcsb)) : cyc_of(int'(timing.t_rfc1));
    return 2 * (rfm_count_num() * cyc_of(int'(timing.t_rfm)) + unit + ctrl.stop_bound + 64);
  endfunction

  // A refresh may go ahead of owed RFMs past the postponement limit, or at
  // the limit when the window is longer than tREFI and the boundary after
  // next is within the window
  function automatic bit forced_ok(int r);
    if (!debt_live) return 1'b0;
    if (debt[r] > int'(ctrl.ref_postpone)) return 1'b1;
    return (debt[r] == int'(ctrl.ref_postpone)) && (ctrl.ref_postpone != 0) &&
        (force_window() > longint'(timing.t_refi)) &&
        (next_tick - cycle + timing.t_refi <= force_window() + 2);
  endfunction

  // A refresh job started on rank r, decided in the cycle before. When the
  // other rank wanted one as well, a forced claim goes first, then an urgent
  // rank, otherwise the ranks alternate. Without traffic or ALERTs every rank
  // that wants a refresh may start one once the other rank's window is over.
  task automatic check_order(int r);
    int o;
    bit urgent_r;
    bit urgent_o;
    o        = 1 - r;
    urgent_r = catchup[r] || debt[r] >= ((ctrl.ref_postpone == 0) ? 1 : int'(ctrl.ref_postpone));
    urgent_o = catchup[o] || debt[o] >= ((ctrl.ref_postpone == 0) ? 1 : int'(ctrl.ref_postpone));
    if (debt_live && cycle > tick_at + 2 && !forced_ok(r) &&
        (urgent_o || debt[o] > -int'(ctrl.ref_pullin))) begin
      order_checks++;
      if (urgent_o && !urgent_r) begin
        fail($sformatf("rank %0d (debt %0d) started a refresh ahead of urgent rank %0d (debt %0d)",
                       r, debt[r], o, debt[o]));
      end else if (urgent_o == urgent_r && last_start == r) begin
        fail($sformatf("rank %0d (debt %0d) started a second refresh while rank %0d (debt %0d) waited",
                       r, debt[r], o, debt[o]));
      end
    end
    last_start = r;
  endtask

  // Episode end in the model: last tRFM over on both ranks plus the settle time
  function automatic longint rfm_idle_cycle();
    longint e;
    e = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      e = max2(e, last_rfm[r] + cyc_of(int'(timing.t_rfm)));
    end
    return e;
  endfunction

  task automatic drop_alert(int rank, bit is_fresh);
    alert_n <= 1'b0;
    fall_cycle = cycle + 1;
    fresh      = is_fresh;
    ep_live    = 1'b1;
    src_rank   = rank;
    src_got    = 0;
    release_at = -1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      owed[r]       = is_fresh ? int'(rfm_count_num()) : 0;
      first_rfm[r]  = -1;
      forced_end[r] = -1;
    end
    if (is_fresh) episodes_checked++;
    else prd_falls++;
  endtask

  function automatic int rfm_count_num();
    case (ctrl.rfm_count)
      RFM_CNT_2: return 2;
      RFM_CNT_4: return 4;
      default:   return 1;
    endcase
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle   <= 0;
      issued0 <= '0;
      issued1 <= '0;
      alert_n <= (alert_mode != 5);
      compute_ready(0);
      void'($urandom(seed));
    end else begin
      slot_t row2;
      slot_t col2;
      slot_t slot1_next;

      if (prd_check) push_grid();
      if (prd_late) late_seen++;
      if ($test$plusargs("TRACE") && (prd_late || prd_slot != 0 || u_refresh.ref_slot_r != 0))
        $display(
            "TRACE %0d late=%0b prd_slot=%b ref_slot=%b quiet=%b/%b",
            cycle,
            prd_late,
            prd_slot,
            u_refresh.ref_slot_r,
            prd_quiet,
            u_refresh.ref_quiet_r
        );

      // Bus of this cycle
      if ($test$plusargs("TRACE") && issued1.slot.valid && !issued1.from_queue)
        $display(
            "TRACE %0d %s r%0d ba%0d ep=%0b stop=%0b alert_n=%0b busy=%b",
            cycle,
            issued1.slot.cmd.name(),
            issued1.slot.rank,
            issued1.slot.ba,
            episode_active,
            act_stop,
            alert_n,
            rfm_busy
        );
      if ($test$plusargs("TRACE") && (rfm_req != 0 || evt_episode))
        $display(
            "TRACE %0d rfm_req=%b start=%0b ep=%0b", cycle, rfm_req, evt_episode, episode_active
        );
      if (issued1.slot.valid) check_bus(issued1.slot, issued1.from_queue);
      if (issued0.slot.valid) check_bus(issued0.slot, 1'b1);
      if (issued1.slot.valid) begin
        bus_model.apply(issued1.slot.cmd, int'(issued1.slot.rank), int'(issued1.slot.bg),
                        int'(issued1.slot.ba), 8 * cycle + issued1.slot.phase);
      end
      if (issued0.slot.valid) begin
        bus_model.apply(issued0.slot.cmd, int'(issued0.slot.rank), int'(issued0.slot.bg),
                        int'(issued0.slot.ba), 8 * cycle + issued0.slot.phase);
      end

      // Maintenance command for the next bus cycle
      if (maint_cmd.valid) begin
        maint_seen.push_back(maint_cmd);
        maint_seen_cycle.push_back(cycle + 1);
        if (plan_row1.valid) fail("scheduler row command collides with maintenance");
        if (maint_cmd.trace.valid) fail("maintenance command carries a trace");
        if (maint_cmd.phase != ROW_PHASE) fail("maintenance command off ROW_PHASE");
      end

      // Stage 1 for bus cycle u reads readiness that covers the bus up to u - 4
      while (maint_seen.size() > 0 && maint_seen_cycle[0] + BLOCK_COVER + 1 <= cycle + 2) begin
        slot_t m;
        m = maint_seen.pop_front();
        proj_model.apply(m.cmd, int'(m.rank), int'(m.bg), int'(m.ba),
                         8 * maint_seen_cycle.pop_front() + m.phase);
      end

      // Stub picks for cycle + 2; a reserve now removes its row pick
      row2 = maint_reserve ? slot_t'('0) : stub_row(cycle + 2);
      if (row2.valid)
        proj_model.apply(row2.cmd, int'(row2.rank), int'(row2.bg), int'(row2.ba),
                         8 * (cycle + 2) + row2.phase);
      col2 = stub_col(cycle + 2, row2);
      if (col2.valid)
        proj_model.apply(col2.cmd, int'(col2.rank), int'(col2.bg), int'(col2.ba),
                         8 * (cycle + 2) + col2.phase);

      slot1_next = maint_cmd.valid ? maint_cmd : plan_row1;
      issued1 <= '{
          slot: slot1_next,
          from_queue: !maint_cmd.valid && plan_row1.valid,
          is_write: 1'b0,
          entry: '0
      };
      issued0 <= '{
          slot: plan_col1,
          from_queue: plan_col1.valid,
          is_write: plan_col1.valid && (plan_col1.cmd == CMD_WR),
          entry: '0
      };
      plan_row1 = row2;
      plan_col1 = col2;

      compute_ready(cycle + 1);
      // A job starts with the rank's activation block alone. The block that
      // a REFsb raises for tRREFD comes with its bank-set block.
      if (order_check && !ctrl.periodic) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (act_block[r] && !act_block_prev[r] &&
              bank_block[r*BANKS_PER_RANK+:BANKS_PER_RANK] == '0) begin
            check_order(r);
          end
        end
      end
      act_block_prev  = act_block;
      col_block_prev  = col_block;
      bank_block_prev = bank_block;
      act_stop_prev   = act_stop;

      // Interval grid and refresh debt
      if (!ctrl.enable && enable_cycle >= 0) begin
        enable_cycle = -1;
        next_tick    = -1;
      end
      if (ctrl.enable && enable_cycle < 0) begin
        enable_cycle = cycle;
        next_tick    = cycle + timing.t_refi;
        if (first_enable < 0) first_enable = cycle;
      end
      if (interval_start != (enable_cycle >= 0 && cycle == next_tick)) begin
        fail($sformatf("interval_start %0b, expected tick at %0d", interval_start, next_tick));
      end
      if (evt_alert_periodic) prd_alerts++;
      if (ctrl.periodic && periodic_since < 0) periodic_since = cycle;
      if (ctrl.periodic && !periodic_prev) periodic_from = cycle;
      periodic_prev = ctrl.periodic;
      if (enable_cycle >= 0 && cycle == next_tick) begin
        next_tick += timing.t_refi;
        ticks++;
        tick_at = cycle;
        if (ticks == periodic_at_tick) switch_req = 1'b1;
        if (cap_flips > 0 && ticks >= 2 && ticks < 2 + cap_flips) switch_req = 1'b1;
        if (debt_live) begin
          for (int r = 0; r < NUM_RANKS; r++) debt[r]++;
        end
      end
      if (debt_live) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (debt[r] > int'(ctrl.ref_postpone) + 1) begin
            fail($sformatf("rank %0d postponed past the limit (debt %0d)", r, debt[r]));
          end
          if (debt[r] < -int'(ctrl.ref_pullin)) begin
            fail($sformatf("rank %0d pulled in past the limit (debt %0d)", r, debt[r]));
          end
          if (debt[r] < min_debt[r]) min_debt[r] = debt[r];
        end
      end

      // ALERT_n release by the source rank
      if (release_at >= 0 && cycle + 1 >= release_at) begin
        alert_n <= 1'b1;
        release_at = -1;
      end
      if (act_stop) stop_seen = 1'b1;

      // A refresh holds activations alone for at most HOLD_CYCLES
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (act_block[r] && !col_block[r] && !ctrl.periodic && !act_stop) hold_run[r]++;
        else hold_run[r] = 0;
        if (hold_run[r] > hold_longest) hold_longest = hold_run[r];
        if (drain_check && hold_run[r] > hz_refresh_pkg::HOLD_CYCLES + 1) begin
          fail($sformatf("rank %0d activations held by a refresh for %0d cycles", r, hold_run[r]));
        end
      end

      // The model's episode is over once the RFMs, tRFM and settle have passed
      if (ep_live && alert_n && release_at < 0 &&
          owed[0] == 0 && owed[1] == 0 &&
          cycle > rfm_idle_cycle() + ctrl.abo_settle + 12) begin
        ep_live    = 1'b0;
        fall_cycle = -1;
      end
      if (fresh && fall_cycle >= 0 && cycle == fall_cycle + alert_bound() + 1 &&
          first_rfm[0] < 0 && first_rfm[1] < 0) begin
        fail("no RFM on the subchannel within the bound");
      end

      // Quiet-window probes: one ACT per rank 0 window, swept from three cycles
      // before the activation stop to three after it
      if (probe_on && enable_cycle >= 0 && cycle > probe_slot) begin
        longint p;
        longint slot;
        p    = ctrl.prd_period;
        slot = enable_cycle + p + 3;
        while (slot - ctrl.prd_quiet - 10 <= cycle) slot += p;
        probe_slot   = slot;
        probe_stop   = slot - ctrl.prd_quiet;
        probe_target = probe_stop + (probe_round % 7) - 3;
        probe_round++;
        probe_dom[0] = $urandom_range(0, NUM_DOMAINS - 1);
        probe_dom[1] = (probe_dom[0] + $urandom_range(1, NUM_DOMAINS - 1)) % NUM_DOMAINS;
      end

      // Mode changes with an episode in force
      tb_rfm_req <= '0;
      if ((switch_mode == 1 || switch_mode == 3) && ticks == periodic_at_tick - 1 &&
          next_tick - cycle == switch_lead && !ep_live) begin
        drop_alert(0, 1'b1);
        if (alert_low > 0) release_at = fall_cycle + alert_low;
      end

      // The episode in force at the switch ends S + N + 1 cycles after its
      // last RFMab, whatever the grid issues, and activations resume
      if (switch_mode == 3 && fall_cycle >= 0 && owed[0] == 0 && owed[1] == 0 &&
          end_expected < 0) begin
        end_expected = max2(episode_done[0], episode_done[1]) + cyc_of(int'(timing.t_rfm)) +
            ctrl.abo_settle + 1;
      end
      if (end_expected >= 0 && (cycle == end_expected || cycle == end_expected + 1)) begin
        end_checks++;
        if (act_stop != (cycle == end_expected) || episode_active != (cycle == end_expected)) begin
          fail($sformatf("act_stop %0b and episode_active %0b in cycle %0d, end check in %0d",
                         act_stop, episode_active, cycle, end_expected));
        end
      end
      if (switch_mode == 2 && inject_at >= 0 && (cycle == inject_at || cycle == inject_at + 1)) begin
        tb_rfm_req <= '1;
        if (cycle == inject_at) begin
          fall_cycle = cycle + 1 - 3;
          fresh      = 1'b1;
          ep_live    = 1'b1;
          release_at = -1;
          episodes_checked++;
          for (int r = 0; r < NUM_RANKS; r++) begin
            owed[r]       = int'(rfm_count_num());
            first_rfm[r]  = -1;
            forced_end[r] = -1;
          end
        end
      end

      // Scenarios
      case (alert_mode)
        1: begin
          if (!ep_live && cycle > QUIET + 200 && cycle < run_cycles - 400 && $urandom_range(
                  0, 299
              ) == 0) begin
            drop_alert($urandom_range(0, 1), !ctrl.periodic);
          end
        end
        2, 3: begin
          if (!ep_live && alert_delay < 0 && cycle > QUIET + 100 && cycle < run_cycles - 2000 &&
              issued1.slot.valid && !issued1.from_queue && issued1.slot.rank == 0 &&
              issued1.slot.cmd == (alert_sb_ref ? CMD_REFSB : CMD_REFAB) &&
              issued1.slot.ba == '0) begin
            alert_delay = (alert_mode == 3) ? 0 : $urandom_range(0, 40);
          end
          if (alert_delay == 0) begin
            drop_alert($urandom_range(0, 1), 1'b1);
            alert_delay = -1;
          end else if (alert_delay > 0) begin
            alert_delay--;
          end
        end
        4: begin
          // Second ALERT in the cycle of rank 0's last RFM of a burst
          if (!ep_live && cycle > QUIET + 300 && cycle < run_cycles - 1500 && $urandom_range(
                  0, 799
              ) == 0) begin
            drop_alert($urandom_range(0, 1), 1'b1);
            followon_state = 0;
          end else if (ep_live && fresh && owed[0] == 0 && first_rfm[0] >= 0 &&
                       last_rfm[0] == cycle) begin
            alert_n <= 1'b0;
            release_at     = -1;
            src_rank       = 0;
            src_got        = 0;
            fresh          = 1'b0;
            stop_seen      = 1'b0;
            followon_state = 1;
            followon_checked++;
            for (int r = 0; r < NUM_RANKS; r++) followon_seen[r] = 0;
          end
          if (followon_state == 1 && owed[0] == 0 && owed[1] == 0) begin
            followon_from  = rfm_idle_cycle() + ctrl.abo_settle + 12;
            followon_state = 2;
          end
        end
        7: begin
          // ALERT_n held low: follow-on episodes back to back
          if (!ep_live && cycle == QUIET + 300) drop_alert(0, 1'b1);
        end
        6: begin
          // ALERT just before a refresh falls due
          if (!ep_live && alert_delay < 0 && next_tick > cycle + 40 && next_tick < cycle + 80 &&
              cycle < run_cycles - 2000) begin
            alert_delay = int'(next_tick - cycle) - $urandom_range(0, 36);
          end
          if (alert_delay == 0) begin
            drop_alert($urandom_range(0, 1), 1'b1);
            alert_delay = -1;
          end else if (alert_delay > 0) begin
            alert_delay--;
          end
        end
        default: begin
        end
      endcase

      if (followon_state != 0 && ep_live && stop_seen && !act_stop &&
          (followon_seen[0] == 0 || followon_seen[1] == 0)) begin
        fail("activations released before the follow-on RFMs");
      end

      cycle <= cycle + 1;
    end
  end

  // ===========================================================================
  // Test setup
  // ===========================================================================
  task automatic configure();
    ctrl              = '0;
    ctrl.ref_postpone = 3'd4;
    ctrl.ref_pullin   = 3'd4;
    ctrl.stop_bound   = 6'd16;
    ctrl.rfm_count    = RFM_CNT_1;
    ctrl.abo_settle   = 8'd8;
    ctrl.prd_period   = 16'd682;
    ctrl.prd_quiet    = 8'd32;
    ctrl.prd_act_cap  = 8'd5;
    timing            = TIMING_RESET;
    for (int d = 0; d < NUM_DOMAINS; d++) dom_cfg[d] = DOM_CFG_RESET;
    run_cycles         = 30000;
    traffic_on[0]      = 1'b1;
    traffic_on[1]      = 1'b1;
    wr_percent         = 50;
    pre_percent        = 25;
    alert_mode         = 0;
    prd_check          = 1'b0;
    periodic_at_tick   = 0;
    alert_sb_ref       = 1'b0;
    alert_delay        = -1;
    needed             = 1;
    release_at_end     = 1'b0;
    check_pending_rank = 1'b0;
    check_idle_rank    = 1'b0;
    ref_enable_at      = QUIET + 50;
    col_first          = 1'b0;
    stall_bank         = -1;
    drain_check        = 1'b0;
    probe_on           = 1'b0;
    probe_pair         = 1'b0;
    cap_flips          = 0;
    switch_mode        = 0;
    late_allowed       = 0;
    switch_lead        = 20;
    alert_low          = 0;
    order_check        = 1'b0;
    enable_at          = 40;
    disable_at         = -1;
    reenable_at        = -1;
    expect_rank        = -1;
    expect_at          = 0;
    bound_hold         = 1'b0;

    case (test_name)
      "t_reset_quiet": begin
        run_cycles    = 2000;
        ref_enable_at = 1 << 30;
      end
      "t_r1_refab": begin
        alert_mode = 1;
        wr_percent = 80;
      end
      "t_r1_refsb": begin
        ctrl.ref_same_bank = 1'b1;
        alert_mode         = 1;
        wr_percent         = 80;
      end
      "t_ref_cadence": begin
        traffic_on[1]      = 1'b0;
        check_pending_rank = 1'b1;
        check_idle_rank    = 1'b1;
        run_cycles         = 40000;
      end
      "t_ref_cadence_sb": begin
        ctrl.ref_same_bank = 1'b1;
        ctrl.ref_postpone  = 3'd2;
        ctrl.ref_pullin    = 3'd3;
        traffic_on[1]      = 1'b0;
        check_pending_rank = 1'b1;
        check_idle_rank    = 1'b1;
        run_cycles         = 40000;
      end
      "t_refsb_rrefd": begin
        ctrl.ref_same_bank = 1'b1;
        ctrl.ref_postpone  = 3'd0;
        ctrl.ref_pullin    = 3'd0;
        timing.t_refi      = 16'd400;
        pre_percent        = 100;
        wr_percent         = 0;
      end
      "t_ref_idle": begin
        traffic_on[0]   = 1'b0;
        traffic_on[1]   = 1'b0;
        check_idle_rank = 1'b1;
      end
      "t_alert_refab": begin
        alert_mode        = 2;
        ctrl.ref_postpone = 3'd0;
        ctrl.ref_pullin   = 3'd0;
        timing.t_refi     = 16'd400;
      end
      "t_alert_refsb": begin
        alert_mode         = 2;
        alert_sb_ref       = 1'b1;
        ctrl.ref_same_bank = 1'b1;
        ctrl.ref_postpone  = 3'd1;
        ctrl.ref_pullin    = 3'd0;
        timing.t_refi      = 16'd600;
      end
      "t_alert_after_refab": begin
        alert_mode        = 3;
        ctrl.ref_postpone = 3'd1;
        timing.t_refi     = 16'd400;
      end
      "t_alert_after_refsb": begin
        alert_mode         = 3;
        alert_sb_ref       = 1'b1;
        ctrl.ref_same_bank = 1'b1;
        timing.t_refi      = 16'd700;
      end
      "t_alert_burst": begin
        alert_mode     = 4;
        ctrl.rfm_count = RFM_CNT_2;
        needed         = 2;
      end
      "t_alert_burst_end": begin
        alert_mode     = 4;
        ctrl.rfm_count = RFM_CNT_4;
        needed         = 1;
        release_at_end = 1'b1;
      end
      "t_alert_ref_due": begin
        alert_mode        = 6;
        ctrl.ref_postpone = 3'd0;
        ctrl.ref_pullin   = 3'd0;
        ctrl.stop_bound   = 6'd30;
        timing.t_refi     = 16'd450;
      end
      "t_alert_ref_due_sb": begin
        alert_mode         = 6;
        ctrl.ref_same_bank = 1'b1;
        ctrl.ref_postpone  = 3'd1;
        ctrl.ref_pullin    = 3'd0;
        ctrl.stop_bound    = 6'd30;
        timing.t_refi      = 16'd700;
      end
      "t_periodic": begin
        ctrl.periodic = 1'b1;
        prd_check     = 1'b1;
        wr_percent    = 90;
      end
      "t_periodic_burst": begin
        ctrl.periodic   = 1'b1;
        ctrl.rfm_count  = RFM_CNT_2;
        ctrl.prd_period = 16'd1000;
        prd_check       = 1'b1;
        wr_percent      = 90;
      end
      "t_periodic_alert": begin
        ctrl.periodic = 1'b1;
        prd_check     = 1'b1;
        alert_mode    = 1;
        needed        = 1;
      end
      "t_periodic_quiet": begin
        ctrl.periodic  = 1'b1;
        ctrl.prd_quiet = 8'd31;
        prd_check      = 1'b1;
        wr_percent     = 100;
      end
      "t_periodic_switch": begin
        prd_check        = 1'b1;
        periodic_at_tick = 4;
        run_cycles       = 40000;
      end
      "t_alert_held": begin
        alert_mode        = 7;
        ctrl.rfm_count    = RFM_CNT_4;
        ctrl.ref_postpone = 3'd1;
        ctrl.ref_pullin   = 3'd0;
        needed            = 1 << 20;
      end
      "t_alert_held_sb": begin
        alert_mode         = 7;
        ctrl.rfm_count     = RFM_CNT_4;
        ctrl.ref_same_bank = 1'b1;
        ctrl.ref_postpone  = 3'd1;
        ctrl.ref_pullin    = 3'd0;
        needed             = 1 << 20;
      end
      "t_alert_reset": begin
        alert_mode = 5;
        run_cycles = 3000;
      end
      "t_alert_bound": begin
        alert_mode      = 1;
        wr_percent      = 100;
        ctrl.stop_bound = 6'(hz_refresh_pkg::STOP_BOUND_MAX);
        ctrl.rfm_count  = RFM_CNT_2;
        release_at_end  = 1'b1;
        run_cycles      = 60000;
      end
      "t_alert_bound_timing": begin
        alert_mode         = 1;
        bound_hold         = 1'b1;
        wr_percent         = 80;
        ref_enable_at      = 1 << 30;
        ctrl.stop_bound    = 6'd31;
        ctrl.rfm_count     = RFM_CNT_4;
        ctrl.abo_settle    = 8'd25;
        timing.t_rp        = 11'd92;
        timing.t_wr        = 11'd78;
        timing.t_ras       = 11'd113;
        timing.t_rrd_s     = 11'd6;
        timing.t_ccd_l_wr  = 11'd69;
        timing.t_wtr_l     = 11'd24;
        timing.t_rtrs      = 11'd3;
        timing.t_wrwr_dr   = 11'd16;
        timing.t_rfm       = 11'd560;
        timing.t_refi      = 16'd1263;
        timing.t_wrdata    = 4'd7;
        timing.t_rddata_en = 4'd12;
      end
      "t_alert_bound_sb": begin
        alert_mode         = 1;
        wr_percent         = 100;
        ctrl.ref_same_bank = 1'b1;
        ctrl.stop_bound    = 6'(hz_refresh_pkg::STOP_BOUND_MAX);
        timing.t_refi      = 16'd900;
        run_cycles         = 60000;
      end
      "t_sb_rfm4": begin
        alert_mode         = 1;
        ctrl.rfm_count     = RFM_CNT_4;
        ctrl.ref_same_bank = 1'b1;
        ctrl.ref_postpone  = 3'd2;
        ctrl.ref_pullin    = 3'd0;
        col_first          = 1'b1;
        run_cycles         = 60000;
      end
      "t_open_drain": begin
        col_first   = 1'b1;
        drain_check = 1'b1;
        pre_percent = 60;
      end
      "t_open_drain_sb": begin
        ctrl.ref_same_bank = 1'b1;
        col_first          = 1'b1;
        drain_check        = 1'b1;
        pre_percent        = 60;
      end
      "t_open_drain_forced": begin
        col_first         = 1'b1;
        drain_check       = 1'b1;
        stall_bank        = 5;
        ctrl.ref_postpone = 3'd1;
        ctrl.ref_pullin   = 3'd1;
        run_cycles        = 40000;
      end
      "t_open_drain_alert": begin
        col_first         = 1'b1;
        drain_check       = 1'b1;
        stall_bank        = 37;
        alert_mode        = 1;
        ctrl.ref_postpone = 3'd2;
        run_cycles        = 40000;
      end
      "t_quiet_stages": begin
        ctrl.periodic  = 1'b1;
        ctrl.prd_quiet = 8'd31;
        prd_check      = 1'b1;
        probe_on       = 1'b1;
        col_first      = 1'b1;
        wr_percent     = 100;
        pre_percent    = 50;
        run_cycles     = 40000;
      end
      "t_quiet_domains": begin
        ctrl.periodic  = 1'b1;
        ref_enable_at  = 1 << 30;
        prd_check      = 1'b1;
        probe_on       = 1'b1;
        probe_pair     = 1'b1;
        col_first      = 1'b1;
        pre_percent    = 50;
        run_cycles     = 40000;
      end
      "t_ref_switch": begin
        traffic_on[1] = 1'b0;
        cap_flips     = 6;
        run_cycles    = 12000;
      end
      "t_cap_switch": begin
        cap_flips     = 6;
        ref_enable_at = 1 << 30;
        pre_percent   = 60;
        run_cycles    = 12000;
      end
      "t_switch_late": begin
        prd_check        = 1'b1;
        periodic_at_tick = 4;
        switch_mode      = 1;
        late_allowed     = 1;
        ctrl.prd_period  = 16'd1380;
        run_cycles       = 20000;
      end
      "t_switch_end": begin
        periodic_at_tick = 4;
        switch_mode      = 3;
        switch_lead      = 60;
        alert_low        = 29;
        needed           = 1 << 20;
        ctrl.prd_act_cap = 8'd0;
        ctrl.rfm_count   = (seed % 2) ? RFM_CNT_4 : RFM_CNT_1;
        ctrl.abo_settle  = (seed % 2) ? 8'd8 : 8'd255;
        run_cycles       = 12000;
      end
      "t_ref_order": begin
        traffic_on[0] = 1'b0;
        traffic_on[1] = 1'b0;
        order_check   = 1'b1;
        ref_enable_at = 40;
        timing.t_refi = 16'($urandom_range(320, 450));
      end
      "t_ref_catchup": begin
        traffic_on[0]     = 1'b0;
        traffic_on[1]     = 1'b0;
        order_check       = 1'b1;
        ref_enable_at     = 40;
        ctrl.ref_postpone = (seed % 2) ? 3'd3 : 3'd2;
        ctrl.ref_pullin   = (seed % 2) ? 3'd4 : 3'd2;
        timing.t_refi     = 16'd5000;
        run_cycles        = 40000;
      end
      "t_ref_zero_rfc": begin
        traffic_on[0] = 1'b0;
        traffic_on[1] = 1'b0;
        order_check   = 1'b1;
        ref_enable_at = 40;
        timing.t_rfc1 = 11'd0;
        timing.t_refi = (seed % 2) ? 16'd1000 : 16'd700;
      end
      "t_ref_zero_rfc_sb": begin
        traffic_on[0]      = 1'b0;
        traffic_on[1]      = 1'b0;
        order_check        = 1'b1;
        ref_enable_at      = 40;
        ctrl.ref_same_bank = 1'b1;
        timing.t_rfcsb     = 11'd0;
        timing.t_refi      = (seed % 2) ? 16'd1000 : 16'd700;
      end
      "t_ref_wait", "t_ref_wait_reverse", "t_ref_wait_rfm2", "t_ref_wait_enable": begin
        ctrl.periodic    = 1'b1;
        ctrl.rfm_count   = RFM_CNT_4;
        ctrl.prd_period  = 16'd828;
        ctrl.prd_act_cap = 8'd0;
        ctrl.prd_rot_len = PRD_ROT_W'(1);
        timing.t_refi    = 16'd682;
        traffic_on[0]    = 1'b0;
        traffic_on[1]    = 1'b0;
        prd_check        = 1'b1;
        enable_at        = 300;
        ref_enable_at    = 300;
        expect_rank      = 1;
        expect_at        = 8378;
        run_cycles       = 20600;
        if (test_name == "t_ref_wait_reverse") begin
          ctrl.prd_period = 16'd1927;
          timing.t_refi   = 16'd1746;
          timing.t_rfm    = 11'd1696;
          timing.t_rfc1   = 11'd669;
          expect_at       = 2862;
        end else if (test_name == "t_ref_wait_rfm2") begin
          ctrl.rfm_count  = RFM_CNT_2;
          ctrl.prd_period = 16'd1239;
          expect_rank     = 0;
          expect_at       = 9645;
        end else if (test_name == "t_ref_wait_enable") begin
          // ENABLE cleared while rank 1 owes two RFMs and a REFab, and set again
          // so that the new grid's first REFab of rank 0 meets the owed one
          disable_at  = enable_at + 8000;
          reenable_at = enable_at + ((seed % 2) ? 8300 : 8200);
          expect_rank = (seed % 2) ? 0 : 1;
          expect_at   = (seed % 2) ? 8465 : 8393;
        end
      end
      "t_switch_demand": begin
        ctrl.periodic    = 1'b1;
        periodic_at_tick = 4;
        switch_mode      = 2;
        ctrl.prd_period  = 16'd781;
        run_cycles       = 12000;
      end
      default: begin
        $display("FAIL %s unknown test", test_name);
        $finish;
      end
    endcase
    if ($value$plusargs("STOP=%d", stop_override)) ctrl.stop_bound = 6'(stop_override);
    if ($value$plusargs("QUIET=%d", stop_override)) ctrl.prd_quiet = 8'(stop_override);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "t_r1_refab";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();

    bus_model        = new(timing);
    proj_model       = new(timing);
    errors           = 0;
    enable_cycle     = -1;
    first_enable     = -1;
    expect_seen      = 0;
    next_tick        = -1;
    ticks            = 0;
    debt_live        = 1'b0;
    fall_cycle       = -1;
    fresh            = 1'b0;
    ep_live          = 1'b0;
    release_at       = -1;
    src_rank         = 0;
    src_got          = 0;
    episodes_checked = 0;
    followon_checked = 0;
    followon_state   = 0;
    periodic_since   = -1;
    switch_req       = 1'b0;
    sched_seen       = 0;
    late_seen        = 0;
    prd_alerts       = 0;
    prd_falls        = 0;
    hold_cols        = 0;
    hold_longest     = 0;
    hold_run         = '{0, 0};
    forced_waste     = 0;
    probe_target     = -1;
    probe_stop       = -1;
    probe_slot       = -1;
    probe_next       = 0;
    probe_bank       = -1;
    probe_planned    = 0;
    probe_round      = 0;
    probe_acts       = '{0, 0};
    probe_bank2      = -1;
    probe_dom        = '{0, 1};
    probe_acts2      = '{0, 0};
    probe_split      = 0;
    probe_early      = 0;
    last_probe_at    = -1;
    periodic_from    = -1;
    periodic_prev    = 1'b0;
    cap_carried      = 0;
    cap_demand_over  = 0;
    flips_done       = 0;
    debt_low         = '{99, 99};
    prea_checked     = 0;
    late_used        = 0;
    inject_at        = -1;
    end_expected     = -1;
    end_checks       = 0;
    acts_after_end   = 0;
    tick_at          = -100;
    last_start       = -1;
    order_checks     = 0;
    tb_rfm_req       = '0;
    for (int b = 0; b < NUM_BANKS; b++) cap_count[b] = 0;
    followon_from = 0;
    stop_seen     = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      debt[r]            = 0;
      sched_busy[r]      = 0;
      sched_last[r]      = -10;
      catchup[r]         = 1'b0;
      min_debt[r]        = 0;
      ref_units[r]       = 0;
      refsb_count[r]     = 0;
      rfm_total[r]       = 0;
      prea_total[r]      = 0;
      ref_end_nck[r]     = 0;
      ref_bus[r]         = -100;
      ref_was_ab[r]      = 1'b0;
      last_rfm[r]        = -1000;
      last_rfm_before[r] = -1000;
      ref_forced[r]      = 1'b0;
      wasted[r]          = 1'b0;
      first_delay[r]     = -1;
      owed[r]            = 0;
      first_rfm[r]       = -1;
      forced_end[r]      = -1;
      followon_seen[r]   = 0;
      episode_done[r]    = -1;
    end
    plan_row1       = '0;
    plan_col1       = '0;
    act_block_prev  = '1;
    col_block_prev  = '1;
    bank_block_prev = '0;
    act_stop_prev   = 1'b0;
    rank_pending    = '0;

    // Reset, with ALERT_n already low for the reset scenario
    rst_n           = 1'b0;
    if (alert_mode == 5) begin
      src_rank = 1;
      ep_live  = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) owed[r] = rfm_count_num();
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (alert_mode == 5) fall_cycle = 0;

    // Reset blocks hold until the post-reset PREA has been covered
    @(posedge clk);
    if (!(&act_block) || !(&col_block)) fail("blocks not held after reset");

    wait (cycle == enable_at);
    @(negedge clk);
    ctrl.enable = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) rank_pending[r] = traffic_on[r];

    // ENABLE cleared and set again, and mode changes at boundaries with the
    // cap count carried across them
    fork
      if (disable_at >= 0) begin
        wait (cycle == disable_at);
        @(negedge clk);
        ctrl.enable = 1'b0;
        wait (cycle == reenable_at);
        @(negedge clk);
        ctrl.enable = 1'b1;
      end
      for (int i = 0; i < cap_flips; i++) begin
        wait (switch_req || cycle >= run_cycles);
        if (cycle >= run_cycles) break;
        @(negedge clk);
        switch_req    = 1'b0;
        ctrl.periodic = !ctrl.periodic;
        flips_done++;
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (!ctrl.periodic && debt[r] < debt_low[r]) debt_low[r] = debt[r];
        end
        if (ctrl.periodic) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (cap_count[b] >= int'(ctrl.prd_act_cap)) begin
              cap_carried++;
              break;
            end
          end
        end
      end
    join_none

    wait (cycle == ref_enable_at || cycle == run_cycles);
    @(negedge clk);
    if (cycle < run_cycles) begin
      ctrl.ref_enable = 1'b1;
      debt_live       = 1'b1;
      for (int r = 0; r < NUM_RANKS; r++) begin
        debt[r]    = int'(ctrl.ref_postpone);
        catchup[r] = (ctrl.ref_postpone != 0);
      end
    end

    if (periodic_at_tick > 0) begin
      wait (switch_req || cycle == run_cycles);
      @(negedge clk);
      if (switch_mode == 2) begin
        ctrl.periodic = 1'b0;
        inject_at     = cycle + 2;
        debt_live     = 1'b1;
        for (int r = 0; r < NUM_RANKS; r++) begin
          debt[r]    = int'(ctrl.ref_postpone);
          catchup[r] = (ctrl.ref_postpone != 0);
        end
      end else begin
        ctrl.periodic = 1'b1;
        debt_live     = 1'b0;
      end
    end

    wait (cycle == run_cycles);
    @(negedge clk);

    // Closing checks
    if (prea_total[0] < 1 || prea_total[1] < 1) fail("no post-reset PREA");
    if (test_name == "t_reset_quiet") begin
      if (prea_total[0] != 1 || prea_total[1] != 1 || ref_units[0] != 0 || rfm_total[0] != 0) begin
        fail("unexpected maintenance commands before refresh was enabled");
      end
      if (act_block != 0 || col_block != 0) fail("blocks still held after the post-reset PREA");
    end
    if (expect_rank >= 0 && expect_seen != 1) begin
      fail($sformatf("no REFab of rank %0d at enable + %0d", expect_rank, expect_at));
    end
    // The idle rank is pulled in when demand mode takes effect again
    if (test_name == "t_ref_switch" && (debt_low[1] > 0 || flips_done != cap_flips)) begin
      fail($sformatf("%0d mode changes, lowest debt %0d / %0d at a switch to demand mode",
                     flips_done, debt_low[0], debt_low[1]));
    end
    if (debt_live) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (ref_units[r] < ticks - 1)
          fail($sformatf("rank %0d refreshed %0d times in %0d intervals", r, ref_units[r], ticks));
      end
    end
    if (check_idle_rank) begin
      int r;
      r = traffic_on[0] ? 1 : 0;
      if (min_debt[r] != -int'(ctrl.ref_pullin)) begin
        fail($sformatf(
             "idle rank %0d pulled in to %0d, expected %0d", r, min_debt[r], -int'(ctrl.ref_pullin)
             ));
      end
    end
    if (alert_mode == 5 && (first_rfm[0] < 0 || first_rfm[1] < 0 ||
                            first_rfm[0] > QUIET + 40 + ctrl.stop_bound ||
                            first_rfm[1] > QUIET + 40 + ctrl.stop_bound)) begin
      fail($sformatf("ALERT at reset served at %0d / %0d", first_rfm[0], first_rfm[1]));
    end
    if ((alert_mode inside {1, 2, 3, 6}) && episodes_checked + prd_falls < 3) begin
      fail($sformatf("only %0d episodes", episodes_checked));
    end
    if (alert_mode == 4 && followon_checked < 2) fail("no follow-on episode");
    if (test_name inside {"t_open_drain", "t_open_drain_sb"} && hold_cols == 0) begin
      fail("no column served an opened row while a refresh held activations");
    end
    if (test_name == "t_open_drain_forced" && forced_waste == 0) begin
      fail("the stalled row never met a forced refresh");
    end
    if (probe_on && (probe_acts[0] < 10 || prea_checked < 10)) begin
      fail($sformatf(
           "%0d probe ACTs before the stop, %0d PREAs checked", probe_acts[0], prea_checked));
    end
    if (probe_early != 0) fail($sformatf("rank 0 blocked before the stop in %0d probes", probe_early));
    if (probe_pair && (probe_acts2[0] < 10 || probe_split < 3)) begin
      fail($sformatf("%0d second probe ACTs before the stop, %0d pairs split by the stop",
                     probe_acts2[0], probe_split));
    end
    if (test_name == "t_cap_switch" && (cap_carried < 2 || cap_demand_over == 0)) begin
      fail($sformatf("%0d switches to periodic mode carried a count at the cap, %0d ACTs over the cap in demand mode",
                     cap_carried, cap_demand_over));
    end
    if (switch_mode == 3 && (end_checks != 2 || acts_after_end == 0)) begin
      fail($sformatf("episode end checked in %0d cycles, %0d ACTs after it", end_checks,
                     acts_after_end));
    end
    if (order_check && order_checks < 6) fail($sformatf("only %0d refresh starts ordered", order_checks));
    if (switch_mode == 1 && late_used != 1)
      fail($sformatf("%0d late slots, expected 1", late_used));
    if (switch_mode == 2 && (episodes_checked != 1 || first_rfm[0] < 0 || first_rfm[1] < 0)) begin
      fail("episode raised at the switch to demand mode not served");
    end
    if (prd_check) begin
      if (late_seen != late_used) fail($sformatf("%0d late scheduled commands", late_seen));
      if (sched_seen < 20) fail($sformatf("only %0d scheduled commands", sched_seen));
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (sched_grid[r].size() > 4) fail($sformatf("rank %0d scheduled commands missing", r));
      end
    end
    if (ctrl.periodic && alert_mode == 1 && prd_alerts != prd_falls) begin
      fail($sformatf("%0d periodic ALERT events", prd_alerts));
    end

    $display("INFO %s: ticks %0d ref %0d/%0d rfm %0d/%0d episodes %0d follow-on %0d", test_name,
             ticks, ref_units[0], ref_units[1], rfm_total[0], rfm_total[1], episodes_checked,
             followon_checked);
    if (probe_on)
      $display(
          "INFO %s: probe ACTs %0d before and %0d after the stop, %0d PREAs checked",
          test_name,
          probe_acts[0],
          probe_acts[1],
          prea_checked
      );
    if (probe_pair)
      $display("INFO %s: second probe ACTs %0d before and %0d after the stop, %0d pairs split",
               test_name, probe_acts2[0], probe_acts2[1], probe_split);
    if (test_name == "t_ref_switch")
      $display("INFO %s: %0d mode changes, lowest debt %0d / %0d at a switch to demand mode",
               test_name, flips_done, debt_low[0], debt_low[1]);
    if (test_name == "t_cap_switch")
      $display("INFO %s: %0d switches carried a count at the cap, %0d ACTs over the cap in demand mode",
               test_name, cap_carried, cap_demand_over);
    if (drain_check)
      $display(
          "INFO %s: %0d columns to opened rows under a refresh hold, %0d forced closes, longest hold %0d",
          test_name,
          hold_cols,
          forced_waste,
          hold_longest
      );
    if (switch_mode == 3)
      $display("INFO %s: episode end check in %0d, %0d ACTs after it", test_name, end_expected,
               acts_after_end);
    if (order_check) $display("INFO %s: %0d refresh starts ordered", test_name, order_checks);
    if (switch_mode != 0)
      $display(
          "INFO %s: first RFM %0d / %0d cycles after ALERT, %0d late slots",
          test_name,
          first_delay[0],
          first_delay[1],
          late_seen
      );
    report();
    $finish;
  end

endmodule
