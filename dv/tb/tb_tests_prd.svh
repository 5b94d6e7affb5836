// =============================================================================
// tb_tests_prd.svh : periodic quota, rotation and mode change tests
// =============================================================================

// =============================================================================
// Quota model feed
// =============================================================================
tb_ref_quota_pkg::tb_ref_quota prd_quota;
longint signed                 prd_ar_cycles[NUM_DOMAINS][$];
longint signed                 prd_alert_falls[$];
longint signed                 prd_alert_rises[$];
bit                            prd_alert_prev = 1'b1;
// Column commands on slot 0
typedef struct {
  longint signed cycle;
  int            bank;
  int            domain;
  bit            write;
} prd_col_t;

prd_col_t                      prd_cols[$];

always @(posedge clk) begin
  if (prd_quota != null && rst_n && cmd0_valid === 1'b1 && cmd0_trace_valid &&
      is_col_cmd(cmd_e'(cmd0_type))) begin
    prd_cols.push_back('{cycle, int'({cmd0_rank, cmd0_bg, cmd0_ba}), int'(cmd0_trace_domain),
                         is_write_cmd(cmd_e'(cmd0_type))});
  end
  if (prd_quota != null && rst_n && cmd1_valid === 1'b1) begin
    if (cmd_e'(cmd1_type) == CMD_ACT && cmd1_trace_valid)
      prd_quota.on_act(cycle, int'(cmd1_trace_domain), int'({cmd1_rank, cmd1_bg, cmd1_ba}));
    if (cmd_e'(cmd1_type) == CMD_RFMAB) prd_quota.on_rfm(cycle, int'(cmd1_rank));
  end
  if (prd_quota != null && rst_n && axi_arvalid && axi_arready)
    prd_ar_cycles[axi_aruser].push_back(cycle);
  if (prd_quota != null && dut_alert_n !== prd_alert_prev) begin
    if (dut_alert_n === 1'b0) prd_alert_falls.push_back(cycle);
    else prd_alert_rises.push_back(cycle);
  end
  prd_alert_prev = (dut_alert_n !== 1'b0);
end

// Write latency from AW presentation to B, for prd_long_burst
typedef struct {
  int            domain;
  int            beats;
  longint signed presented;
  longint signed accepted;
} prd_write_t;

bit            prd_lb_on = 1'b0;
longint signed prd_aw_since = -1;
prd_write_t    prd_writes[NUM_IDS][$];
prd_write_t    prd_done[$];
longint signed prd_done_b[$];

always @(posedge clk) begin
  if (prd_lb_on && rst_n) begin
    if (axi_awvalid && prd_aw_since < 0) prd_aw_since = cycle;
    if (axi_awvalid && axi_awready) begin
      prd_write_t w;
      w.domain    = int'(axi_awuser);
      w.beats     = int'(axi_awlen) + 1;
      w.presented = prd_aw_since;
      w.accepted  = cycle;
      prd_writes[axi_awid].push_back(w);
      prd_aw_since = -1;
    end
    if (axi_bvalid && axi_bready && prd_writes[axi_bid].size() != 0) begin
      prd_done.push_back(prd_writes[axi_bid].pop_front());
      prd_done_b.push_back(cycle);
    end
  end
end

class prd_tests;

  tb_ref_quota_pkg::tb_quota_cfg shadow;
  maint_tests                    maint;
  int                            prd_period;
  int                            prd_quiet;
  int                            prd_cap;
  int                            stop_bound;
  bit                            refresh;

  function new();
    shadow     = new();
    maint      = new();
    prd_period = 682;
    prd_quiet  = 32;
    prd_cap    = 5;
    stop_bound = 16;
    refresh    = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  function logic [31:0] dom_prd_word(int d);
    return {13'd0, 3'(shadow.phase[d]), 8'd0, 8'(shadow.quota[d])};
  endfunction

  task write_shadow();
    csr_write(REG_PRD_ROT, 32'(shadow.rot_len));
    for (int d = 0; d < NUM_DOMAINS; d++) csr_write(dom_reg(d, 'h10), dom_prd_word(d));
    csr_write(REG_MODE, {31'd0, shadow.periodic});
  endtask

  function longint signed origin();
    return enable_cycle + GRID_OFFSET;
  endfunction

  function int t_rfm();
    return (int'(cfg_timing.t_rfm) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  endfunction

  // Setup with the periodic registers of the shadow copy, applied before ENABLE
  task setup();
    for (int d = 0; d < NUM_DOMAINS; d++) cfg_dom_enable[d] = shadow.enabled[d];
    shadow.act_cap   = prd_cap;
    cfg_refresh      = refresh;
    cfg_periodic     = shadow.periodic;
    cfg_abo          = {8'd0, 8'd8, 6'd0, 2'd0, 2'd0, 6'(stop_bound)};
    cfg_prd_period   = {16'd0, 16'(prd_period)};
    cfg_prd_cfg      = {16'd0, 8'(prd_cap), 8'(prd_quiet)};
    maint_stop_bound = stop_bound;
    maint_rfms       = 1;
    maint_settle     = 8;
    maint_periodic   = shadow.periodic;
    maint_prd_period = prd_period;
    maint_prd_quiet  = prd_quiet;
    maint_prd_cap    = prd_cap;
    write_shadow();
    dut_setup();
    prd_quota.apply(shadow, enable_cycle - 4);
    prd_quota.start(origin(), prd_period);
  endtask

  // APPLY at the next interval boundary with ENABLE set. The models learn the
  // setting before the boundary, so that no ACT is judged under the old one,
  // and the reference model takes the mode from x + 1, where hz_prac has it.
  task apply(output longint signed x);
    logic [31:0] data;
    while (model.boundary_after(cycle) - cycle < 12) @(posedge clk);
    write_shadow();
    while (model.boundary_after(cycle) - cycle < 8) @(posedge clk);
    x = model.boundary_after(cycle);
    prd_quota.apply(shadow, x);
    model.set_mode(shadow.periodic, x + 1);
    csr_write(REG_APPLY, 32'd1);
    check(apb_access_cycle < x, $sformatf("APPLY write in cycle %0d, after the boundary %0d",
                                          apb_access_cycle, x));
    while (cycle < x) @(posedge clk);
    clocks(4);
    csr_read(REG_APPLY, data);
    check(!data[0], $sformatf("APPLY still pending after the boundary in cycle %0d", x));
  endtask

  // Every domain off and in phase 7, so only the listed domains matter
  function void quiet_domains();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      shadow.enabled[d] = 0;
      shadow.phase[d]   = 7;
      shadow.quota[d]   = 1;
    end
  endfunction

  function void use_domain(int d, int quota, int phase);
    shadow.enabled[d] = 1;
    shadow.quota[d]   = quota;
    shadow.phase[d]   = phase;
  endfunction

  function bit model_ok();
    if (prd_quota.errors == 0) return 1;
    test_error($sformatf("quota model: %s", prd_quota.messages[0]));
    return 0;
  endfunction

  // ACTs of a pair before cycle last_start that served a read of the pair before
  // the bank's next ACT. Another domain's miss may close an opened row first
  // (Scheduler, section 3.1), and such an ACT served nothing.
  function int served_acts(int domain, int bank, longint signed last_start);
    int served;
    served = 0;
    foreach (maint_cmds[i]) begin
      longint signed next;
      if (maint_cmds[i].cycle >= last_start) break;
      if (maint_cmds[i].cmd != CMD_ACT || !maint_cmds[i].traced ||
          maint_cmds[i].domain != domain ||
          bank_of(maint_cmds[i].rank, maint_cmds[i].bg, maint_cmds[i].ba) != bank) continue;
      next = -1;
      for (int j = i + 1; j < maint_cmds.size(); j++) begin
        if (maint_cmds[j].cmd == CMD_ACT &&
            bank_of(maint_cmds[j].rank, maint_cmds[j].bg, maint_cmds[j].ba) == bank) begin
          next = maint_cmds[j].cycle;
          break;
        end
      end
      foreach (prd_cols[k]) begin
        if (prd_cols[k].cycle <= maint_cmds[i].cycle || prd_cols[k].write) continue;
        if (next >= 0 && prd_cols[k].cycle > next) break;
        if (prd_cols[k].bank == bank && prd_cols[k].domain == domain) begin
          served++;
          break;
        end
      end
    end
    return served;
  endfunction

  // Column commands of a pair in cycles [from, last_cycle]
  function int pair_cols(int domain, int bank, longint signed from, longint signed last_cycle);
    int count;
    count = 0;
    foreach (prd_cols[i]) begin
      if (prd_cols[i].cycle < from || prd_cols[i].cycle > last_cycle) continue;
      if (prd_cols[i].bank == bank && prd_cols[i].domain == domain) count++;
    end
    return count;
  endfunction

  // Row commands to a bank in cycles [from, last_cycle], for a verdict
  function string bank_story(int bank, longint signed from, longint signed last_cycle);
    string text;
    text = "";
    foreach (maint_cmds[i]) begin
      maint_cmd_t c;
      c = maint_cmds[i];
      if (c.cycle < from || c.cycle > last_cycle) continue;
      if (c.rank != bank >> 5) continue;
      if ((c.cmd == CMD_ACT || c.cmd == CMD_PRE) && bank_of(c.rank, c.bg, c.ba) == bank) begin
        text = {text, $sformatf(" %s of domain %0d in %0d,", (c.cmd == CMD_ACT) ? "ACT" : "PRE",
                                c.domain, c.cycle)};
      end
      if (c.cmd == CMD_PREA) text = {text, $sformatf(" PREA in %0d,", c.cycle)};
    end
    return (text == "") ? " none" : text.substr(0, text.len() - 2);
  endfunction

  function void reset_model();
    prd_quota.on_reset();
    for (int d = 0; d < NUM_DOMAINS; d++) prd_ar_cycles[d].delete();
  endfunction

  // ACT cycles of one domain to one bank, relative to the grid origin
  function void act_list(int domain, int bank, longint signed from, longint signed last_cycle,
                         output longint q[$]);
    q.delete();
    foreach (maint_cmds[i]) begin
      maint_cmd_t c;
      c = maint_cmds[i];
      if (c.cycle < from || c.cycle > last_cycle || c.cmd != CMD_ACT) continue;
      if (!c.traced || c.domain != domain) continue;
      if (((c.rank << 5) | (c.bg << 2) | c.ba) != bank) continue;
      q.push_back(c.cycle - origin());
    end
  endfunction

  function void cmd_list(cmd_e kind, longint signed from, longint signed last_cycle,
                         output longint q[$], output int ranks[$]);
    q.delete();
    ranks.delete();
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle < from || maint_cmds[i].cycle > last_cycle) continue;
      if (maint_cmds[i].cmd != kind) continue;
      q.push_back(maint_cmds[i].cycle - origin());
      ranks.push_back(maint_cmds[i].rank);
    end
  endfunction

  function int bank_of(int rank, int bg, int ba);
    return (rank << 5) | (bg << 2) | ba;
  endfunction

  // Reads of one domain to distinct rows of one bank, one beat each
  function void row_reads(int domain, int rank, int bg, int ba, int first_row, int count);
    for (int i = 0; i < count; i++) begin
      fabric.master[domain].add(0, make_addr(rank, bg, ba, first_row + i, 0), 1, 6, BURST_INCR,
                                domain * 4 + rank);
    end
  endfunction

  // Exact ACT count of a pair in period k of its rank
  function void expect_acts(string what, int domain, int bank, longint signed k, int expected);
    int seen;
    seen = prd_quota.acts(domain, bank, k);
    check(seen == expected, $sformatf(
          "%s: domain %0d bank %0d, rank %0d period %0d (start origin + %0d): expected %0d ACTs, seen %0d",
          what, domain, bank, bank >> 5, k, prd_quota.start_of(bank >> 5, k) - origin(), expected,
          seen));
  endfunction

  // wait_quiet with the fabric state in the verdict
  task drain(longint signed limit);
    longint signed start;
    start = cycle;
    test_phase = "waiting for responses";
    while (!(fabric.idle() && model.outstanding() == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        string held;
        held = "";
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (!fabric.master[d].idle())
            held = {held, $sformatf(" domain %0d: %0d reads %0d writes queued;", d,
                                    fabric.master[d].rd_q.size(), fabric.master[d].wr_q.size())};
        end
        if (fabric.aw_cur != null) held = {held, " AW held: ", fabric.aw_cur.describe()};
        test_finish($sformatf("cycle %0d: no drain in %0d cycles, %0d responses outstanding, %s,%s",
                              cycle, limit, model.outstanding(), fabric.state_text(), held));
      end
    end
    clocks(2);
  endtask

  // End check of a demand episode whose own RFMabs are the first maint_rfms of
  // each rank from cycle from on. No other RFMab moves it.
  function longint signed end_check(longint signed from);
    longint signed last;
    int            seen[NUM_RANKS];
    last = -1;
    seen = '{default: 0};
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cmd != CMD_RFMAB || maint_cmds[i].cycle < from) continue;
      if (seen[maint_cmds[i].rank] >= maint_rfms) continue;
      seen[maint_cmds[i].rank]++;
      last = maint_cmds[i].cycle;
    end
    return last + t_rfm() + 8 + 1;
  endfunction

  // First cycle of a demand episode's own RFMabs: its drain request plus four
  function longint signed own_rfm_start(longint signed fall);
    return fall + 2 + (stop_bound >= 2 ? stop_bound : 2) + 4;
  endfunction

  // The reference model compares every counter first. STALL summed over the
  // domains and EPISODE are then checked against the figures of the
  // specification on their own, and cleared with ALERT.
  task hold_counters(string what, longint signed expected_stall, int expected_episodes);
    longint unsigned value;
    longint unsigned sum;
    longint signed   setup;
    check_counters();
    sum = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      counter_read(cnt_reg(d, CNT_STALL), value, setup);
      sum += value;
    end
    check(sum == expected_stall, $sformatf("%s: STALL summed over domains expected %0d, seen %0d",
                                           what, expected_stall, sum));
    counter_read(gcnt_reg(GCNT_EPISODE), value, setup);
    check(value == expected_episodes, $sformatf("%s: EPISODE expected %0d, seen %0d", what,
                                                expected_episodes, value));
    $display("%s: STALL sum %0d (expected %0d), EPISODE %0d", what, sum, expected_stall, value);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      counter_clear(d, CNT_STALL);
      counter_clear(d, CNT_ALERT);
    end
    counter_clear(NUM_DOMAINS, GCNT_EPISODE);
  endtask

  task clear_status(logic [31:0] bits);
    csr_write(REG_STATUS, bits);
  endtask

  // ---------------------------------------------------------------------------
  // prd_noninterference: the spy's ACTs do not depend on a victim in its bank
  // ---------------------------------------------------------------------------
  localparam int SPY = 0;
  localparam int VICTIM = 1;
  localparam int SPY_READS = 8;
  localparam int SPY_QUOTA = 2;

  task spy_run(int victim_acts, output longint spy_acts[$], output longint rfms[$]);
    int            bank;
    longint signed start;
    longint signed last_cycle;
    int            ranks[$];

    quiet_domains();
    shadow.periodic = 1;
    shadow.rot_len  = 2;
    use_domain(SPY, SPY_QUOTA, 0);
    use_domain(VICTIM, (victim_acts == 0) ? 1 : victim_acts, (victim_acts == 0) ? 7 : 1);
    setup();
    bank = bank_of(0, 1, 2);

    // Both backlogs enter in period 1, the victim's phase
    start = origin() + prd_period + 50;
    wait_cycle(start);
    row_reads(SPY, 0, 1, 2, 2000, SPY_READS);
    if (victim_acts != 0) row_reads(VICTIM, 0, 1, 2, 1000, 3 * victim_acts);
    last_cycle = origin() + 9 * prd_period + 200;
    wait_cycle(last_cycle);
    drain(20000);

    act_list(SPY, bank, origin(), last_cycle, spy_acts);
    cmd_list(CMD_RFMAB, origin(), last_cycle, rfms, ranks);
    check(prd_ar_cycles[SPY].size() == SPY_READS && prd_ar_cycles[SPY][$] <
          prd_quota.start_of(0, 2), $sformatf(
          "run %0d: spy reads not all accepted before period 2", victim_acts));
    for (int k = 1; k <= 8; k++) begin
      int spy_want;
      int victim_want;
      spy_want = (k % 2 == 0) ? SPY_QUOTA : 0;
      victim_want = (k % 2 == 1 && k >= 3 && k <= 5) ? victim_acts : 0;
      expect_acts($sformatf("victim %0d", victim_acts), SPY, bank, k, spy_want);
      if (k >= 3) expect_acts($sformatf("victim %0d", victim_acts), VICTIM, bank, k, victim_want);
    end
    $display("prd_noninterference: victim %0d ACTs per period, spy ACTs at origin + %p",
             victim_acts, spy_acts);
    check_counters();
  endtask

  task t_prd_noninterference();
    int     victims[4] = '{0, 1, 2, 5};
    longint first_acts[$];
    longint first_rfms[$];
    watchdog_limit = 120000;
    power_on();
    for (int run = 0; run < 4; run++) begin
      longint acts[$];
      longint rfms[$];
      test_phase = $sformatf("victim %0d", victims[run]);
      if (run != 0) begin
        controller_reset(6);
        rst_n <= 1'b1;
        reset_model();
        clocks(2);
      end
      spy_run(victims[run], acts, rfms);
      if (run == 0) begin
        first_acts = acts;
        first_rfms = rfms;
        check(acts.size() == SPY_READS, $sformatf(
              "victim 0: expected %0d spy ACTs, seen %0d", SPY_READS, acts.size()));
        continue;
      end
      check(acts == first_acts, $sformatf(
            "victim %0d: spy ACTs at origin + %p, expected %p as with no victim", victims[run],
            acts, first_acts));
      check(rfms == first_rfms, $sformatf(
            "victim %0d: RFMab at origin + %p, expected %p as with no victim", victims[run], rfms,
            first_rfms));
    end
    void'(model_ok());
  endtask

  // ---------------------------------------------------------------------------
  // prd_lockout: a domain at quota leaves the others' quotas of its bank
  // ---------------------------------------------------------------------------
  task t_prd_lockout();
    int            quotas [3] = '{2, 2, 1};
    int            reads  [3] = '{6, 4, 3};
    longint signed first_window[NUM_RANKS];
    int            bank   [NUM_RANKS];

    watchdog_limit = 60000;
    power_on();
    quiet_domains();
    shadow.periodic = 1;
    shadow.rot_len  = 1;
    for (int d = 0; d < 3; d++) use_domain(d, quotas[d], 0);
    setup();
    bank[0] = bank_of(0, 3, 1);
    bank[1] = bank_of(1, 6, 0);

    // The first domain takes its whole quota early in the period, the others
    // arrive once it is held
    first_window[0] = prd_quota.start_of(0, 1) + 3 + t_rfm() + 4;
    first_window[1] = prd_quota.start_of(1, 2) + 3 + t_rfm() + 4;
    for (int r = 0; r < NUM_RANKS; r++) begin
      test_phase = $sformatf("rank %0d", r);
      wait_cycle(first_window[r]);
      row_reads(0, r, bank[r] >> 2 & 7, bank[r] & 3, 100, reads[0]);
      while (prd_quota.acts(0, bank[r], prd_quota.period_of(r, cycle)) < quotas[0] &&
             cycle < first_window[r] + 200)
        @(posedge clk);
      clocks(40);
      check(prd_quota.throttled(0, bank[r], cycle), $sformatf(
            "rank %0d: first domain not at quota %0d cycles into the period", r,
            cycle - first_window[r]));
      row_reads(1, r, bank[r] >> 2 & 7, bank[r] & 3, 200, reads[1]);
      row_reads(2, r, bank[r] >> 2 & 7, bank[r] & 3, 300, reads[2]);
    end
    drain(20000);

    for (int r = 0; r < NUM_RANKS; r++) begin
      longint signed k0;
      k0 = prd_quota.period_of(r, first_window[r]);
      for (int k = 0; k < 4; k++) begin
        for (int d = 0; d < 3; d++) begin
          int left;
          left = reads[d] - k * quotas[d];
          if (left < 0) left = 0;
          expect_acts("lock-out", d, bank[r], k0 + k, (left < quotas[d]) ? left : quotas[d]);
        end
      end
    end
    void'(model_ok());
    $display("prd_lockout: %0d ACTs judged by the quota model", prd_quota.checked);
  endtask

  // ---------------------------------------------------------------------------
  // prd_determinism: RFM cycles with quotas, with an attacker, with an ALERT
  // ---------------------------------------------------------------------------
  // PRD_QUOTA gives every used domain that quota, and PRD_ROT_LEN that
  // rotation with domain d in phase d modulo the length. ACT_CAP follows the
  // largest phase sum.
  function void setting_knobs(int domains);
    int value;
    int sum[8];
    if ($value$plusargs("PRD_ROT_LEN=%d", value)) begin
      shadow.rot_len = value;
      for (int d = 0; d < domains; d++) shadow.phase[d] = d % value;
    end
    if ($value$plusargs("PRD_QUOTA=%d", value)) begin
      for (int d = 0; d < domains; d++) shadow.quota[d] = value;
    end
    sum = '{default: 0};
    for (int d = 0; d < domains; d++) sum[shadow.phase[d]] += shadow.quota[d];
    foreach (sum[p]) if (sum[p] > prd_cap) prd_cap = sum[p];
  endfunction

  // ACTs of a pair from cycle from on, and those that the pair's own PRE
  // closed before any column command of the pair
  function void own_closes(int domain, int bank, longint signed from, output int acts,
                           output int closed);
    acts   = 0;
    closed = 0;
    foreach (maint_cmds[i]) begin
      maint_cmd_t c;
      c = maint_cmds[i];
      if (c.cycle < from || c.cmd != CMD_ACT || !c.traced || c.domain != domain) continue;
      if (bank_of(c.rank, c.bg, c.ba) != bank) continue;
      acts++;
      for (int j = i + 1; j < maint_cmds.size(); j++) begin
        maint_cmd_t n;
        n = maint_cmds[j];
        if (n.rank != c.rank) continue;
        if (n.cmd == CMD_PREA) break;
        if (bank_of(n.rank, n.bg, n.ba) != bank) continue;
        if (n.cmd == CMD_PRE && n.traced && n.domain == domain &&
            pair_cols(domain, bank, c.cycle, n.cycle) == 0)
          closed++;
        if (n.cmd == CMD_PRE || n.cmd == CMD_ACT) break;
      end
    end
  endfunction

  // Progress watchdog of every (domain, bank) pair. A pair with a request
  // pending must serve one of its requests within BOUND(d) + 2 x L x P cycles
  // of the later of that request's arrival and the pair's last column
  // command. Its domain is in phase within L x P, a period in phase that
  // gives the pair its ACT serves one of the pair's requests, and a request
  // that gets no ACT stays released and falls under BOUND(d) (Scheduler,
  // section 7.3). The second L x P covers an ACT whose row a quiet window or
  // another domain's miss closes before its column. Quota holds restart the
  // wait that the scheduler counts, so only this count shows a pair whose own
  // PREs close every ACT it gets.
  task pair_watch();
    fork
      forever begin
        int unsigned   domain;
        int unsigned   bank;
        longint signed arrival;
        longint signed stall;
        longint signed bound;
        clocks(16);
        stall = perf_pair_stall(domain, bank, arrival);
        bound = longint'(perf_bound(domain)) + 2 * longint'(shadow.rot_len) * prd_period;
        if (stall > bound) begin
          int acts;
          int closed;
          own_closes(domain, bank, cycle - stall, acts, closed);
          test_finish($sformatf(
                      "cycle %0d: domain %0d bank %0d, request pending since cycle %0d, pair last served in cycle %0d: expected a request of the pair served within %0d cycles, seen none for %0d, %0d of its %0d ACTs in that time closed by its own PRE",
                      cycle, domain, bank, arrival, perf_pair_served[domain][bank], bound, stall,
                      closed, acts));
        end
      end
    join_none
  endtask

  task determinism_run(int variant, longint signed length, output longint rfms[$]);
    int            ranks[$];
    longint signed last_cycle;
    logic   [31:0] status;

    quiet_domains();
    shadow.periodic = 1;
    shadow.rot_len  = 2;
    use_domain(0, 2, 0);
    use_domain(1, 1, 1);
    use_domain(2, 3, 1);
    use_domain(3, 1, 0);
    use_domain(4, 2, 0);
    setting_knobs(5);
    setup();
    check(!prd_quota.live_at(cycle).over(), "determinism setting exceeds ACT_CAP");

    // Short bursts by default, because quota 1 in every other period drains
    // slowly; PRD_LONG_BURSTS adds bursts of up to 256 beats
    for (int d = 0; d < 4; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.write_pct = 40;
      t.max_gap = 40;
      t.long_pct = $test$plusargs("PRD_LONG_BURSTS") ? 2 : 0;
      t.max_len = $test$plusargs("PRD_LONG_BURSTS") ? 255 : 7;
      fabric.master[d].gen_random($test$plusargs("PRD_LONG_BURSTS") ? 60 : 30, t);
    end
    if (variant == 1) begin
      addr_t rows[$];
      rows.push_back(make_addr(0, 1, 1, 901, 0));
      rows.push_back(make_addr(0, 1, 1, 902, 0));
      rows.push_back(make_addr(1, 4, 2, 77, 0));
      fabric.master[4].rd_limit = 2;
      fabric.master[4].gen_hammer(rows, 400, 16);
    end
    if (variant == 2) begin
      // Forced ALERT in the middle of a period of rank 0, released after the
      // next scheduled RFMab of both ranks
      longint signed fall;
      fall = prd_quota.start_of(0, 2) + 200;
      fork
        forever begin
          @(negedge clk);
          if (mon.alert_wait) mon.alert_wait = 1'b0;
        end
      join_none
      wait_cycle(fall);
      alert_force_n <= 1'b0;
      wait_cycle(prd_quota.slot_after(0, 2) + 10);
      alert_force_n <= 1'b1;
    end
    last_cycle = origin() + length;
    wait_cycle(last_cycle);
    fabric.master[4].flush();
    drain(60000);

    cmd_list(CMD_RFMAB, origin(), last_cycle, rfms, ranks);
    void'(maint.maint_check_grid(origin(), origin(), last_cycle, refresh, $sformatf(
                                 "run %0d grid", variant)));
    csr_read(REG_STATUS, status);
    check(status[STATUS_ALERT_PERIODIC] == (variant == 2), $sformatf(
          "run %0d: STATUS.ALERT_PERIODIC expected %0d, seen %0d", variant, variant == 2,
          status[STATUS_ALERT_PERIODIC]));
    check(!status[STATUS_PRD_LATE], $sformatf("run %0d: STATUS.PRD_LATE set", variant));
    check(!status[3], $sformatf("run %0d: STATUS.QUOTA_OVER set", variant));
    if (variant == 2) begin
      longint signed f;
      longint signed g;
      clear_status(32'(1) << STATUS_ALERT_PERIODIC);
      f = prd_alert_falls[$];
      g = prd_alert_rises[$];
      hold_counters("periodic hold", g + 8 - f - stop_bound, 1);
    end
    check_counters();
  endtask

  task t_prd_determinism();
    longint        first[$];
    longint signed length;
    int            value;
    watchdog_limit = 300000;
    refresh = 1;
    if ($value$plusargs("PRD_PERIOD=%d", value)) prd_period = value;
    if ($value$plusargs("T_RAS_NCK=%d", value)) cfg_timing.t_ras = TIM_W'(value);
    length = 6 * longint'(cfg_timing.t_refi);
    power_on();
    pair_watch();
    for (int variant = 0; variant < 3; variant++) begin
      longint rfms[$];
      test_phase = $sformatf("run %0d", variant);
      if (variant != 0) begin
        controller_reset(6);
        rst_n <= 1'b1;
        reset_model();
        clocks(2);
      end
      determinism_run(variant, length, rfms);
      if (variant == 0) first = rfms;
      else
        check(rfms == first, $sformatf(
              "run %0d: RFMab at origin + %p, expected %p as in run 0", variant, rfms, first));
      $display("prd_determinism: run %0d, %0d RFMab", variant, rfms.size());
    end
    void'(model_ok());
  endtask

  // ---------------------------------------------------------------------------
  // prd_quiet_act: an ACT in each cycle around the ACT stop of a quiet window
  // ---------------------------------------------------------------------------
  localparam int PROBE = 0;
  localparam int KEEPER = 1;
  localparam int SWEEP_LOW = -14;
  localparam int SWEEP_HIGH = 4;

  task t_prd_quiet_act();
    longint signed latency;
    longint signed added;
    longint signed act;
    longint        slots     [$];
    int            rfm_offset[$];
    int            prea_offset[$];
    int            last_before;
    int            prea_seen;
    int            ranks[$];
    longint        q[$];

    watchdog_limit = 60000;
    power_on();
    quiet_domains();
    shadow.periodic = 1;
    shadow.rot_len  = 1;
    use_domain(PROBE, 2, 0);
    use_domain(KEEPER, 1, 0);
    setup();

    // Latency from the request to its ACT on an idle rank
    test_phase = "calibration";
    wait_cycle(prd_quota.start_of(0, 1) + 300);
    added = cycle;
    fabric.master[PROBE].add(0, make_addr(0, 7, 3, 10, 0), 1, 6, BURST_INCR, 0);
    act = -1;
    while (act < 0 && cycle < added + 100) begin
      @(posedge clk);
      act = maint.maint_first(CMD_ACT, 0, added);
    end
    latency = act - added;
    check(act > 0, "calibration read got no ACT");
    $display("prd_quiet_act: request to ACT latency %0d cycles", latency);

    // One probe per period, in a bank of its own, aimed at slot - QUIET + offset
    last_before = SWEEP_LOW - 1;
    prea_seen   = 999;
    for (int offset = SWEEP_LOW; offset <= SWEEP_HIGH; offset++) begin
      int            k;
      longint signed slot;
      longint signed target;
      longint signed seen;
      int            probe_bank;
      k = 2 + offset - SWEEP_LOW;
      slot = prd_quota.slot_after(0, k);
      target = slot - prd_quiet + offset;
      probe_bank = (offset - SWEEP_LOW) % 16;
      test_phase = $sformatf("offset %0d", offset);
      wait_cycle(prd_quota.start_of(0, k) + 3 + t_rfm() + 20);
      fabric.master[KEEPER].add(0, make_addr(0, 7, 3, 20 + k, 0), 1, 6, BURST_INCR, 4);
      wait_cycle(target - latency);
      fabric.master[PROBE].add(0, make_addr(0, probe_bank >> 2, probe_bank & 3, 300 + k, 0), 1,
                               6, BURST_INCR, 0);
      wait_cycle(slot + 2);
      seen = maint.maint_first(CMD_ACT, 0, target - latency);
      slots.push_back(slot);
      if (seen >= 0 && seen < slot) begin
        check(seen == target, $sformatf(
              "offset %0d: probe ACT expected in cycle %0d, seen %0d", offset, target, seen));
        last_before = offset;
      end
    end
    drain(20000);

    // Every RFMab at its slot, the PREA of every window at one offset
    foreach (slots[i]) begin
      longint signed rfm;
      longint signed prea;
      rfm  = maint.maint_first(CMD_RFMAB, 0, slots[i] - prd_quiet);
      prea = maint.maint_first(CMD_PREA, 0, slots[i] - prd_quiet, slots[i]);
      rfm_offset.push_back(int'(rfm - slots[i]));
      prea_offset.push_back((prea < 0) ? 999 : int'(prea - slots[i]));
    end
    $display("prd_quiet_act: last offset with the ACT before the stop %0d", last_before);
    $display("prd_quiet_act: RFMab - slot %p", rfm_offset);
    $display("prd_quiet_act: PREA - slot %p", prea_offset);
    // Single reads leave no row open (RDA), so a window has a PREA only
    // when the scheduler left a bank open
    foreach (rfm_offset[i]) begin
      check(rfm_offset[i] == 0, $sformatf(
            "offset %0d: RFMab expected at its slot %0d, seen %0d cycles later", SWEEP_LOW + i,
            slots[i], rfm_offset[i]));
      if (prea_offset[i] != 999) begin
        if (prea_seen == 999) prea_seen = prea_offset[i];
        check(prea_offset[i] == prea_seen, $sformatf(
              "offset %0d: PREA at slot %0d, expected slot %0d as in the other windows",
              SWEEP_LOW + i, prea_offset[i], prea_seen));
      end
    end
    check(last_before > SWEEP_LOW && last_before < SWEEP_HIGH, $sformatf(
          "the ACT stop is outside the swept offsets %0d to %0d", SWEEP_LOW, SWEEP_HIGH));
    void'(maint.maint_check_grid(origin(), origin(), cycle, 0, "quiet sweep grid"));
    void'(model_ok());
  endtask

  // ---------------------------------------------------------------------------
  // prd_switch_demand: periodic hold in force when demand mode takes effect
  // ---------------------------------------------------------------------------
  task background(int bursts);
    for (int d = 4; d < 8; d++) begin
      tb_traffic t;
      shadow.enabled[d] = 1;
      t = domain_traffic(d);
      t.write_pct = 40;
      t.max_gap = 20;
      t.long_pct = 2;
      fabric.master[d].gen_random(bursts, t);
    end
  endtask

  task waive_falls();
    maint_waive_all = 1'b1;
    fork
      forever begin
        @(negedge clk);
        if (mon.alert_wait) mon.alert_wait = 1'b0;
      end
    join_none
  endtask

  task t_prd_switch_demand();
    int            lead;
    longint signed x;
    longint signed first_rfm[NUM_RANKS];
    longint signed fall;
    logic   [31:0] status;
    int            value;

    watchdog_limit = 60000;
    prd_period = 600;
    lead = 40;
    if ($value$plusargs("PRD_ALERT_LEAD=%d", value)) lead = value;
    if ($value$plusargs("PRD_STOP_BOUND=%d", value)) stop_bound = value;
    power_on();
    quiet_domains();
    shadow.periodic = 1;
    shadow.rot_len  = 1;
    for (int d = 4; d < 8; d++) use_domain(d, 1, 0);
    setup();
    background(80);
    waive_falls();

    // Demand mode from the first boundary, ALERT_n low lead cycles before it
    test_phase = "switch";
    shadow.periodic = 0;
    fork
      begin
        longint signed b;
        b = model.boundary_after(cycle);
        wait_cycle(b - lead - 2);
        @(negedge clk);
        maint.maint_raise(0);
      end
    join_none
    apply(x);
    fall = maint_falls.size() ? maint_falls[$] : -1;
    check(fall > 0 && fall < x, $sformatf("ALERT_n fall in %0d, expected before the boundary %0d",
                                          fall, x));
    wait_cycle(x + 200);
    for (int r = 0; r < NUM_RANKS; r++) begin
      first_rfm[r] = maint.maint_first(CMD_RFMAB, r, fall);
      check(first_rfm[r] > x && first_rfm[r] <= x + MAINT_DRAIN + stop_bound, $sformatf(
            "rank %0d: first RFMab after demand mode took effect in %0d expected by %0d, seen %0d",
            r, x, x + MAINT_DRAIN + stop_bound, first_rfm[r]));
    end
    check(maint.maint_first(CMD_RFMAB, -1, fall) <= x + MAINT_ALERT_BOUND, $sformatf(
          "first RFMab %0d cycles after the switch in %0d, bound %0d",
          maint.maint_first(CMD_RFMAB, -1, fall) - x, x, MAINT_ALERT_BOUND));
    $display("prd_switch_demand: stop bound %0d, ALERT_n fell %0d, boundary %0d, RFMab x + %0d and x + %0d",
             stop_bound, fall, x, first_rfm[0] - x, first_rfm[1] - x);
    drain(30000);
    csr_read(REG_STATUS, status);
    check(!status[STATUS_EPISODE], "episode still active after the traffic drained");
    check(status[STATUS_ALERT_PERIODIC], "STATUS.ALERT_PERIODIC clear after a periodic hold");
    clear_status(32'(1) << STATUS_ALERT_PERIODIC);
    hold_counters("hold turned demand episode",
                  end_check(maint.maint_first(CMD_RFMAB, -1, fall)) - fall - 2 - stop_bound, 1);
    void'(model_ok());
  endtask

  // ---------------------------------------------------------------------------
  // prd_switch_periodic: demand episode across the switch delays a slot
  // ---------------------------------------------------------------------------
  task t_prd_switch_periodic();
    longint signed x;
    longint signed fall;
    longint signed slot;
    longint signed late;
    longint signed demand_rfm;
    logic   [31:0] status;
    int            lead;
    int            value;

    watchdog_limit = 60000;
    // Rank 0 slot 60 cycles after the first boundary
    prd_period = 711;
    lead = 7;
    if ($value$plusargs("PRD_ALERT_LEAD=%d", value)) lead = value;
    if ($value$plusargs("PRD_STOP_BOUND=%d", value)) stop_bound = value;
    power_on();
    quiet_domains();
    shadow.periodic = 0;
    shadow.rot_len  = 1;
    for (int d = 4; d < 8; d++) use_domain(d, 1, 0);
    setup();
    background(80);
    waive_falls();

    test_phase = "switch";
    shadow.periodic = 1;
    fork
      begin
        longint signed b;
        b = model.boundary_after(cycle);
        wait_cycle(b - lead);
        @(negedge clk);
        maint.maint_raise(0);
      end
    join_none
    apply(x);
    fall = maint_falls.size() ? maint_falls[$] : -1;
    slot = prd_quota.slot_after(0, prd_quota.period_of(0, x));
    check(slot > x + prd_quiet, $sformatf("slot %0d too close to the boundary %0d", slot, x));
    wait_cycle(slot + 2 * t_rfm() + 40);
    demand_rfm = maint.maint_first(CMD_RFMAB, 0, fall);
    late = maint.maint_first(CMD_RFMAB, 0, demand_rfm + 1);
    $display("prd_switch_periodic: stop bound %0d, ALERT_n fell %0d, boundary %0d, demand RFMab %0d, slot %0d, late RFMab %0d",
             stop_bound, fall, x, demand_rfm, slot, late);
    check(fall > 0 && fall + 3 <= x, $sformatf(
          "ALERT_n fell in %0d, expected the episode to start by the boundary %0d", fall, x));
    check(demand_rfm > fall && demand_rfm <= fall + MAINT_ALERT_BOUND, $sformatf(
          "demand RFMab of rank 0 in %0d, expected within %0d of the fall in %0d", demand_rfm,
          MAINT_ALERT_BOUND, fall));
    check(demand_rfm <= fall + maint_rank_bound(stop_bound), $sformatf(
          "demand RFMab of rank 0 in %0d, expected within 29 + max(B, 2) = %0d of the fall in %0d",
          demand_rfm, maint_rank_bound(stop_bound), fall));
    check(demand_rfm + t_rfm() > slot, "the demand RFMab does not cover the slot");
    check(late >= demand_rfm + t_rfm() && late <= demand_rfm + t_rfm() + 4, $sformatf(
          "late scheduled RFMab expected from %0d, when tRFM ends, seen %0d",
          demand_rfm + t_rfm(), late));
    csr_read(REG_STATUS, status);
    check(status[STATUS_PRD_LATE], "STATUS.PRD_LATE clear after a late scheduled RFMab");
    check(!status[STATUS_ALERT_PERIODIC], "STATUS.ALERT_PERIODIC set by a demand episode");
    clear_status(32'(1) << STATUS_PRD_LATE);

    // The grid holds from the next slot on
    drain(30000);
    clocks(3 * prd_period);
    void'(maint.maint_check_grid(origin(), late + 1, cycle, 0, "grid after the late slot"));
    csr_read(REG_STATUS, status);
    check(!status[STATUS_PRD_LATE], "STATUS.PRD_LATE set again after the late slot");
    hold_counters("demand episode across the switch",
                  end_check(own_rfm_start(fall)) - fall - 2 - stop_bound, 1);
    void'(model_ok());
  endtask

  // ---------------------------------------------------------------------------
  // prd_mode_traffic: both mode changes and a quota change under traffic
  // ---------------------------------------------------------------------------
  task t_prd_mode_traffic();
    longint signed x[3];
    int            bank[NUM_RANKS];
    int            old_quota;
    int            new_quota;

    watchdog_limit = 80000;
    old_quota = 1;
    new_quota = 3;
    prd_cap = 8;
    power_on();
    quiet_domains();
    shadow.periodic = 0;
    shadow.rot_len  = 1;
    use_domain(0, old_quota, 0);
    for (int d = 4; d < 8; d++) use_domain(d, 1, 0);
    setup();
    bank[0] = bank_of(0, 2, 2);
    bank[1] = bank_of(1, 5, 1);

    background(150);
    test_phase = "to periodic";
    shadow.periodic = 1;
    apply(x[0]);

    // Backlog of row misses on two banks, arriving once both ranks are under
    // quota rules
    begin
      longint signed ruled;
      ruled = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        longint signed s;
        s = prd_quota.start_of(r, prd_quota.period_of(r, x[0]) + 1);
        if (s > ruled) ruled = s;
      end
      wait_cycle(ruled - 10);
    end
    for (int i = 0; i < 60; i++) begin
      fabric.master[0].add(0, make_addr(i % 2, (i % 2) ? 5 : 2, (i % 2) ? 1 : 2, 400 + i, 0), 1,
                           6, BURST_INCR, i % 4);
    end
    test_phase = "quota change";
    shadow.quota[0] = new_quota;
    apply(x[1]);
    test_phase = "to demand";
    shadow.periodic = 0;
    clocks(3 * prd_period);
    apply(x[2]);
    drain(40000);
    $display("prd_mode_traffic: periodic from %0d, quota %0d from %0d, demand from %0d", x[0],
             new_quota, x[1], x[2]);

    // Periods wholly inside periodic mode: the old quota up to the first start
    // after the quota apply, the new one after it
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint signed k_first;
      longint signed k_last;
      k_first = prd_quota.period_of(r, x[0]) + 1;
      k_last  = prd_quota.period_of(r, x[2]) - 1;
      for (longint signed k = k_first; k <= k_last; k++) begin
        int want;
        want = (prd_quota.start_of(r, k) > x[1]) ? new_quota : old_quota;
        expect_acts("quota change", 0, bank[r], k, want);
      end
    end
    void'(model_ok());
    $display("prd_mode_traffic: %0d ACTs judged by the quota model", prd_quota.checked);
  endtask

  // ---------------------------------------------------------------------------
  // prd_quota_change: quotas, phases and rotation length applied under traffic
  // ---------------------------------------------------------------------------
  localparam int CHANGE_DOMAIN = 1;
  localparam int CHANGE_READS = 16;

  // Quota, phase and rotation of the three settings. Every phase sums to at
  // most the cap of 5 over the enabled domains.
  function void change_setting(int step);
    case (step)
      0: begin
        shadow.rot_len = 2;
        use_domain(CHANGE_DOMAIN, 1, 0);
        use_domain(4, 2, 0);
        use_domain(5, 2, 1);
        use_domain(6, 2, 1);
        use_domain(7, 2, 0);
      end
      1: begin
        shadow.rot_len = 3;
        use_domain(CHANGE_DOMAIN, 3, 2);
        use_domain(4, 1, 0);
        use_domain(5, 1, 2);
        use_domain(6, 1, 0);
        use_domain(7, 2, 1);
      end
      default: begin
        shadow.rot_len = 1;
        use_domain(CHANGE_DOMAIN, 1, 0);
        for (int d = 4; d < 8; d++) use_domain(d, 1, 0);
      end
    endcase
  endfunction

  task t_prd_quota_change();
    longint signed x       [2];
    int unsigned   judged  [3];
    int            bank    [NUM_RANKS];
    longint signed arrival;
    logic   [31:0] status;

    watchdog_limit = 120000;
    power_on();
    quiet_domains();
    shadow.periodic = 1;
    change_setting(0);
    setup();
    check(!prd_quota.live_at(cycle).over(), "first setting exceeds ACT_CAP");
    bank[0] = bank_of(0, 3, 1);
    bank[1] = bank_of(1, 6, 2);
    background(200);

    // Row misses of one domain on one bank of each rank, interleaved so that
    // both banks keep a backlog in the read queue
    test_phase = "backlog";
    wait_cycle(prd_quota.start_of(0, 1) + 20);
    arrival = cycle;
    for (int i = 0; i < CHANGE_READS; i++) begin
      for (int r = 0; r < NUM_RANKS; r++) row_reads(CHANGE_DOMAIN, r, bank[r] >> 2 & 7, bank[r] & 3,
                                                  600 + 40 * r + i, 1);
    end

    // Two changes, each with reads and writes in flight
    for (int step = 1; step < 3; step++) begin
      test_phase = $sformatf("change %0d", step);
      clocks(((step == 1) ? 3 : 5) * prd_period);
      judged[step - 1] = prd_quota.checked;
      change_setting(step);
      check(!shadow.over(), $sformatf("setting %0d exceeds ACT_CAP", step));
      apply(x[step - 1]);
      check(model.outstanding() != 0 && !fabric.idle(), $sformatf(
            "change %0d in cycle %0d: expected requests in flight, %0d outstanding", step,
            x[step - 1], model.outstanding()));
    end
    // The last setting gives every pair one ACT per period, and domain 6
    // writes at its cap beside four domains of equal weight, so the backlog
    // drains at the period rate. The limit only catches a hang.
    clocks(3 * prd_period);
    drain(60000);
    judged[2] = prd_quota.checked;
    $display("prd_quota_change: changes at %0d and %0d, ACTs judged %0d, %0d and %0d", x[0], x[1],
             judged[0], judged[1] - judged[0], judged[2] - judged[1]);
    check(judged[0] != 0 && judged[1] > judged[0] && judged[2] > judged[1],
          "a setting had no ACT judged by the quota model");

    // The backlogged pairs get their allowance in every period whose rules
    // are decided, until the backlog runs out. The backlog left at a period
    // start counts the reads not yet served by an ACT of the pair.
    for (int r = 0; r < NUM_RANKS; r++) begin
      int served;
      tb_ref_quota_pkg::tb_quota_cfg c;
      for (longint signed k = prd_quota.period_of(r, arrival); prd_quota.start_of(r, k) < cycle;
           k++) begin
        int want;
        if (k > prd_quota.period_of(r, arrival) &&
            prd_quota.rules(r, k, prd_quota.start_of(r, k), c) == 1) begin
          served = served_acts(CHANGE_DOMAIN, bank[r], prd_quota.start_of(r, k));
          want = int'(prd_quota.allowance(CHANGE_DOMAIN, bank[r], k));
          if (want > CHANGE_READS - served) want = CHANGE_READS - served;
          expect_acts("quota change", CHANGE_DOMAIN, bank[r], k, want);
        end
      end
      served = served_acts(CHANGE_DOMAIN, bank[r], cycle + 1);
      check(served == CHANGE_READS, $sformatf("rank %0d: %0d of the %0d backlog reads activated", r,
                                              served, CHANGE_READS));
    end

    csr_read(REG_STATUS, status);
    check(!status[3], "STATUS.QUOTA_OVER set by legal settings");
    check(!status[STATUS_PRD_LATE], "STATUS.PRD_LATE set");
    void'(maint.maint_check_grid(origin(), origin(), cycle, 0, "grid across the changes"));
    void'(model_ok());
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // prd_quota_over: STATUS.QUOTA_OVER against the phase sums
  // ---------------------------------------------------------------------------
  // Polls STATUS after a trigger and returns the setup cycle of the first read
  // that shows QUOTA_OVER and of the last one that does not
  task poll_over(longint signed from, int delay, output longint signed first_set,
                 output longint signed last_clear);
    logic [31:0] data;
    first_set  = -1;
    last_clear = -1;
    clocks(delay);
    for (int i = 0; i < 8 && first_set < 0; i++) begin
      csr_read(REG_STATUS, data);
      if (data[3]) first_set = apb_setup_cycle;
      else last_clear = apb_setup_cycle;
    end
  endtask

  // Each trial makes the setting legal, clears the bit, then writes the
  // trigger. The first read that sees the bit must have its setup phase in
  // expected_from cycles after the trigger, over delays of 0 to 3 cycles.
  task over_trials(string what, bit by_prd_cfg, int over_quota, int expected_from);
    longint signed first_seen;
    longint signed last_unseen;
    first_seen  = 64'h7FFF_FFFF;
    last_unseen = -64'sd1;
    for (int delay = 0; delay < 4; delay++) begin
      longint signed trigger;
      longint signed first_set;
      longint signed last_clear;
      csr_write(REG_PRD_CFG, 32'h0520);
      csr_write(dom_reg(0, 'h10), 32'h1);
      csr_write(REG_APPLY, 32'h1);
      clocks(8);
      clear_status(32'h8);
      csr_expect(REG_STATUS, 32'h0, 32'h8);
      if (by_prd_cfg) begin
        csr_write(dom_reg(0, 'h10), {24'd0, 8'(over_quota)});
        csr_write(REG_APPLY, 32'h1);
        clocks(8);
        csr_expect(REG_STATUS, 32'h0, 32'h8);
        csr_write(REG_PRD_CFG, 32'h0420);
      end else begin
        csr_write(dom_reg(0, 'h10), {24'd0, 8'(over_quota)});
        csr_write(REG_APPLY, 32'h1);
      end
      trigger = apb_access_cycle;
      poll_over(trigger, delay, first_set, last_clear);
      if (first_set >= 0 && first_set - trigger < first_seen) first_seen = first_set - trigger;
      if (last_clear >= 0 && last_clear - trigger > last_unseen) last_unseen = last_clear - trigger;
    end
    $display("prd_quota_over: %s, last read without the bit %0d, first with it %0d cycles after the trigger",
             what, last_unseen, first_seen);
    check(first_seen == expected_from && last_unseen == expected_from - 1, $sformatf(
          "%s: QUOTA_OVER expected in reads from %0d cycles after the trigger, seen from %0d (last clear read %0d)",
          what, expected_from, first_seen, last_unseen));
  endtask

  task expect_over(string what, bit expected);
    logic [31:0] data;
    csr_write(REG_APPLY, 32'h1);
    clocks(10);
    clear_status(32'h8);
    clocks(2);
    csr_read(REG_STATUS, data);
    check(data[3] == expected, $sformatf("%s: QUOTA_OVER expected %0d, seen %0d", what, expected,
                                         data[3]));
  endtask

  task t_prd_quota_over();
    logic [31:0] data;
    longint signed x;
    longint signed first_set;
    longint signed last_clear;

    watchdog_limit = 30000;
    power_on();
    csr_expect(REG_STATUS, 32'h0, 32'h8);

    // Reset setting: four domains of quota 1 per phase against a cap of 5
    test_phase = "legal settings";
    expect_over("reset setting", 0);
    csr_write(dom_reg(0, 'h10), 32'h2);
    expect_over("phase 0 sum equal to ACT_CAP", 0);
    csr_write(dom_reg(0, 'h10), 32'h3);
    csr_write(dom_reg(4, 'h0), 32'h0100);
    expect_over("sum over the cap counting a disabled domain", 0);
    csr_write(dom_reg(4, 'h0), 32'h0101);
    csr_write(dom_reg(0, 'h10), 32'h1);
    csr_write(dom_reg(1, 'h10), 32'h0005_00FF);
    expect_over("large quota in phase 5 beyond ROT_LEN 4", 0);
    csr_write(REG_PRD_ROT, 32'h6);
    expect_over("large quota in phase 5 under ROT_LEN 6", 1);
    csr_write(REG_PRD_CFG, 32'h0020);
    expect_over("ACT_CAP 0", 0);
    csr_write(REG_PRD_CFG, 32'h0520);
    csr_write(REG_PRD_ROT, 32'h4);
    csr_write(dom_reg(1, 'h10), 32'h0001_0001);

    // Set again in every cycle while the setting stays over the cap
    test_phase = "over";
    csr_write(dom_reg(0, 'h10), 32'h3);
    expect_over("phase 0 sum one over ACT_CAP", 1);
    clear_status(32'h8);
    csr_expect(REG_STATUS, 32'h8, 32'h8);

    // Set cycle after an apply with ENABLE clear (copy in the next cycle) and
    // after a PRD_CFG write
    test_phase = "set cycle";
    over_trials("apply with ENABLE clear", 0, 3, 1 + 4);
    over_trials("PRD_CFG write", 1, 2, 4);

    // Apply at a boundary with ENABLE set
    test_phase = "enabled apply";
    csr_write(REG_PRD_CFG, 32'h0520);
    csr_write(dom_reg(0, 'h10), 32'h1);
    csr_write(REG_APPLY, 32'h1);
    clocks(8);
    clear_status(32'h8);
    csr_write(REG_CTRL, 32'h1);
    enable_cycle = apb_access_cycle;
    model.start_grid(enable_cycle + GRID_OFFSET, cfg_timing.t_refi);
    begin
      longint signed first_seen;
      longint signed last_unseen;
      first_seen  = 999;
      last_unseen = -999;
      for (int delay = 0; delay < 3; delay++) begin
        csr_write(dom_reg(0, 'h10), 32'h1);
        csr_write(REG_APPLY, 32'h1);
        wait_cycle(model.boundary_after(apb_access_cycle) + 8);
        clear_status(32'h8);
        csr_expect(REG_STATUS, 32'h0, 32'h8);
        csr_write(dom_reg(0, 'h10), 32'h3);
        csr_write(REG_APPLY, 32'h1);
        x = model.boundary_after(apb_access_cycle);
        wait_cycle(x - 2 + delay);
        first_set = -1;
        while (first_set < 0 && cycle < x + 20) begin
          csr_read(REG_STATUS, data);
          if (data[3]) first_set = apb_setup_cycle;
          else if (apb_setup_cycle - x > last_unseen) last_unseen = apb_setup_cycle - x;
        end
        if (first_set >= 0 && first_set - x < first_seen) first_seen = first_set - x;
      end
      $display("prd_quota_over: enabled apply, last read without the bit x + %0d, first with it x + %0d",
               last_unseen, first_seen);
      check(first_seen == 4 && last_unseen == 3, $sformatf(
            "enabled apply: QUOTA_OVER expected in reads from x + 4, seen from x + %0d (last clear read x + %0d)",
            first_seen, last_unseen));
    end

    // Legal again: the bit clears and stays clear
    test_phase = "legal again";
    csr_write(dom_reg(0, 'h10), 32'h1);
    csr_write(REG_APPLY, 32'h1);
    wait_cycle(model.boundary_after(apb_access_cycle) + 8);
    clear_status(32'h8);
    clocks(20);
    csr_expect(REG_STATUS, 32'h0, 32'h8);
    csr_write(REG_CTRL, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // prd_long_burst: long write bursts of an off-phase domain
  // ---------------------------------------------------------------------------
  localparam int LB_DOMAIN = 0;
  localparam int LB_PHASE = 2;

  task t_prd_long_burst();
    int            lengths[3] = '{64, 128, 192};
    longint signed worst[NUM_DOMAINS];
    longint signed hold;
    int            long_done;
    int            long_held;
    tb_rng         rng;
    int            quota;

    // LB_QUOTA sets the long-burst domain's quota, and ACT_CAP follows it
    rng = new(seed + 89);
    quota = 4;
    void'($value$plusargs("LB_QUOTA=%d", quota));
    if (quota + 1 > prd_cap) prd_cap = quota + 1;
    watchdog_limit = 200000;
    power_on();
    quiet_domains();
    shadow.periodic = 1;
    shadow.rot_len  = 4;
    use_domain(LB_DOMAIN, quota, LB_PHASE);
    for (int d = 1; d < 4; d++) use_domain(d, 2, (d == 3) ? 3 : d - 1);
    setup();
    check(!prd_quota.live_at(cycle).over(), "long burst setting exceeds ACT_CAP");

    // Traffic from period 1 of rank 0 on, in which the domain is off phase.
    // Its bursts go to rank 0 only and are over its write cap of 8. The other
    // domains write single beats, which no regulator lag can take past the
    // status promise, so their AWs wait only for a stream or a full queue.
    wait_cycle(origin() + prd_period + 50);
    prd_lb_on = 1'b1;
    for (int i = 0; i < 3; i++) begin
      fabric.master[LB_DOMAIN].add(1, make_addr(0, 0, i, 500 + i, 0), lengths[i], 6, BURST_INCR,
                                   LB_DOMAIN * 4 + i);
    end
    for (int d = 1; d < 4; d++) begin
      for (int n = 0; n < 60; n++) begin
        bit write;
        write = rng.chance(50);
        fabric.master[d].add(write, make_addr(rng.range(0, 1), rng.range(0, 7), rng.range(0, 3),
                                              64 * d + rng.range(0, 3), rng.range(0, 60)),
                             write ? 1 : rng.range(1, 4), 6, BURST_INCR, d * 4 + rng.range(0, 3),
                             rng.range(0, 20));
      end
    end
    drain(100000);
    prd_lb_on = 1'b0;

    // Every other domain's write is answered within its starvation threshold
    // of being presented. Each long burst starts in a period of its domain's
    // phase and is answered before that period ends.
    foreach (worst[d]) worst[d] = 0;
    hold = 0;
    long_done = 0;
    long_held = 0;
    foreach (prd_done[i]) begin
      prd_write_t w;
      longint signed wait_cycles;
      w = prd_done[i];
      wait_cycles = prd_done_b[i] - w.presented;
      if (wait_cycles > worst[w.domain]) worst[w.domain] = wait_cycles;
      if (w.domain != LB_DOMAIN) begin
        check(wait_cycles <= longint'(cfg_starve[w.domain]), $sformatf(
              "write of domain %0d presented in cycle %0d answered after %0d cycles, threshold %0d",
              w.domain, w.presented, wait_cycles, cfg_starve[w.domain]));
      end else if (w.beats > int'(cfg_wr_cap[LB_DOMAIN])) begin
        longint signed k;
        k = prd_quota.period_of(0, w.accepted - 1);
        long_done++;
        if (w.accepted - w.presented > hold) hold = w.accepted - w.presented;
        check(prd_quota.phase_number(k, shadow.rot_len) == LB_PHASE, $sformatf(
              "long burst of %0d beats accepted in cycle %0d, rank 0 period %0d, off phase",
              w.beats, w.accepted, k));
        // A stream whose row closes while its pair is at quota is held until
        // its domain is next in phase, so only a burst that reached no quota
        // must be answered inside its period
        if (prd_done_b[i] >= prd_quota.start_of(0, k + 1)) begin
          bit at_quota;
          at_quota = 0;
          for (int b = 0; b < BANKS_PER_RANK; b++) begin
            if (prd_quota.acts(LB_DOMAIN, b, k) >= quota) at_quota = 1;
          end
          if (at_quota) long_held++;
          check(at_quota, $sformatf(
                "long burst of %0d beats accepted in period %0d answered in cycle %0d, after the period ends in %0d, with no pair at its quota",
                w.beats, k, prd_done_b[i], prd_quota.start_of(0, k + 1)));
        end
      end
    end
    check(long_done == 3, $sformatf("expected 3 long bursts answered, seen %0d", long_done));
    $display("prd_long_burst: worst AW-to-B wait of domains 0 to 3: %0d %0d %0d %0d cycles, long AW held up to %0d cycles, %0d long bursts held at quota past their period",
             worst[0], worst[1], worst[2], worst[3], hold, long_held);
    void'(model_ok());
  endtask

  // ---------------------------------------------------------------------------
  // own_pre_quota, own_pre_budget: a pair keeps the ACT of its window
  // ---------------------------------------------------------------------------
  // Domain 0 reads row R + 3 of one bank, which spends the one ACT of its pair
  // in the window (a period at quota 1, an interval at budget 1). Writes to
  // rows R and R + 1 and a read of row R + 2 then queue behind the hold, four
  // cycles apart, each on an ID of its own. Every later window must serve one
  // of them, so the PRE of the pair's next miss may not close the row that
  // its ACT opened for the write ahead of it. T_RAS_NCK sets tRAS. The bank
  // is in rank 1, whose windows keep clear of the REFab quiet windows at the
  // default period and tREFI, because a quiet window closes a row that was
  // opened for a write in read mode.
  localparam int OWN_RANK   = 1;
  localparam int OWN_BG     = 5;
  localparam int OWN_BA     = 2;
  localparam int OWN_ROW    = 100;
  localparam int OWN_QUEUED = 3;

  // First cycle of window k of the rank: RFM period or refresh interval
  function longint signed window_start(bit periodic_mode, longint signed k);
    if (periodic_mode) return prd_quota.start_of(OWN_RANK, k);
    return origin() + k * longint'(cfg_timing.t_refi);
  endfunction

  task t_own_pre(bit periodic_mode);
    string         name;
    string         unit;
    int            bank;
    int            value;
    int            served;
    longint signed hold;
    longint signed queued;
    longint signed deadline;
    longint signed k_hold;
    longint        acts[$];

    name = periodic_mode ? "own_pre_quota" : "own_pre_budget";
    unit = periodic_mode ? "period" : "interval";
    watchdog_limit = 40000;
    refresh = 1;
    if ($value$plusargs("T_RAS_NCK=%d", value)) cfg_timing.t_ras = TIM_W'(value);
    bank = bank_of(OWN_RANK, OWN_BG, OWN_BA);
    power_on();

    // Reset values but for the pair's quota or budget
    shadow.periodic = periodic_mode;
    if (periodic_mode) shadow.rot_len = 1;
    use_domain(0, 1, 0);
    if (!periodic_mode) cfg_budget[0] = 8'd1;

    // A pair at its budget sets the write status, and the writes must queue
    // behind the hold, so the fabric presents them regardless
    fabric.honour_full = 0;

    // ENABLE follows the PREA of both ranks
    test_phase = "post-reset PREA";
    while ((maint.maint_first(CMD_PREA, 0, 0) < 0 || maint.maint_first(CMD_PREA, 1, 0) < 0) &&
           cycle < 2 * MAINT_QUIET)
      @(posedge clk);
    check(maint.maint_first(CMD_PREA, 1, 0) >= 0, "no PREA after reset");
    setup();
    perf_budget_limit[0] = periodic_mode ? 0 : 1;

    // The first read spends the pair's ACT early in a window. In demand mode
    // the window after the refresh catch-up and pull-in of both ranks is used.
    test_phase = "first read";
    k_hold = periodic_mode ? 1 : 2;
    hold = window_start(periodic_mode, k_hold);
    wait_cycle(hold + (periodic_mode ? 3 + t_rfm() + 20 : 20));
    fabric.master[0].add(0, make_addr(OWN_RANK, OWN_BG, OWN_BA, OWN_ROW + 3, 0), 1, 6, BURST_INCR,
                         0);
    while (!(fabric.idle() && model.outstanding() == 0) && cycle < hold + 400) @(posedge clk);
    act_list(0, bank, hold, cycle, acts);
    check(model.outstanding() == 0 && acts.size() == 1, $sformatf(
          "%s: first read: expected its data and the pair's one ACT, seen %0d outstanding and %0d ACTs",
          name, model.outstanding(), acts.size()));
    if (periodic_mode) begin
      check(prd_quota.throttled(0, bank, cycle), "pair not at quota after the first read");
    end

    // Three requests behind the hold
    test_phase = "queued requests";
    fabric.master[0].add(1, make_addr(OWN_RANK, OWN_BG, OWN_BA, OWN_ROW, 1), 1, 6, BURST_INCR, 1);
    clocks(4);
    fabric.master[0].add(1, make_addr(OWN_RANK, OWN_BG, OWN_BA, OWN_ROW + 1, 2), 1, 6, BURST_INCR,
                         2);
    clocks(4);
    fabric.master[0].add(0, make_addr(OWN_RANK, OWN_BG, OWN_BA, OWN_ROW + 2, 3), 1, 6, BURST_INCR,
                         3);
    while (!fabric.idle() && cycle < hold + 600) @(posedge clk);
    queued = cycle;
    check(queued < window_start(periodic_mode, k_hold + 1) - 100, $sformatf(
          "%s: requests queued in cycle %0d, too close to the release in %0d", name, queued,
          window_start(periodic_mode, k_hold + 1)));

    // The three windows after the hold serve one request each, so the last
    // column command comes before the fourth starts, under four windows after
    // the requests were queued
    deadline = window_start(periodic_mode, k_hold + 4);
    test_phase = "service of the queued requests";
    while (pair_cols(0, bank, queued, cycle) < OWN_QUEUED && cycle < deadline) @(posedge clk);
    served = 0;
    for (longint signed k = k_hold + 1; k < k_hold + 4 && served < OWN_QUEUED; k++) begin
      longint signed first;
      longint signed last_cycle;
      int            seen;
      first = window_start(periodic_mode, k);
      last_cycle = window_start(periodic_mode, k + 1) - 1;
      seen = pair_cols(0, bank, first, last_cycle);
      check(seen != 0, $sformatf(
            "%s: tRAS %0d nCK, %s %0d (cycles %0d to %0d) with %0d of the pair's requests queued: expected at least one served, seen none; bank commands:%s",
            name, cfg_timing.t_ras, unit, k, first, last_cycle, OWN_QUEUED - served,
            bank_story(bank, first, last_cycle)));
      served += seen;
    end
    check(served == OWN_QUEUED, $sformatf(
          "%s: tRAS %0d nCK: expected the %0d queued requests served by cycle %0d, seen %0d",
          name, cfg_timing.t_ras, OWN_QUEUED, deadline, served));
    act_list(0, bank, queued, cycle, acts);
    $display("%s: tRAS %0d nCK, requests queued by %0d, %0d served by %0d, %0d pair ACTs", name,
             cfg_timing.t_ras, queued, served, cycle, acts.size());
    if (served != OWN_QUEUED) return;

    // Both writes read back, one window each
    test_phase = "read back";
    fabric.master[0].add(0, make_addr(OWN_RANK, OWN_BG, OWN_BA, OWN_ROW, 1), 1, 6, BURST_INCR, 4);
    fabric.master[0].add(0, make_addr(OWN_RANK, OWN_BG, OWN_BA, OWN_ROW + 1, 2), 1, 6, BURST_INCR,
                         5);
    drain(4 * (window_start(periodic_mode, 2) - window_start(periodic_mode, 1)));
    void'(model_ok());
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "prd_noninterference": t_prd_noninterference();
      "prd_lockout":         t_prd_lockout();
      "prd_determinism":     t_prd_determinism();
      "prd_quiet_act":       t_prd_quiet_act();
      "prd_switch_demand":   t_prd_switch_demand();
      "prd_switch_periodic": t_prd_switch_periodic();
      "prd_mode_traffic":    t_prd_mode_traffic();
      "prd_quota_change":    t_prd_quota_change();
      "prd_quota_over":      t_prd_quota_over();
      "prd_long_burst":      t_prd_long_burst();
      "own_pre_quota":       t_own_pre(1);
      "own_pre_budget":      t_own_pre(0);
      default:               handled = 1'b0;
    endcase
  endtask

endclass

// =============================================================================
// Dispatch
// =============================================================================
prd_tests prd_suite;

task automatic run_prd_test(string name, output bit handled);
  prd_quota = new();
  prd_suite = new();
  prd_suite.run(name, handled);
endtask
