// =============================================================================
// tb_hz_prac.sv : budgets, attribution and periodic grid unit testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_hz_prac;

  import hz_pkg::*;

  localparam time CLK_PERIOD = 2857ps;
  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                  clk;
  logic                                  rst_n;
  ctrl_cfg_t                             ctrl;
  dom_cfg_t                              dom_cfg             [NUM_DOMAINS];
  logic                                  alert_n;
  issued_t                               issued0;
  issued_t                               issued1;
  logic                                  interval_start;
  logic      [            NUM_RANKS-1:0] rfm_busy;

  logic                                  act_stop;
  logic      [            NUM_RANKS-1:0] rfm_req;
  logic      [            NUM_RANKS-1:0] prd_quiet;
  logic      [            NUM_RANKS-1:0] prd_slot;
  logic                                  episode_active;
  logic      [                PAIRS-1:0] at_budget;
  logic                                  throttle_set_valid;
  domain_t                               throttle_set_domain;
  bank_idx_t                             throttle_set_bank;
  logic      [          NUM_DOMAINS-1:0] dom_at_budget;
  logic      [          NUM_DOMAINS-1:0] evt_alert;
  logic                                  evt_stall_valid;
  domain_t                               evt_stall_domain;
  logic                                  evt_rfm_valid;
  domain_t                               evt_rfm_domain;
  logic                                  evt_episode;
  logic                                  evt_prd_rfm;
  logic                                  evt_alert_periodic;
  logic      [                PAIRS-1:0] at_quota;
  logic                                  quota_set_valid;
  domain_t                               quota_set_domain;
  bank_idx_t                             quota_set_bank;
  logic      [            NUM_RANKS-1:0] quota_clear;
  logic      [NUM_RANKS*NUM_DOMAINS-1:0] off_phase;
  logic                                  evt_quota_over;
  logic      [            NUM_BANKS-1:0] act_lag;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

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
      .i_rfm_demand_busy    (rfm_busy),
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
      .o_act_lag            (act_lag),
      .o_evt_alert          (evt_alert),
      .o_evt_stall_valid    (evt_stall_valid),
      .o_evt_stall_domain   (evt_stall_domain),
      .o_evt_rfm_valid      (evt_rfm_valid),
      .o_evt_rfm_domain     (evt_rfm_domain),
      .o_evt_episode        (evt_episode),
      .o_evt_prd_rfm        (evt_prd_rfm),
      .o_evt_alert_periodic (evt_alert_periodic),
      .o_at_quota           (at_quota),
      .o_quota_set_valid    (quota_set_valid),
      .o_quota_set_domain   (quota_set_domain),
      .o_quota_set_bank     (quota_set_bank),
      .o_quota_clear        (quota_clear),
      .o_off_phase          (off_phase),
      .o_evt_quota_over     (evt_quota_over)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  `include "tb_unit_report.svh"

  int seed;

  // Budget model
  int     budget_count   [      PAIRS];
  bit     budget_hit     [      PAIRS];
  int     throttle_due   [          $];
  longint throttle_at    [          $];
  int     bud_hist_d     [          $];
  int     bud_hist_b     [          $];
  longint bud_hist_t     [          $];
  int     throttle_seen;

  // Attribution model: heavy-hitter tables as the specification states them
  int     hh_row         [  NUM_BANKS] [2];
  int     hh_count       [  NUM_BANKS] [2];
  int     hh_owner       [  NUM_BANKS] [2];
  int     rank_max       [  NUM_RANKS];
  int     rank_dom       [  NUM_RANKS];
  int     rank_newest;
  int     window_dom     [          $];
  int     bus_kind       [          $];
  int     bus_d          [          $];
  int     bus_b          [          $];
  int     bus_row        [          $];
  longint bus_t          [          $];
  int     charged;
  int     alert_evts     [NUM_DOMAINS];
  int     alert_model    [NUM_DOMAINS];
  int     stall_evts;
  int     stall_model;
  int     rfm_evts;
  int     rfm_model;
  int     prd_rfm_evts;
  int     episodes;
  int     episodes_model;

  function automatic int pair_of(int d, int b);
    return d * NUM_BANKS + b;
  endfunction

  // Larger rank maximum, the rank raised last on a tie, the newest window
  // domain when both maxima are zero
  function automatic int pick_charged();
    if (rank_max[0] == 0 && rank_max[1] == 0) begin
      return (window_dom.size() > 0) ? window_dom[0] : 0;
    end
    if (rank_max[0] > rank_max[1]) return rank_dom[0];
    if (rank_max[1] > rank_max[0]) return rank_dom[1];
    return rank_dom[rank_newest];
  endfunction

  function automatic void hh_raise(int r, int count, int d);
    if (count >= rank_max[r]) begin
      rank_max[r] = count;
      rank_dom[r] = d;
      rank_newest = r;
    end
  endfunction

  // Misra-Gries step of one ACT
  function automatic void hh_act(int d, int b, int row);
    int e;
    e = -1;
    for (int i = 0; i < 2; i++) begin
      if (e < 0 && hh_count[b][i] > 0 && hh_row[b][i] == row) e = i;
    end
    if (e >= 0) begin
      if (hh_count[b][e] < 255) hh_count[b][e]++;
      hh_owner[b][e] = d;
      hh_raise(b / BANKS_PER_RANK, hh_count[b][e], d);
    end else if (hh_count[b][0] == 0 || hh_count[b][1] == 0) begin
      e = (hh_count[b][0] == 0) ? 0 : 1;
      hh_row[b][e] = row;
      hh_count[b][e] = 1;
      hh_owner[b][e] = d;
      hh_raise(b / BANKS_PER_RANK, 1, d);
    end else begin
      hh_count[b][0]--;
      hh_count[b][1]--;
    end
  endfunction

  function automatic void hh_rfm(int r);
    for (int i = 0; i < BANKS_PER_RANK; i++) begin
      int b;
      b = r * BANKS_PER_RANK + i;
      hh_count[b][(hh_count[b][1]>hh_count[b][0])?1 : 0] = 0;
    end
    rank_max[r] = 0;
  endfunction

  // Bus activity seen by the models in the cycle it is on the bus
  task automatic see_act(int d, int b);
    bud_hist_d.push_back(d);
    bud_hist_b.push_back(b);
    bud_hist_t.push_back(cycle);
    window_dom.push_front(d);
    if (window_dom.size() > 8) void'(window_dom.pop_back());
  endtask

  // The tables and rank maxima take a bus command four cycles later
  task automatic see_bus(int kind, int d, int b, int row);
    bus_kind.push_back(kind);
    bus_d.push_back(d);
    bus_b.push_back(b);
    bus_row.push_back(row);
    bus_t.push_back(cycle);
  endtask

  task automatic apply_bus(longint upto);
    while (bus_t.size() > 0 && bus_t[0] <= upto) begin
      if (bus_kind[0] == 0) hh_act(bus_d[0], bus_b[0], bus_row[0]);
      else hh_rfm(bus_b[0]);
      void'(bus_kind.pop_front());
      void'(bus_d.pop_front());
      void'(bus_b.pop_front());
      void'(bus_row.pop_front());
      void'(bus_t.pop_front());
    end
  endtask

  // An activation in cycle t counts in the interval that holds cycle t + 2,
  // and a pair that reaches its budget is throttled two cycles after that
  task automatic see_budget(int d, int b);
    int p;
    p = pair_of(d, b);
    budget_count[p]++;
    if (dom_cfg[d].budget != 0 && budget_count[p] >= int'(dom_cfg[d].budget) && !budget_hit[p]) begin
      budget_hit[p] = 1'b1;
      throttle_due.push_back(p);
      throttle_at.push_back(cycle + 2);
    end
  endtask

  // A throttle that would follow the boundary belongs to the old interval
  task automatic see_interval();
    for (int p = 0; p < PAIRS; p++) begin
      budget_count[p] = 0;
      budget_hit[p]   = 1'b0;
    end
    while (throttle_at.size() > 0 && throttle_at[throttle_at.size()-1] > cycle) begin
      void'(throttle_due.pop_back());
      void'(throttle_at.pop_back());
    end
  endtask

  // ===========================================================================
  // Stimulus state
  // ===========================================================================
  int mode;  // 0 budget, 1 attribution, 2 grid, 3 budget at the boundary, 4 quotas,
  // 5 warm-up, 6 mode switch, 7 event timing, 8 activation lag
  longint last_act[NUM_BANKS];
  int hammer_dom;
  int hammer_bank;
  int round_dom;
  int round_bank;
  longint next_interval;
  int interval_len;
  bit ep_model;
  int rfm_plan;  // cycles to the model's RFMs after a drain request
  int arm_seen;
  longint busy_until;
  longint release_at;
  longint enable_cycle;
  bit periodic_flip;
  int hammer_row;
  int hammer_acts;
  bit hold_alert;
  longint warm_end;
  issued_t script_cmd[longint];
  longint alert_fall_at;
  bit release_req;
  longint end_cycle;

  // Cycles of events, for the directed tests
  longint req_cycles[$];
  longint rfm_cycles[$];
  longint episode_cycles[$];
  longint alert_cycles[$];
  logic [NUM_DOMAINS-1:0] alert_masks[$];
  longint stop_first;
  longint stop_last;
  longint stall_first;
  longint stall_last;
  int stop_falls;
  int prd_alerts;
  longint busy_low;
  longint rfm_evt_cycles[$];
  int stall_domains[$];

  // An ALERT episode charges every domain of the ACT window once
  function automatic void start_episode();
    ep_model = 1'b1;
    episodes_model++;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      foreach (window_dom[i])
      if (window_dom[i] == d) begin
        alert_model[d]++;
        break;
      end
    end
    charged = pick_charged();
  endfunction

  // Planned activations of one pair around each interval boundary
  longint plan_t[$];
  int plan_d[$];
  int plan_b[$];
  int edge_dom;
  int edge_round;

  task automatic plan_edge(longint boundary);
    int     bank;
    longint offset;
    bank   = $urandom_range(0, NUM_BANKS - 1);
    offset = longint'(edge_round % 5) - 3;
    edge_round++;
    foreach (plan_t[i]) if (plan_b[i] == bank) bank = (bank + 1) % NUM_BANKS;
    plan_t.push_back(boundary - 40);
    plan_t.push_back(boundary + offset);
    plan_t.push_back(boundary + 30);
    plan_t.push_back(boundary + 60);
    repeat (4) begin
      plan_d.push_back(edge_dom);
      plan_b.push_back(bank);
    end
  endtask

  function automatic bit bank_planned(int b);
    foreach (plan_b[i]) if (plan_b[i] == b) return 1'b1;
    return 1'b0;
  endfunction

  function automatic issued_t act_on(int d, int b, int row = 0);
    issued_t s;
    s                   = '0;
    s.slot.row          = ROW_W'(row);
    s.slot.valid        = 1'b1;
    s.slot.cmd          = CMD_ACT;
    s.slot.rank         = RANK_W'(b / BANKS_PER_RANK);
    s.slot.bg           = BG_W'((b % BANKS_PER_RANK) / BANKS_PER_BG);
    s.slot.ba           = BA_W'(b % BANKS_PER_BG);
    s.slot.phase        = ROW_PHASE;
    s.slot.trace.valid  = 1'b1;
    s.slot.trace.domain = domain_t'(d);
    s.from_queue        = 1'b1;
    return s;
  endfunction

  function automatic issued_t rfm_on(int r);
    issued_t s;
    s = '0;
    s.slot.valid = 1'b1;
    s.slot.cmd = CMD_RFMAB;
    s.slot.rank = RANK_W'(r);
    s.slot.phase = ROW_PHASE;
    return s;
  endfunction

  // An ACT is legal for the stimulus when its bank had none within tRC
  function automatic bit bank_free(int b);
    return cycle - last_act[b] >= 17;
  endfunction

  // Grid model: cycles from each rank's next slot, counted from enable. A
  // window takes the mode at its first cycle and keeps it to its slot.
  longint       grid_left [NUM_RANKS];
  bit           grid_mode [NUM_RANKS];
  logic   [1:0] quiet_exp;
  logic   [1:0] slot_exp;
  logic   [1:0] bound_exp;

  task automatic grid_step();
    longint p;
    longint q;
    p = ctrl.prd_period;
    q = ctrl.prd_quiet;
    quiet_exp = '0;
    slot_exp = '0;
    bound_exp = '0;
    if (!ctrl.enable) begin
      grid_left[0] = p - 1;
      grid_left[1] = (p >> 1) - 1;
      return;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (grid_left[r] == q && q != 0) grid_mode[r] = ctrl.periodic;
      if (grid_left[r] == 0) slot_exp[r] = (q == 0) ? ctrl.periodic : grid_mode[r];
      if (grid_left[r] >= 1 && grid_left[r] <= q) quiet_exp[r] = grid_mode[r];
      if (grid_left[r] == 0) grid_mode[r] = 1'b0;
      bound_exp[r] = (grid_left[r] == 0);
      grid_left[r] = (grid_left[r] == 0) ? p - 1 : grid_left[r] - 1;
    end
  endtask


  // ===========================================================================
  // Quota model
  // ===========================================================================
  // A rank's period starts in the cycle after its grid count reaches zero and
  // takes QUOTA, PHASE and ROT_LEN in that cycle. A disabled controller
  // restarts both ranks in every cycle with period number 0.
  bit           q_active      [NUM_RANKS];
  int           q_number      [NUM_RANKS];
  int           q_quota       [NUM_RANKS] [NUM_DOMAINS];
  bit           q_off         [NUM_RANKS] [NUM_DOMAINS];
  int           q_count       [    PAIRS];
  bit           q_hit         [    PAIRS];
  bit           q_vis         [    PAIRS];
  int           q_due_pair    [        $];
  longint       q_due_at      [        $];
  logic   [1:0] bound_now;
  bit           over_prev1;
  bit           over_prev2;
  int           q_sets;
  int           q_clears;
  int           q_overs;
  int           q_off_seen;
  int           q_cfg_changes;
  bit           q_directed;
  int           q_edge_cases;
  int           q_banks       [        8];
  int           q_doms        [        4];

  function automatic bit over_now();
    int sum [8];
    int rot;
    foreach (sum[p]) sum[p] = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (dom_cfg[d].enable) sum[dom_cfg[d].prd_phase] += int'(dom_cfg[d].prd_quota);
    end
    if (ctrl.prd_act_cap == 0) return 1'b0;
    rot = int'(ctrl.prd_rot_len);
    for (int p = 0; p < rot && p < 8; p++) begin
      if (sum[p] > int'(ctrl.prd_act_cap)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Checks of the outputs of this cycle, then the model's own boundary
  task automatic quota_cycle();
    logic [1:0] restart;
    logic [1:0] clear_exp;
    bit         periodic;
    bit         set_exp;
    int         set_pair;
    int         rot;

    periodic = ctrl.periodic;
    restart  = bound_now | {2{!ctrl.enable}};
    for (int r = 0; r < NUM_RANKS; r++) begin
      clear_exp[r] = (restart[r] && periodic) || (q_active[r] && (restart[r] || !periodic));
    end

    // Set pulses due now, hidden by a clear of their rank
    set_exp  = 1'b0;
    set_pair = 0;
    while (q_due_at.size() > 0 && q_due_at[0] == cycle) begin
      set_pair        = q_due_pair[0];
      q_vis[set_pair] = 1'b1;
      set_exp         = periodic && !clear_exp[(set_pair%NUM_BANKS)/BANKS_PER_RANK];
      void'(q_due_pair.pop_front());
      void'(q_due_at.pop_front());
    end

    // Period state of the cycle before the boundary. Quotas and phases never
    // show in the domain's at-budget status, and no budget is set here.
    if (dom_at_budget !== '0) fail($sformatf("dom_at_budget %h", dom_at_budget));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        bit off_exp;
        off_exp = q_active[r] && q_off[r][d];
        q_off_seen += off_exp;
        if (off_phase[r*NUM_DOMAINS+d] !== off_exp) begin
          fail($sformatf(
               "off_phase rank %0d domain %0d %0b, expected %0b",
               r,
               d,
               off_phase[r*NUM_DOMAINS+d],
               off_exp
               ));
        end
      end
    end
    if (quota_clear !== clear_exp) begin
      fail($sformatf("quota_clear %b, expected %b", quota_clear, clear_exp));
    end
    q_clears += $countones(quota_clear);

    // Boundaries and the end of periodic mode
    rot = (ctrl.prd_rot_len == 0) ? 1 : (ctrl.prd_rot_len > 8) ? 8 : int'(ctrl.prd_rot_len);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (restart[r] || !periodic) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          for (int i = 0; i < BANKS_PER_RANK; i++) begin
            int p;
            p = pair_of(d, r * BANKS_PER_RANK + i);
            if (restart[r]) q_count[p] = 0;
            q_hit[p] = 1'b0;
            q_vis[p] = 1'b0;
          end
        end
        for (int i = q_due_at.size() - 1; i >= 0; i--) begin
          if ((q_due_pair[i] % NUM_BANKS) / BANKS_PER_RANK == r) begin
            q_due_at.delete(i);
            q_due_pair.delete(i);
          end
        end
      end
      if (restart[r]) begin
        q_active[r] = periodic;
        q_number[r] = ctrl.enable ? q_number[r] + 1 : 0;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          q_quota[r][d] = int'(dom_cfg[d].prd_quota);
          q_off[r][d]   = int'(dom_cfg[d].prd_phase) != (q_number[r] % rot);
        end
      end
      if (!periodic) q_active[r] = 1'b0;
    end

    if (quota_set_valid !== set_exp) begin
      fail($sformatf("quota_set_valid %0b, expected %0b", quota_set_valid, set_exp));
    end else if (set_exp && (int'({quota_set_domain, quota_set_bank}) != set_pair)) begin
      fail($sformatf(
           "quota set for pair %0d, expected %0d", {quota_set_domain, quota_set_bank}, set_pair));
    end
    q_sets += set_exp;
    for (int p = 0; p < PAIRS; p++) begin
      if (clear_exp[(p%NUM_BANKS)/BANKS_PER_RANK]) continue;
      if (at_quota[p] !== (periodic && q_vis[p])) begin
        fail($sformatf("at_quota[%0d] %0b, expected %0b", p, at_quota[p], periodic && q_vis[p]));
        break;
      end
    end

    // Flag from the setting of two cycles before
    if (evt_quota_over !== over_prev2) begin
      fail($sformatf("quota_over %0b, expected %0b", evt_quota_over, over_prev2));
    end
    q_overs += evt_quota_over;
  endtask

  // Counted two cycles after the bus, compared against the rank's quota
  task automatic see_quota(int d, int b);
    int p;
    int r;
    p = pair_of(d, b);
    r = b / BANKS_PER_RANK;
    if (q_count[p] < 255) q_count[p]++;
    if (q_active[r] && ctrl.periodic && q_count[p] >= q_quota[r][d] && !q_hit[p]) begin
      q_hit[p] = 1'b1;
      q_due_pair.push_back(p);
      q_due_at.push_back(cycle + 2);
    end
  endtask

  // ===========================================================================
  // Activation lag model
  // ===========================================================================
  // Bank b is in the lag in cycles A + 1 to A + 4 after an ACT to b in cycle A,
  // and every budget or quota set pulse of b falls in the last of those cycles.
  // The checks run in every test, and act_lag drives the stimulus for them.
  longint lag_act       [NUM_BANKS];
  int     lag_dom       [NUM_BANKS];
  bit     lag_edge      [NUM_BANKS];
  int     lag_budget_sets;
  int     lag_quota_sets;
  int     lag_adjacent;
  int     lag_interval_acts;
  int     lag_restart_acts;
  int     lag_edge_sets;
  int     lag_most;
  longint lag_prev_act;
  int     lag_prev_bank;
  int     lag_banks     [        8];
  int     lag_doms      [        3];
  int     burst_left;

  function automatic void lag_pulse(string kind, int d, int b);
    if (!act_lag[b]) begin
      fail($sformatf("%s set pulse for domain %0d bank %0d outside the lag of the bank", kind, d,
                     b));
    end else if (cycle != lag_act[b] + 4 || d != lag_dom[b]) begin
      fail($sformatf("%s set pulse for domain %0d bank %0d, last ACT of the bank %0d in cycle %0d",
                     kind, d, b, lag_dom[b], lag_act[b]));
    end
    lag_edge_sets += lag_edge[b];
  endfunction

  // Checks of the outputs of this cycle, then the ACT on the bus
  task automatic lag_cycle();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit lag_exp;
      lag_exp = (cycle - lag_act[b] >= 1) && (cycle - lag_act[b] <= 4);
      if (act_lag[b] !== lag_exp) begin
        fail($sformatf("act_lag[%0d] %0b, expected %0b, last ACT of the bank in cycle %0d", b,
                       act_lag[b], lag_exp, lag_act[b]));
        break;
      end
    end
    if ($countones(act_lag) > lag_most) lag_most = $countones(act_lag);

    if (throttle_set_valid) begin
      lag_pulse("budget", int'(throttle_set_domain), int'(throttle_set_bank));
      lag_budget_sets++;
    end
    if (quota_set_valid) begin
      lag_pulse("quota", int'(quota_set_domain), int'(quota_set_bank));
      lag_quota_sets++;
    end

    if (issued1.slot.valid && issued1.slot.cmd == CMD_ACT) begin
      int b;
      b = int'(slot_bank(issued1.slot));
      if (lag_prev_act == cycle - 1 && lag_prev_bank != b) lag_adjacent++;
      if (interval_start) lag_interval_acts++;
      if (ctrl.periodic && quota_clear[b/BANKS_PER_RANK]) lag_restart_acts++;
      lag_edge[b]   = interval_start || (ctrl.periodic && quota_clear[b/BANKS_PER_RANK]);
      lag_act[b]    = cycle;
      lag_dom[b]    = int'(issued1.slot.trace.domain);
      lag_prev_act  = cycle;
      lag_prev_bank = b;
    end
  endtask

  // Next ACT of the act_lag test. Boundaries of the interval and of a rank's
  // period start a burst, which takes a free bank in every cycle.
  function automatic issued_t lag_next();
    int b;
    int d;
    int restart_rank;
    restart_rank = -1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (ctrl.enable && grid_left[r] == 0) restart_rank = r;
    end
    if (cycle + 1 == next_interval || restart_rank >= 0) begin
      burst_left = $urandom_range(1, 4);
    end else if (burst_left == 0 && $urandom_range(0, 11) == 0) begin
      burst_left = $urandom_range(2, 6);
    end else if (burst_left == 0 && $urandom_range(0, 2) != 0) begin
      return '0;
    end

    // Banks of the rank that restarts, otherwise the hot banks, then any bank
    b = -1;
    for (int n = 0; n < 8 && b < 0; n++) begin
      int pick;
      pick = lag_banks[$urandom_range(0, 7)];
      if (bank_free(pick) && (restart_rank < 0 || pick / BANKS_PER_RANK == restart_rank)) b = pick;
    end
    for (int n = 0; n < 8 && b < 0; n++) begin
      int pick;
      pick = $urandom_range(0, NUM_BANKS - 1);
      if (restart_rank >= 0) pick = restart_rank * BANKS_PER_RANK + pick % BANKS_PER_RANK;
      if (bank_free(pick)) b = pick;
    end
    if (burst_left > 0) burst_left--;
    if (b < 0) return '0;
    d = ($urandom_range(0, 3) == 0) ? $urandom_range(0, NUM_DOMAINS - 1) :
                                      lag_doms[$urandom_range(0, 2)];
    last_act[b] = cycle + 1;
    return act_on(d, b);
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle          <= 0;
      issued0        <= '0;
      issued1        <= '0;
      interval_start <= 1'b0;
      rfm_busy       <= '0;
      alert_n        <= 1'b1;
      void'($urandom(seed));
    end else begin
      issued_t next1;

      // Outputs of this cycle
      lag_cycle();
      if (mode == 4) begin
        bound_now = bound_exp;
        quota_cycle();
      end
      if (rfm_req != 0) req_cycles.push_back(cycle);
      if (issued1.slot.valid && issued1.slot.cmd == CMD_RFMAB) rfm_cycles.push_back(cycle);
      if (evt_episode) episode_cycles.push_back(cycle);
      if (evt_alert != 0) begin
        alert_cycles.push_back(cycle);
        alert_masks.push_back(evt_alert);
      end
      if (act_stop) begin
        if (stop_first < 0) stop_first = cycle;
        stop_last = cycle;
      end else if (stop_last >= 0 && stop_last == cycle - 1) begin
        stop_falls++;
      end
      if (evt_stall_valid) begin
        if (stall_first < 0) stall_first = cycle;
        if (stall_last != cycle - 1) stall_domains.push_back(int'(evt_stall_domain));
        stall_last = cycle;
      end
      if (evt_rfm_valid) rfm_evt_cycles.push_back(cycle);
      if (evt_alert_periodic) prd_alerts++;
      if (throttle_set_valid) begin
        int p;
        p = int'({throttle_set_domain, throttle_set_bank});
        throttle_seen++;
        if (throttle_due.size() == 0 || throttle_due[0] != p) begin
          fail($sformatf(
               "unexpected throttle for domain %0d bank %0d", throttle_set_domain, throttle_set_bank
               ));
        end else begin
          if (throttle_at[0] != cycle) begin
            fail($sformatf("throttle in cycle %0d, expected %0d", cycle, throttle_at[0]));
          end
          void'(throttle_due.pop_front());
          void'(throttle_at.pop_front());
        end
      end
      if (throttle_due.size() > 0 && cycle > throttle_at[0]) begin
        fail("throttle missing four cycles after the activation");
        void'(throttle_due.pop_front());
        void'(throttle_at.pop_front());
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        alert_evts[d] += evt_alert[d];
      end
      if (evt_stall_valid) begin
        stall_evts++;
        if (int'(evt_stall_domain) != charged)
          fail($sformatf("stall charged to %0d, expected %0d", evt_stall_domain, charged));
      end
      if (evt_rfm_valid) begin
        rfm_evts++;
        if (int'(evt_rfm_domain) != charged)
          fail($sformatf("RFM charged to %0d, expected %0d", evt_rfm_domain, charged));
      end
      if (evt_prd_rfm) prd_rfm_evts++;
      if (evt_episode) episodes++;
      if (act_stop) stall_model++;

      // Budget vector matches the model two cycles after the update
      if ((mode == 0 || mode == 3) && (cycle % 97) == 0) begin
        for (int p = 0; p < PAIRS; p++) begin
          if (at_budget[p] != budget_hit[p] && throttle_due.size() == 0) begin
            fail($sformatf("at_budget[%0d] %0b, expected %0b", p, at_budget[p], budget_hit[p]));
            break;
          end
        end
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          bit any;
          any = 1'b0;
          for (int b = 0; b < NUM_BANKS; b++) any |= budget_hit[pair_of(d, b)];
          if (dom_at_budget[d] != any && throttle_due.size() == 0) begin
            fail($sformatf("dom_at_budget[%0d] %0b", d, dom_at_budget[d]));
          end
        end
      end

      // Periodic grid
      if (mode == 2) begin
        if (prd_slot != slot_exp) fail($sformatf("prd_slot %b, expected %b", prd_slot, slot_exp));
        if (prd_quiet != quiet_exp)
          fail($sformatf("prd_quiet %b, expected %b", prd_quiet, quiet_exp));
      end

      // ALERT handshake, the testbench acting as both sequencers
      if (rfm_req != 0) begin
        if (rfm_req != 2'b11) fail("RFM request not for both ranks");
        arm_seen++;
        if (arm_seen % 2 == 1) begin
          rfm_busy <= 2'b11;
          if (!ep_model) begin
            start_episode();
          end
        end else begin
          rfm_plan = 20;
        end
      end
      if (evt_alert_periodic && !ep_model) begin
        start_episode();
      end

      // Models take this cycle's boundary and bus
      if (interval_start) see_interval();
      if (issued1.slot.valid && issued1.slot.cmd == CMD_ACT) begin
        see_act(int'(issued1.slot.trace.domain), int'(slot_bank(issued1.slot)));
        see_bus(0, int'(issued1.slot.trace.domain), int'(slot_bank(issued1.slot)),
                int'(issued1.slot.row));
      end
      while (bud_hist_t.size() > 0 && bud_hist_t[0] <= cycle - 2) begin
        see_budget(bud_hist_d[0], bud_hist_b[0]);
        if (mode == 4) see_quota(bud_hist_d[0], bud_hist_b[0]);
        void'(bud_hist_d.pop_front());
        void'(bud_hist_b.pop_front());
        void'(bud_hist_t.pop_front());
      end
      if (issued1.slot.valid && issued1.slot.cmd == CMD_RFMAB) begin
        see_bus(1, 0, int'(issued1.slot.rank), 0);
        if (ep_model) rfm_model++;
      end
      apply_bus(cycle - 3);

      // Next bus cycle
      next1 = '0;
      if (rfm_plan > 0) begin
        rfm_plan--;
        if (rfm_plan == 1) next1 = rfm_on(0);
        if (rfm_plan == 0) begin
          next1      = rfm_on(1);
          busy_until = cycle + 60;
          if (!hold_alert) release_at = cycle + 2;
        end
      end else begin
        case (mode)
          0: begin
            // One domain per round activates all 64 banks back to back
            if (bank_free(round_bank)) begin
              next1 = act_on(round_dom, round_bank);
              last_act[round_bank] = cycle + 1;
              round_bank++;
              if (round_bank == NUM_BANKS) begin
                round_bank = 0;
                round_dom  = $urandom_range(0, NUM_DOMAINS - 1);
              end
            end
          end
          1, 5, 6: begin
            bit hammer;
            hammer = (mode == 1) || (mode == 5 && cycle >= warm_end && !ep_model);
            if (!act_stop) begin
              if (hammer && bank_free(hammer_bank) && $urandom_range(0, 3) == 0) begin
                next1 = act_on(hammer_dom, hammer_bank, hammer_row);
                last_act[hammer_bank] = cycle + 1;
                hammer_acts++;
              end else begin
                int b;
                int d;
                int row;
                b   = $urandom_range(0, NUM_BANKS - 1);
                d   = $urandom_range(0, 2);
                d   = (d >= hammer_dom) ? d + 1 : d;
                // Victims reuse a few rows, and now and then the hammered row
                row = (mode == 5) ? $urandom_range(0, 1023) : $urandom_range(0, 5);
                if (mode == 1 && b == hammer_bank && $urandom_range(0, 7) == 0) row = hammer_row;
                if (bank_free(b) && $urandom_range(0, (mode == 6) ? 7 : 1) == 0) begin
                  next1 = act_on(d, b, row);
                  last_act[b] = cycle + 1;
                end
              end
            end
          end
          7: begin
            if (script_cmd.exists(cycle + 1)) next1 = script_cmd[cycle+1];
          end
          8: begin
            next1 = lag_next();
          end
          4: begin
            if ($urandom_range(0, 1) == 0) begin
              int b;
              int d;
              b = q_banks[$urandom_range(0, 7)];
              d = q_doms[$urandom_range(0, 3)];
              if (bank_free(b)) begin
                next1 = act_on(d, b);
                last_act[b] = cycle + 1;
              end
            end
          end
          3: begin
            // The planned pair first, other domains on other banks around it
            if (plan_t.size() > 0 && plan_t[0] == cycle + 1) begin
              next1 = act_on(plan_d[0], plan_b[0]);
              last_act[plan_b[0]] = cycle + 1;
              void'(plan_t.pop_front());
              void'(plan_d.pop_front());
              void'(plan_b.pop_front());
            end else if ($urandom_range(0, 2) == 0) begin
              int b;
              int d;
              b = $urandom_range(0, NUM_BANKS - 1);
              d = $urandom_range(0, NUM_DOMAINS - 2);
              d = (d >= edge_dom) ? d + 1 : d;
              if (bank_free(b) && !bank_planned(b)) begin
                next1 = act_on(d, b);
                last_act[b] = cycle + 1;
              end
            end
          end
          default: begin
          end
        endcase
      end
      if (cycle >= busy_until && busy_until >= 0 && rfm_plan == 0) begin
        rfm_busy <= '0;
        busy_until = -1;
        busy_low   = cycle + 1;
      end
      if (release_at >= 0 && cycle >= release_at) begin
        alert_n <= 1'b1;
        release_at = -1;
      end
      if (release_req) begin
        alert_n <= 1'b1;
        release_req = 1'b0;
      end
      if (cycle + 1 == alert_fall_at) alert_n <= 1'b0;
      if (ep_model && !episode_active && cycle > 20 && alert_n) ep_model = 1'b0;

      // Random ALERT between episodes
      if ((mode == 1 || mode == 2) && !ep_model && !episode_active && alert_n && $urandom_range(
              0, 299
          ) == 0 && rfm_plan == 0 && busy_until < 0 && cycle > 100) begin
        alert_n <= 1'b0;
        if (ctrl.periodic) release_at = cycle + 200;
      end

      // Warm-up run: one ALERT once the hammered row has had 64 ACTs
      if (mode == 5 && cycle >= warm_end && hammer_acts >= 64 && !ep_model && alert_n &&
          !episode_active && rfm_plan == 0 && busy_until < 0) begin
        alert_n <= 1'b0;
        hammer_acts = -1000000;
      end

      // Interval boundary, also in the same cycle as activations
      interval_start <= (cycle + 1 == next_interval);
      if (cycle + 1 == next_interval) begin
        next_interval += interval_len + $urandom_range(0, 3);
        if (mode == 3) plan_edge(next_interval);
      end

      issued1 <= next1;
      grid_step();
      over_prev2 = over_prev1;
      over_prev1 = over_now();
      if (enable_cycle < 0 && ctrl.enable) enable_cycle = cycle;
      cycle <= cycle + 1;
    end
  end

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  function automatic bit seen_at(longint list[$], longint at);
    foreach (list[i]) if (list[i] == at) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int count_from(longint list[$], longint from);
    int n;
    n = 0;
    foreach (list[i]) if (list[i] >= from) n++;
    return n;
  endfunction

  // Mode switch with an ALERT in force at the safe point
  task automatic run_mode_switch();
    longint switch_cyc;
    longint first_rfm;
    bit     to_demand;

    to_demand = ctrl.periodic;
    wait (cycle == 300);
    @(negedge clk);
    alert_fall_at = cycle + 1;

    if (to_demand) begin
      // Periodic hold, switched after the activation stop (odd seeds) or
      // inside the stop bound (even seeds)
      wait (prd_alerts > 0);
      repeat ((seed % 2) ? 40 : 4) @(posedge clk);
    end else if (!hold_alert) begin
      // Demand episode inside its stop bound
      wait (req_cycles.size() > 0);
      repeat (3) @(posedge clk);
    end else begin
      // Demand episode between its RFMs and its end, ALERT_n held low
      wait (rfm_cycles.size() > 0);
      repeat (2) @(posedge clk);
    end
    @(negedge clk);
    ctrl.periodic = !ctrl.periodic;
    switch_cyc    = cycle;

    if (!to_demand && hold_alert) begin
      // The scheduled RFMs of the grid release ALERT_n
      wait (prd_alerts > 0);
      repeat (50) @(posedge clk);
      @(negedge clk);
      release_req = 1'b1;
    end

    wait (cycle == switch_cyc + 800);
    @(negedge clk);
    if (episode_active || act_stop) fail("episode still active 800 cycles after the switch");
    if (rfm_evts != 2 || prd_rfm_evts != 0) begin
      fail($sformatf(
           "%0d demand and %0d periodic RFM events, expected 2 and 0", rfm_evts, prd_rfm_evts));
    end
    if (stop_falls != 1) fail($sformatf("activations released %0d times", stop_falls));
    if (to_demand) begin
      first_rfm = -1;
      foreach (rfm_cycles[i])
      if (first_rfm < 0 && rfm_cycles[i] > switch_cyc) first_rfm = rfm_cycles[i];
      if (!seen_at(req_cycles, switch_cyc + 1))
        fail("no RFM request in the cycle after the switch");
      if (count_from(req_cycles, switch_cyc) != 2) begin
        fail($sformatf(
             "%0d RFM requests after the switch, expected 2", count_from(req_cycles, switch_cyc)));
      end
      if (first_rfm < 0 || first_rfm - switch_cyc > hz_refresh_pkg::ALERT_BOUND) begin
        fail($sformatf("first RFM %0d cycles after the switch", first_rfm - switch_cyc));
      end
      if (episodes != 1 || prd_alerts != 1) begin
        fail($sformatf(
             "%0d episodes and %0d periodic ALERTs, expected 1 and 1", episodes, prd_alerts));
      end
    end else begin
      if (req_cycles.size() != 2)
        fail($sformatf("%0d RFM requests, expected 2", req_cycles.size()));
      if (episodes != (hold_alert ? 2 : 1) || prd_alerts != (hold_alert ? 1 : 0)) begin
        fail($sformatf("%0d episodes and %0d periodic ALERTs", episodes, prd_alerts));
      end
    end
    $display("INFO switch at %0d, requests %p, RFMs %p, episodes %p", switch_cyc, req_cycles,
             rfm_cycles, episode_cycles);
  endtask

  // Event cycles against the ALERT_n fall f and the bus cycle of each RFMab
  task automatic run_evt_timing();
    longint f;
    longint f2;
    int     b;
    int     settle;

    f               = 264;
    b               = int'(ctrl.stop_bound);
    settle          = int'(ctrl.abo_settle);

    // Rank 0 row raised to 3 at f - 1, rank 1 row to 3 at f, too late for
    // the tables. The window takes ACTs up to f + 2.
    script_cmd[200] = act_on(2, 5, 7);
    script_cmd[215] = act_on(3, 40, 9);
    script_cmd[230] = act_on(2, 5, 7);
    script_cmd[245] = act_on(3, 40, 9);
    script_cmd[f-1] = act_on(6, 5, 7);
    script_cmd[f]   = act_on(9, 40, 9);
    script_cmd[f+2] = act_on(11, 20, 3);
    script_cmd[f+3] = act_on(12, 21, 3);
    alert_fall_at   = f;

    wait (busy_low > 0);
    wait (cycle == busy_low + settle + 40);
    @(negedge clk);
    if (episode_cycles.size() != 1 || episode_cycles[0] != f + 3)
      fail($sformatf("episode event at %p, expected %0d", episode_cycles, f + 3));
    if (alert_cycles.size() != 1 || alert_cycles[0] != f + 4 || alert_masks[0] != 16'h0A4C)
      fail($sformatf(
           "ALERT events at %p (%p), expected %0d (0a4c)", alert_cycles, alert_masks, f + 4));
    if (stop_first != f + 3 + b)
      fail($sformatf("act stop from %0d, expected %0d", stop_first, f + 3 + b));
    if (stall_first != f + 4 + b)
      fail($sformatf("stall from %0d, expected %0d", stall_first, f + 4 + b));
    if (stop_last != busy_low + settle + 1)
      fail($sformatf("act stop to %0d, expected %0d", stop_last, busy_low + settle + 1));
    if (stall_last != busy_low + settle + 2)
      fail($sformatf("stall to %0d, expected %0d", stall_last, busy_low + settle + 2));
    if (stall_evts != busy_low + settle - f - b - 1)
      fail($sformatf("%0d stall cycles, expected %0d", stall_evts, busy_low + settle - f - b - 1));
    if (rfm_cycles.size() != 2 || rfm_evt_cycles.size() != 2 ||
        rfm_evt_cycles[0] != rfm_cycles[0] + 1 || rfm_evt_cycles[1] != rfm_cycles[1] + 1)
      fail($sformatf("RFM events at %p for RFMs at %p", rfm_evt_cycles, rfm_cycles));
    if (stall_domains.size() != 1 || stall_domains[0] != 6)
      fail($sformatf("stall charged to %p, expected 6", stall_domains));

    // Both maxima cleared by the RFMs: the newest ACT of the window is charged
    f2 = cycle + 20;
    alert_fall_at = f2;
    wait (rfm_cycles.size() == 4);
    wait (cycle == rfm_cycles[3] + 200);
    @(negedge clk);
    if (alert_masks.size() != 2 || alert_masks[1] != 16'h1A4C)
      fail($sformatf("second ALERT events %p, expected 1a4c", alert_masks));
    if (stall_domains.size() != 2 || stall_domains[1] != 12)
      fail($sformatf("second stall charged to %p, expected 12", stall_domains));
  endtask

  // Number of rank r's period that holds cycle c, for ENABLE set from cycle e
  function automatic int period_number(int r, longint c, longint e, longint p);
    if (c < e) return 0;
    if (r == 0) return int'((c - e) / p);
    if (c < e + p / 2) return 0;
    return int'((c - e - p / 2) / p) + 1;
  endfunction

  // Off-phase bits of one rank against the period number, where the
  // period is under quota rules
  task automatic expect_phase(int r, int number, bit active, string what);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      bit off_exp;
      off_exp = active && (int'(dom_cfg[d].prd_phase) != number % int'(ctrl.prd_rot_len));
      if (off_phase[r*NUM_DOMAINS+d] !== off_exp) begin
        fail($sformatf("%s: off_phase rank %0d domain %0d %0b, expected %0b in period %0d", what,
                       r, d, off_phase[r*NUM_DOMAINS+d], off_exp, number));
        break;
      end
    end
  endtask

  // Periodic mode live before ENABLE: period 0 of both ranks begins at
  // enable, under quota rules, with phase number 0
  task automatic run_quota_enable();
    longint e;
    longint p;
    int     sets_before;
    p = ctrl.prd_period;
    for (int run = 0; run < 2; run++) begin
      e = cycle;
      sets_before = q_sets;
      while (cycle < e + 3 * p) begin
        @(negedge clk);
        for (int r = 0; r < NUM_RANKS; r++) begin
          expect_phase(r, period_number(r, (cycle > e) ? cycle - 1 : e, e, p), 1'b1, "enable");
        end
      end
      if (q_sets == sets_before) fail("no pair reached its quota after enable");
      q_edge_cases++;

      // Disable, then enable again: the grid and the period numbers restart
      ctrl.enable = 1'b0;
      repeat (13) @(negedge clk);
      ctrl.enable = 1'b1;
    end
  endtask

  // Applies that fall on a start of rank 0 or one cycle after it, and the
  // cycle of the over-cap flag after a quota change
  task automatic run_quota_edge();
    longint e;
    longint p;
    longint at;
    e = cycle;
    p = ctrl.prd_period;

    // Periodic mode live in the start cycle of rank 0 period 2: quota rules
    // from that start on rank 0, from its next start on rank 1
    wait (cycle == e + 2 * p);
    @(negedge clk);
    ctrl.periodic = 1'b1;
    while (cycle < e + 3 * p) begin
      @(negedge clk);
      expect_phase(0, 2, 1'b1, "apply at the start");
      expect_phase(1, period_number(1, cycle - 1, e, p), cycle > e + 2 * p + p / 2, "apply at the start");
    end
    q_edge_cases++;

    // Demand mode ends the quota rules at once
    wait (cycle == e + 4 * p + 50);
    @(negedge clk);
    ctrl.periodic = 1'b0;
    @(negedge clk);
    expect_phase(0, 0, 1'b0, "demand");
    expect_phase(1, 0, 1'b0, "demand");

    // Periodic mode live one cycle after the start of rank 0 period 6: rank 0
    // waits for period 7
    wait (cycle == e + 6 * p + 1);
    @(negedge clk);
    ctrl.periodic = 1'b1;
    while (cycle < e + 7 * p + 20) begin
      @(negedge clk);
      expect_phase(0, period_number(0, cycle - 1, e, p), cycle > e + 7 * p, "apply after the start");
    end
    q_edge_cases++;

    // Over-cap flag two cycles after the setting, in both directions
    at = e + 8 * p + 37;
    wait (cycle == at);
    @(negedge clk);
    dom_cfg[0].prd_quota = 8'(int'(ctrl.prd_act_cap) + 1);
    @(negedge clk);
    if (evt_quota_over !== 1'b0) fail("quota over one cycle after the setting");
    @(negedge clk);
    if (evt_quota_over !== 1'b1) fail("quota over not set two cycles after the setting");
    repeat (10) @(negedge clk);
    dom_cfg[0].prd_quota = 8'd1;
    @(negedge clk);
    if (evt_quota_over !== 1'b1) fail("quota over cleared one cycle after the setting");
    @(negedge clk);
    if (evt_quota_over !== 1'b0) fail("quota over still set two cycles after the setting");
    q_edge_cases++;

    // Quota change live in the start cycle of rank 0 period 9, checked by the
    // model against the counts of that period
    wait (cycle == e + 9 * p);
    @(negedge clk);
    for (int d = 0; d < NUM_DOMAINS; d++) dom_cfg[d].prd_quota = 8'd2;
    q_edge_cases++;
  endtask

  // ===========================================================================
  // Test control
  // ===========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "t_budget_word";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;

    ctrl             = '0;
    ctrl.stop_bound  = 6'd16;
    ctrl.rfm_count   = RFM_CNT_1;
    ctrl.abo_settle  = 8'd8;
    ctrl.prd_period  = 16'd682;
    ctrl.prd_quiet   = 8'd32;
    ctrl.prd_act_cap = 8'd5;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d]        = DOM_CFG_RESET;
      dom_cfg[d].budget = 8'($urandom_range(0, 12));
    end
    errors         = 0;
    throttle_seen  = 0;
    stall_evts     = 0;
    stall_model    = 0;
    rfm_evts       = 0;
    rfm_model      = 0;
    prd_rfm_evts   = 0;
    episodes       = 0;
    episodes_model = 0;
    charged        = 0;
    ep_model       = 1'b0;
    rfm_plan       = 0;
    arm_seen       = 0;
    busy_until     = -1;
    release_at     = -1;
    enable_cycle   = -1;
    round_dom      = 3;
    round_bank     = 0;
    edge_round     = 0;
    edge_dom       = 0;
    hammer_dom     = $urandom_range(0, NUM_DOMAINS - 1);
    hammer_bank    = $urandom_range(0, NUM_BANKS - 1);
    interval_len   = 1365;
    next_interval  = 500;
    // Derived, not drawn, so that the other tests keep their random streams
    hammer_row     = (hammer_dom * 4099 + hammer_bank * 257 + seed) % (1 << ROW_W);
    hammer_acts    = 0;
    hold_alert     = 1'b0;
    warm_end       = 0;
    alert_fall_at  = -1;
    release_req    = 1'b0;
    end_cycle      = 20000;
    stop_first     = -1;
    stop_last      = -1;
    stall_first    = -1;
    stall_last     = -1;
    stop_falls     = 0;
    prd_alerts     = 0;
    busy_low       = -1;
    for (int p = 0; p < PAIRS; p++) begin
      budget_count[p] = 0;
      budget_hit[p]   = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < 2; e++) begin
        hh_row[b][e]   = 0;
        hh_count[b][e] = 0;
        hh_owner[b][e] = 0;
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_max[r] = 0;
      rank_dom[r] = 0;
    end
    rank_newest = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      alert_evts[d]  = 0;
      alert_model[d] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) last_act[b] = -100;
    for (int r = 0; r < NUM_RANKS; r++) begin
      grid_left[r] = 0;
      grid_mode[r] = 1'b0;
    end
    quiet_exp = '0;
    slot_exp  = '0;
    bound_exp = '0;
    bound_now = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      q_active[r] = 1'b0;
      q_number[r] = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        q_quota[r][d] = 1;
        q_off[r][d]   = 1'b0;
      end
    end
    for (int p = 0; p < PAIRS; p++) begin
      q_count[p] = 0;
      q_hit[p]   = 1'b0;
      q_vis[p]   = 1'b0;
    end
    over_prev1    = 1'b0;
    over_prev2    = 1'b0;
    q_sets        = 0;
    q_clears      = 0;
    q_overs       = 0;
    q_off_seen    = 0;
    q_cfg_changes = 0;
    q_directed    = 1'b0;
    q_edge_cases  = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      lag_act[b]  = -100;
      lag_dom[b]  = 0;
      lag_edge[b] = 1'b0;
    end
    lag_budget_sets   = 0;
    lag_quota_sets    = 0;
    lag_adjacent      = 0;
    lag_interval_acts = 0;
    lag_restart_acts  = 0;
    lag_edge_sets     = 0;
    lag_most          = 0;
    lag_prev_act      = -100;
    lag_prev_bank     = 0;
    burst_left        = 0;

    case (test_name)
      "t_budget_word": begin
        mode         = 0;
        interval_len = 1500;
      end
      "t_budget_short": begin
        mode          = 0;
        interval_len  = 150;
        next_interval = 150;
      end
      "t_budget_edge": begin
        mode                     = 3;
        interval_len             = 1500;
        edge_dom                 = $urandom_range(0, NUM_DOMAINS - 1);
        dom_cfg[edge_dom].budget = 8'd2;
        plan_edge(next_interval);
      end
      "t_quota": begin
        mode             = 4;
        ctrl.periodic    = 1'b1;
        ctrl.prd_period  = 16'($urandom_range(150, 260));
        ctrl.prd_rot_len = 4'($urandom_range(1, 4));
        ctrl.prd_act_cap = 8'd6;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          dom_cfg[d].budget    = 8'd0;
          dom_cfg[d].prd_quota = 8'($urandom_range(1, 3));
          dom_cfg[d].prd_phase = 3'($urandom_range(0, 3));
        end
        for (int i = 0; i < 8; i++) q_banks[i] = $urandom_range(0, NUM_BANKS - 1);
        q_banks[0] = $urandom_range(0, BANKS_PER_RANK - 1);
        q_banks[1] = $urandom_range(BANKS_PER_RANK, NUM_BANKS - 1);
        for (int i = 0; i < 4; i++) q_doms[i] = $urandom_range(0, NUM_DOMAINS - 1);
      end
      "t_quota_enable", "t_quota_edge": begin
        mode             = 4;
        q_directed       = 1'b1;
        ctrl.periodic    = (test_name == "t_quota_enable");
        ctrl.prd_period  = 16'd200;
        ctrl.prd_rot_len = 4'd2;
        ctrl.prd_act_cap = 8'd16;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          dom_cfg[d].budget    = 8'd0;
          dom_cfg[d].prd_quota = 8'd1;
          dom_cfg[d].prd_phase = 3'(d % 2);
        end
        for (int i = 0; i < 8; i++) q_banks[i] = $urandom_range(0, NUM_BANKS - 1);
        q_banks[0] = $urandom_range(0, BANKS_PER_RANK - 1);
        q_banks[1] = $urandom_range(BANKS_PER_RANK, NUM_BANKS - 1);
        for (int i = 0; i < 4; i++) q_doms[i] = $urandom_range(0, NUM_DOMAINS - 1);
        q_doms[0] = 2 * $urandom_range(0, NUM_DOMAINS / 2 - 1);
        end_cycle = 3000;
      end
      "t_attr": begin
        mode = 1;
      end
      "t_attr_periodic": begin
        mode          = 1;
        ctrl.periodic = 1'b1;
      end
      "t_grid": begin
        mode          = 2;
        ctrl.periodic = 1'b1;
        periodic_flip = 1'b1;
      end
      "t_attr_warmup": begin
        mode      = 5;
        warm_end  = 30000;
        end_cycle = 40000;
      end
      "t_mode_demand": begin
        mode          = 6;
        ctrl.periodic = 1'b1;
        end_cycle     = 2000;
      end
      "t_mode_periodic": begin
        mode       = 6;
        hold_alert = (seed % 2) == 0;
        end_cycle  = 2000;
      end
      "t_evt_timing": begin
        mode            = 7;
        ctrl.stop_bound = (seed % 2) ? 6'd16 : 6'd0;
        end_cycle       = 1500;
      end
      "t_evt_long_stop": begin
        mode            = 7;
        ctrl.stop_bound = (seed % 2) ? 6'd63 : 6'd38;
        end_cycle       = 1500;
      end
      "act_lag": begin
        mode             = 8;
        ctrl.periodic    = 1'b1;
        ctrl.prd_period  = 16'($urandom_range(150, 260));
        ctrl.prd_rot_len = 4'd1;
        ctrl.prd_act_cap = 8'd255;
        interval_len     = $urandom_range(200, 400);
        next_interval    = 300;
        end_cycle        = 8000;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          dom_cfg[d].budget    = 8'($urandom_range(2, 4));
          dom_cfg[d].prd_quota = 8'($urandom_range(1, 3));
        end
        for (int i = 0; i < 8; i++) begin
          lag_banks[i] = (i % 2) * BANKS_PER_RANK + $urandom_range(0, BANKS_PER_RANK - 1);
        end
        for (int i = 0; i < 3; i++) lag_doms[i] = $urandom_range(0, NUM_DOMAINS - 1);
      end
      default: begin
        $display("FAIL %s unknown test", test_name);
        $finish;
      end
    endcase

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == 30);
    @(negedge clk);
    ctrl.enable = 1'b1;

    if (mode == 4 && q_directed) begin
      if (test_name == "t_quota_enable") run_quota_enable();
      else run_quota_edge();
    end else if (mode == 4) begin
      // Live quota, phase, rotation and cap changes in mid-traffic, mode
      // changes and one disable, all at random cycles
      while (cycle < 19000) begin
        repeat ($urandom_range(300, 900)) @(posedge clk);
        @(negedge clk);
        q_cfg_changes++;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if ($urandom_range(0, 2) == 0) begin
            dom_cfg[d].prd_quota = 8'($urandom_range(1, 4));
            dom_cfg[d].prd_phase = 3'($urandom_range(0, 7));
          end
          dom_cfg[d].enable = ($urandom_range(0, 7) != 0);
        end
        if ($urandom_range(0, 1) == 0) ctrl.prd_rot_len = 4'($urandom_range(1, 8));
        ctrl.prd_act_cap = 8'($urandom_range(0, 12));
        if (q_cfg_changes % 4 == 0) ctrl.periodic = !ctrl.periodic;
        if (q_cfg_changes == 9) begin
          ctrl.enable = 1'b0;
          repeat ($urandom_range(1, 40)) @(negedge clk);
          ctrl.enable = 1'b1;
        end
      end
    end

    if (mode == 2) begin
      // The mode changes only at interval boundaries; the grid must not move
      repeat (6) begin
        wait (interval_start);
        @(negedge clk);
        ctrl.periodic = !ctrl.periodic;
        @(posedge clk);
      end
    end

    if (mode == 6) run_mode_switch();
    if (mode == 7) run_evt_timing();

    wait (cycle == end_cycle);
    @(negedge clk);
    wait (!episode_active && rfm_plan == 0);
    repeat (20) @(posedge clk);

    // Closing checks
    if (mode == 0) begin
      if (throttle_due.size() != 0) fail($sformatf("%0d throttles missing", throttle_due.size()));
      if (throttle_seen < 50) fail($sformatf("only %0d throttles", throttle_seen));
    end
    if (mode == 8) begin
      $display("INFO act_lag: budget sets %0d quota sets %0d adjacent ACTs %0d", lag_budget_sets,
               lag_quota_sets, lag_adjacent);
      $display("INFO act_lag: ACTs at an interval start %0d at a period restart %0d, sets %0d",
               lag_interval_acts, lag_restart_acts, lag_edge_sets);
      $display("INFO act_lag: at most %0d banks in the lag at once", lag_most);
      if (throttle_due.size() != 0) fail($sformatf("%0d throttles missing", throttle_due.size()));
      if (lag_budget_sets < 50 || lag_quota_sets < 50 || lag_adjacent < 100 ||
          lag_interval_acts < 10 || lag_restart_acts < 20 || lag_edge_sets < 20 || lag_most < 4)
        fail("act_lag test did not reach its cases");
    end
    if (mode == 4 && q_directed) begin
      $display("INFO %s: sets %0d clears %0d over %0d off-phase %0d cases %0d", test_name, q_sets,
               q_clears, q_overs, q_off_seen, q_edge_cases);
      if (q_edge_cases != ((test_name == "t_quota_enable") ? 2 : 4) || q_sets < 10)
        fail("quota test did not reach its cases");
    end else if (mode == 4) begin
      $display("INFO t_quota: sets %0d clears %0d over %0d off-phase %0d changes %0d", q_sets,
               q_clears, q_overs, q_off_seen, q_cfg_changes);
      if (q_sets < 50 || q_clears < 100 || q_overs == 0 || q_off_seen == 0 || q_cfg_changes < 15)
        fail("quota test did not reach its cases");
    end
    if (mode == 3) begin
      if (throttle_due.size() != 0) fail($sformatf("%0d throttles missing", throttle_due.size()));
      if (edge_round < 11) fail($sformatf("only %0d boundaries planned", edge_round));
    end
    if (mode == 5) begin
      if (episodes != 1) fail($sformatf("warm-up run: %0d episodes, expected 1", episodes));
      if (charged != hammer_dom || stall_evts == 0 || rfm_evts != 2) begin
        fail($sformatf(
             "warm-up run: charged %0d with %0d stalls and %0d RFMs, attacker %0d",
             charged,
             stall_evts,
             rfm_evts,
             hammer_dom
             ));
      end
    end
    if (mode == 1 || mode == 5) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (alert_evts[d] != alert_model[d]) begin
          fail($sformatf(
               "domain %0d ALERT events %0d, expected %0d", d, alert_evts[d], alert_model[d]));
        end
      end
      if (stall_evts != stall_model)
        fail($sformatf("stall events %0d, expected %0d", stall_evts, stall_model));
      if (!ctrl.periodic && rfm_evts != rfm_model) begin
        fail($sformatf("RFM events %0d, expected %0d", rfm_evts, rfm_model));
      end
      if (episodes != episodes_model || (mode == 1 && episodes < 5)) begin
        fail($sformatf("episodes %0d, expected %0d", episodes, episodes_model));
      end
      if (ctrl.periodic && (rfm_evts != 0 || arm_seen != 0)) fail("demand RFMs in periodic mode");
    end

    $display("INFO %s: throttles %0d episodes %0d stall %0d rfm %0d prd_rfm %0d", test_name,
             throttle_seen, episodes, stall_evts, rfm_evts, prd_rfm_evts);
    report();
    $finish;
  end

endmodule
