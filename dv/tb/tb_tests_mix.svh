// =============================================================================
// tb_tests_mix.svh : mixed-feature stress tests
// =============================================================================

// =============================================================================
// Live mode and ALERT waivers
// =============================================================================
// The live mode changes in cycle x = b + 1 of the boundary b of its apply.
// Falls of ALERT_n whose episode starts in periodic mode are exempt from the
// ALERT-to-RFM bound (a periodic hold), so the DRAM model and the monitor are
// told.
bit            mix_waive_on = 1'b0;
bit            mix_live_periodic = 1'b0;
longint signed mix_switch_at = -1;
bit            mix_switch_to = 1'b0;
int unsigned   mix_waived = 0;
longint signed mix_waived_at = -100;
int unsigned   mix_conversions = 0;
int unsigned   mix_demand_into_periodic = 0;
int unsigned   mix_prd_holds = 0;
longint signed mix_conversion_at[$];

function automatic bit mix_periodic_at(longint signed at);
  if (mix_switch_at >= 0 && at >= mix_switch_at) return mix_switch_to;
  return mix_live_periodic;
endfunction

always @(negedge clk) begin
  if (mix_switch_at >= 0 && cycle >= mix_switch_at) begin
    // A periodic hold in force at a switch to demand mode becomes a demand
    // episode
    if (model.episode_cur != null && model.episode_cur.periodic && !mix_switch_to) begin
      mix_conversions++;
      mix_conversion_at.push_back(cycle);
      $display("[mix] cycle %0d: periodic hold in force at the switch to demand mode", cycle);
    end
    if (model.episode_cur != null && !model.episode_cur.periodic && mix_switch_to) begin
      mix_demand_into_periodic++;
    end
    mix_live_periodic = mix_switch_to;
    model.set_mode(mix_switch_to, mix_switch_at);
    mix_switch_at     = -1;
  end
  if (mix_waive_on && rst_n && u_dram.core != null && u_dram.core.prac.wire_low &&
      !u_dram.core.prac.waived && mix_periodic_at(u_dram.core.prac.fall_cycle + 3)) begin
    u_dram.core.prac.waived = 1'b1;
    mix_waived_at = cycle;
    mix_waived++;
  end
  // The monitor samples the fall a cycle after the DRAM model shows it
  if (mon.alert_wait && cycle - mix_waived_at <= 4) mon.alert_wait = 1'b0;
end

// =============================================================================
// Tests
// =============================================================================
class mix_tests;

  // A write cap below WR_FULL_MARGIN (4) keeps the write status set
  // (interface section 2.6), so a regulator that honours it never writes
  localparam int WR_CAP_LOW = 4;

  tb_rng       rng;
  int unsigned hot       [$];
  int unsigned disabled;
  int unsigned prd_cap;
  int unsigned prd_rot;
  int unsigned prd_quota [NUM_DOMAINS];
  int unsigned prd_phase [NUM_DOMAINS];

  // ---------------------------------------------------------------------------
  // Random settings
  // ---------------------------------------------------------------------------
  function void random_maintenance(bit allow_same_bank);
    cfg_refresh      = 1;
    cfg_same_bank    = allow_same_bank && rng.chance(40);
    cfg_ref_postpone = 3'(rng.range(0, 4));
    cfg_ref_pullin   = 3'(rng.range(0, 4));
    cfg_abo          = {8'd0, 8'(rng.range(2, 16)), 6'd0, 2'(rng.range(0, 2)), 2'd0,
                        6'(rng.range(2, 34))};
  endfunction

  function void random_domain(int unsigned d);
    cfg_dom_enable[d] = (d != disabled);
    cfg_weight[d]     = 8'(rng.chance(10) ? 0 : rng.range(1, 8));
    cfg_rd_cap[d]     = 7'(rng.range(2, 64));
    cfg_wr_cap[d]     = 6'(rng.range(WR_CAP_LOW, 32));
    cfg_budget[d]     = 8'(rng.chance(50) ? 0 : rng.range(4, 24));
    cfg_starve[d]     = 16'(rng.range(256, 4096));
  endfunction

  // Weight 0 is drawn at setup only, and mix_weight_zero changes weights to 0
  task change_domains(int unsigned count);
    string text;
    text = "";
    for (int n = 0; n < int'(count); n++) begin
      int unsigned d;
      d = rng.range(0, NUM_DOMAINS - 1);
      dom_shadow_write(d, d != disabled, rng.range(1, 8), rng.range(2, 64),
                       rng.range(WR_CAP_LOW, 32), rng.chance(50) ? 0 : rng.range(4, 24),
                       rng.range(256, 4096));
      text = {text, $sformatf(" d%0d(w%0d r%0d w%0d b%0d)", d, cfg_weight[d], cfg_rd_cap[d],
                              cfg_wr_cap[d], cfg_budget[d])};
    end
    if (text != "") $display("[mix] cycle %0d: shadow writes%s", cycle, text);
  endtask

  // Random traffic of one domain. Domains share four address regions and a
  // pool of 16 IDs, so blocks and IDs are shared across domains. A hot domain
  // keeps to two rows of eight banks and raises ALERTs.
  function tb_traffic random_traffic(int unsigned d, bit is_hot, bit long_bursts);
    tb_traffic t;
    t                  = new();
    t.base             = make_addr(0, 0, 0, 40 * rng.range(0, 3), 0);
    t.rows             = is_hot ? 2 : rng.range(2, 6);
    t.blocks           = is_hot ? rng.range(1, 2) : rng.range(64, 4096);
    t.write_pct        = is_hot ? 30 : rng.range(20, 80);
    t.narrow_pct       = rng.range(0, 25);
    t.long_pct         = long_bursts ? rng.range(0, 4) : 0;
    t.max_len          = rng.range(32, 255);
    t.partial_strb_pct = 30;
    t.max_gap          = is_hot ? 0 : rng.range(0, 12);
    t.error_pct        = (!is_hot && rng.chance(30)) ? rng.range(2, 8) : 0;
    t.id_base          = rng.range(0, 12);
    t.id_count         = 4;
    return t;
  endfunction

  function void start_traffic(int unsigned quiet_count, int unsigned hot_count, bit long_bursts);
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      bit is_hot;
      is_hot = 0;
      foreach (hot[i]) if (hot[i] == d) is_hot = 1;
      fabric.master[d].gen_random(is_hot ? hot_count : rng.range(quiet_count / 2, quiet_count),
                                  random_traffic(d, is_hot, long_bursts));
    end
  endfunction

  function void pick_hot(int unsigned count);
    hot.delete();
    while (hot.size() < count) begin
      int unsigned d;
      bit seen;
      d = rng.range(0, NUM_DOMAINS - 1);
      seen = (d == disabled);
      foreach (hot[i]) if (hot[i] == d) seen = 1;
      if (!seen) hot.push_back(d);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  // Until ALERT_n has been high for calm cycles and no episode is in force
  task wait_calm(int unsigned calm, longint signed limit, output bit found);
    int unsigned   high;
    longint signed start;
    high  = 0;
    start = cycle;
    while (high < calm && cycle - start < limit) begin
      @(posedge clk);
      high = (alert_n === 1'b1 && model.episode_cur == null) ? high + 1 : 0;
    end
    found = (high >= calm);
  endtask

  // Counter clears of random counters under traffic
  task random_clears(int unsigned count);
    for (int n = 0; n < int'(count); n++) begin
      int unsigned d;
      int unsigned kind;
      d = rng.range(0, NUM_DOMAINS);
      kind = (d == NUM_DOMAINS) ? rng.range(0, 2) : rng.range(0, 4);
      counter_clear(d, kind, rng.chance(50));
    end
  endtask

  // Shadow writes of count domains, applied at the next boundary
  task apply_changes(int unsigned count, string step);
    longint signed applied;
    change_domains(count);
    test_phase = step;
    apply_and_wait(applied);
    progress($sformatf("%s at boundary %0d", step, applied));
  endtask

  // Progress lines reach the log even when the run is stopped by its time-out
  function void progress(string text);
    $display("[mix] cycle %0d: %s, %0d reads and %0d writes done, %0d episodes", cycle, text,
             model.reads_done, model.writes_done, model.episodes.size());
    $fflush();
  endfunction

  // As wait_quiet, with the state of a stuck port in the verdict
  task drain(longint signed limit);
    longint signed start;
    start = cycle;
    test_phase = "waiting for responses";
    while (!(fabric.idle() && model.outstanding() == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        string held;
        held = "";
        if (fabric.aw_cur != null) begin
          held = $sformatf(", AW held: %s, write cap %0d, live mode %s",
                           fabric.aw_cur.describe(), cfg_wr_cap[fabric.aw_cur.domain],
                           mix_live_periodic ? "periodic" : "demand");
        end
        if (fabric.ar_cur != null) held = {held, ", AR held: ", fabric.ar_cur.describe()};
        test_finish($sformatf(
                    "cycle %0d: timeout after %0d cycles, %0d responses outstanding, %s%s",
                    cycle, limit, model.outstanding(),
                    $sformatf("wr_full %b, rd_full %b", wr_domain_full, rd_domain_full), held));
      end
    end
    clocks(2);
  endtask

  function void report(string name);
    $display("%s: %0d reads, %0d writes, %0d error beats, %0d stale reads, %0d ACTs at budget, %0d ACTs over it by long bursts",
             name, model.reads_done, model.writes_done, model.error_beats, model.stale_reads,
             model.budget_hits, model.stream_acts);
    $display("%s: %0d episodes (%0d periodic holds), REF %0d/%0d, RFM %0d/%0d, %0d falls waived",
             name, model.episodes.size(), mix_prd_holds, mon.ref_count[0], mon.ref_count[1],
             mon.rfm_count[0], mon.rfm_count[1], mix_waived);
  endfunction

  // ---------------------------------------------------------------------------
  // mix_demand: all domains, errors, shared IDs and CSR changes under traffic
  // ---------------------------------------------------------------------------
  // Two rounds of traffic, each with shadow changes applied at random
  // boundaries, counter clears and mid-run counter checks. Between the rounds
  // the ports are drained, ENABLE is cleared, and the refresh and ABO
  // settings are written afresh.
  task t_demand();
    bit calm;
    rng = new(seed + 601);
    watchdog_limit = 600000;
    disabled = rng.chance(70) ? rng.range(0, NUM_DOMAINS - 1) : NUM_DOMAINS;
    random_maintenance(1);
    cfg_timing.t_refi = 16'(rng.range(700, 1600));
    for (int d = 0; d < NUM_DOMAINS; d++) random_domain(d);
    pick_hot(rng.range(1, 3));
    power_on();
    dut_setup();
    u_dram.set_prac(64, rng.range(1, 2), 1, 350, rng.chance(50));

    for (int round = 0; round < 2; round++) begin
      fabric.set_backpressure(rng.range(0, 30), rng.range(60, 100));
      start_traffic(90, 220, 1);
      for (int step = 0; step < 5; step++) begin
        clocks(rng.range(300, 1500));
        if (rng.chance(40)) random_clears(rng.range(1, 3));
        apply_changes(rng.range(1, 4), $sformatf("round %0d apply %0d", round, step));
        if (step == 2) check_counters();
      end
      drain(150000);
      check_counters();
      if (round == 1) break;

      // Drained: new refresh and ABO settings while ENABLE is clear
      test_phase = "reprogramming";
      wait_calm(300, 20000, calm);
      check(calm, "ALERT_n or an episode still active 20000 cycles after the ports drained");
      csr_write(REG_CTRL, 32'd0);
      u_dram.set_refresh_check(0, 4, 4, 0);
      random_maintenance(1);
      dut_setup();
    end
    report("mix_demand");
    check(model.error_beats != 0 || disabled == NUM_DOMAINS, "no error response was returned");
  endtask

  // ---------------------------------------------------------------------------
  // mix_alert: ALERT episodes from hot rows and raised ALERTs beside refresh
  // ---------------------------------------------------------------------------
  // Hot domains hammer rows while the others read and write at random, and
  // the test raises ALERT in the DRAM model at random times, some right after
  // a refresh. RFM count, stop bound, settle time, release rule and RFMs
  // needed are drawn from the seed.
  task t_alert();
    bit calm;
    int unsigned raised;
    int unsigned after_ref;
    int unsigned needed;
    rng = new(seed + 701);
    watchdog_limit = 600000;
    disabled = NUM_DOMAINS;
    random_maintenance(1);
    cfg_timing.t_refi = 16'(rng.range(900, 1600));
    for (int d = 0; d < NUM_DOMAINS; d++) random_domain(d);
    pick_hot(rng.range(2, 4));
    foreach (hot[i]) cfg_budget[hot[i]] = 8'(rng.chance(50) ? 0 : rng.range(8, 32));
    power_on();
    dut_setup();
    needed = (cfg_abo[9:8] == 2'd0) ? 1 : (cfg_abo[9:8] == 2'd1) ? 2 : 4;
    needed = rng.range(1, needed);
    u_dram.set_prac(64, needed, needed, 350, rng.chance(50));
    fabric.set_backpressure(rng.range(0, 20), rng.range(70, 100));
    start_traffic(80, 200, 1);

    raised = 0;
    after_ref = 0;
    for (int step = 0; step < 10; step++) begin
      clocks(rng.range(200, 900));
      if (step % 3 == 2) apply_changes(rng.range(1, 3), $sformatf("apply %0d", step));
      if (step == 5) check_counters();
      test_phase = $sformatf("raise %0d", step);
      wait_calm(rng.range(20, 200), 5000, calm);
      if (!calm) continue;
      if (rng.chance(50)) begin
        // Right after a refresh of either rank
        longint signed last;
        longint signed start;
        last = mon.last_ref_cycle;
        start = cycle;
        while (mon.last_ref_cycle == last && cycle - start < 4000) @(posedge clk);
        clocks(rng.range(0, 60));
        if (mon.last_ref_cycle != last) after_ref++;
      end
      if (model.episode_cur != null || alert_n !== 1'b1) continue;
      @(negedge clk);
      perf_raise_alert(rng.range(0, NUM_RANKS - 1), 0);
      raised++;
      progress($sformatf("ALERT raised, step %0d", step));
    end
    drain(150000);
    report("mix_alert");
    $display("mix_alert: %0d ALERTs raised (%0d after a refresh), %0d RFMs release, %0d falls",
             raised, after_ref, needed, u_dram.alert_count());
    check(raised >= 5, $sformatf("only %0d ALERTs raised", raised));
    check(model.episodes.size() >= raised, $sformatf(
          "expected at least %0d episodes, seen %0d", raised, model.episodes.size()));
  endtask

  // ---------------------------------------------------------------------------
  // mix_modes: demand and periodic mode switches under traffic
  // ---------------------------------------------------------------------------
  // Quotas and phases are drawn so that no phase sums above the cap, and one
  // domain may be parked on a phase that the rotation never reaches. Mode,
  // quotas, phases, rotation length and domain shares change at random
  // boundaries. The run ends in demand mode so that parked requests drain.
  function void random_quotas();
    int unsigned sum[8];
    prd_rot = rng.range(2, 4);
    for (int p = 0; p < 8; p++) sum[p] = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int unsigned p;
      int unsigned q;
      p = rng.range(0, prd_rot - 1);
      q = rng.range(1, 3);
      for (int k = 0; k < int'(prd_rot) && sum[p] + q > prd_cap; k++) p = (p + 1) % prd_rot;
      if (sum[p] + q > prd_cap) q = 1;
      if (sum[p] + q > prd_cap || rng.chance(5)) begin
        p = prd_rot + rng.range(0, 7 - prd_rot);
        q = 1;
      end else begin
        sum[p] += q;
      end
      prd_quota[d] = q;
      prd_phase[d] = p;
    end
  endfunction

  task write_quotas();
    string text;
    text = "";
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      text = {text, $sformatf(" %0d/%0d", prd_phase[d], prd_quota[d])};
    end
    $display("[mix] cycle %0d: rotation %0d, phase/quota%s", cycle, prd_rot, text);
    quota_quota.settle(cycle);
    csr_write(REG_PRD_ROT, 32'(prd_rot));
    quota_quota.set_rot_len(prd_rot);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      csr_write(dom_reg(d, 'h10), {13'd0, 3'(prd_phase[d]), 8'd0, 8'(prd_quota[d])});
      quota_quota.set_domain(d, prd_quota[d], prd_phase[d]);
    end
  endtask

  task t_modes();
    longint signed applied;
    longint signed boundary;
    int unsigned   switches;
    int unsigned   raised;
    logic [31:0]   status;
    int unsigned   period;
    int unsigned   least_period;
    int unsigned   near_switch;

    rng = new(seed + 801);
    near_switch = 0;
    watchdog_limit = 900000;
    disabled = NUM_DOMAINS;
    random_maintenance(0);
    cfg_timing.t_refi = 16'(rng.range(1200, 2000));
    // Least period of the maintenance document: one slot's RFMs, a REFab and the quiet window
    least_period = (1 << cfg_abo[9:8]) * ((int'(cfg_timing.t_rfm) + 7) / 8) +
                   (int'(cfg_timing.t_rfc1) + 7) / 8 + 32;
    period = rng.range(least_period > 500 ? least_period : 500, 900);
    prd_cap = rng.range(6, 10);
    cfg_prd_period = 32'(period);
    cfg_prd_cfg = {16'd0, 8'(prd_cap), 8'd32};
    quota_quota.period = longint'(period);
    quota_quota.act_cap = prd_cap;
    quota_quota.quiet = 32;
    for (int d = 0; d < NUM_DOMAINS; d++) random_domain(d);
    random_quotas();
    pick_hot(rng.range(1, 2));
    cfg_periodic = rng.chance(50);
    mix_live_periodic = cfg_periodic;
    mix_waive_on = 1'b1;
    model.rfm_class_unsure = 1'b1;
    quota_quota.use_spec_offset();
    power_on();
    write_quotas();
    quota_quota.apply(cycle, cfg_periodic);
    dut_setup();
    // A cap of 10 keeps rows below a threshold of 128 (maintenance 6.2)
    u_dram.set_prac(128, 1, 1, 350, rng.chance(50));
    fabric.set_backpressure(rng.range(0, 20), rng.range(70, 100));
    start_traffic(50, 150, 0);

    switches = 0;
    raised = 0;
    for (int step = 0; step < 8; step++) begin
      bit to_periodic;
      clocks(rng.range(200, 1500));
      if (rng.chance(30) && model.episode_cur == null && alert_n === 1'b1) begin
        @(negedge clk);
        perf_raise_alert(rng.range(0, NUM_RANKS - 1), 0);
        raised++;
      end
      if (rng.chance(40)) begin
        random_quotas();
        write_quotas();
      end
      change_domains(rng.range(0, 3));
      to_periodic = (step == 7) ? 0 : (rng.chance(70) ? !cfg_periodic : cfg_periodic);
      // Steps 5 and 6 switch when fewer than two switches were drawn, so that
      // every seed reaches the two switches checked at the end
      if ((step == 5 || step == 6) && switches < 2) to_periodic = !cfg_periodic;
      if (to_periodic != cfg_periodic) switches++;
      cfg_periodic = to_periodic;
      csr_write(REG_MODE, {31'd0, cfg_periodic});
      if (next_boundary() - cycle < 40) wait_cycle(next_boundary() + 1);
      boundary = next_boundary();
      quota_quota.settle(cycle);
      quota_quota.apply(boundary, cfg_periodic);
      mix_switch_to = cfg_periodic;
      mix_switch_at = boundary + 1;
      test_phase = $sformatf("apply %0d to %s mode", step, cfg_periodic ? "periodic" : "demand");
      // ALERT shortly before some boundaries, so that a hold or an episode is in
      // force when the mode changes
      if (rng.chance(50)) begin
        longint signed raise_at;
        int unsigned   rank;
        raise_at = boundary - rng.range(5, 80);
        rank = rng.range(0, NUM_RANKS - 1);
        fork
          begin
            wait_cycle(raise_at);
            if (model.episode_cur == null && alert_n === 1'b1) begin
              @(negedge clk);
              perf_raise_alert(rank, 0);
              near_switch++;
            end
          end
        join_none
      end
      apply_and_wait(applied);
      progress($sformatf("%s at boundary %0d", test_phase, applied));
      csr_read(REG_STATUS, status);
      check(status[10] == cfg_periodic, $sformatf(
            "STATUS.PERIODIC_LIVE %0d after the apply at boundary %0d, expected %0d", status[10],
            applied, cfg_periodic));
      check(applied == boundary, $sformatf("apply expected at boundary %0d, predicted %0d",
                                           boundary, applied));
      if (step == 3) check_counters();
      if (step == 5) start_traffic(24, 60, 0);
    end
    drain(200000);

    // A hold that became a demand episode at a switch still started as a
    // periodic hold and set ALERT_PERIODIC
    foreach (model.episodes[i]) begin
      if (model.episodes[i].periodic || model.episodes[i].converted >= 0) mix_prd_holds++;
    end
    csr_read(REG_STATUS, status);
    $display("mix_modes: period %0d, cap %0d, rotation %0d, %0d mode switches, STATUS %h",
             period, prd_cap, prd_rot, switches, status);
    $display("mix_modes: %0d holds became demand episodes, %0d episodes ran into periodic mode",
             mix_conversions, mix_demand_into_periodic);
    $display("mix_modes: %0d ALERTs raised at random, %0d shortly before an apply boundary",
             raised, near_switch);
    // After a hold became a demand episode, the first RFMab follows the
    // boundary within 63 cycles unless an RFMab was inside its tRFM then
    foreach (mix_conversion_at[i]) begin
      longint signed x;
      longint signed first;
      bit            busy;
      x = mix_conversion_at[i];
      first = -1;
      busy = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        foreach (quota_rfm[r][k]) begin
          longint signed at;
          at = quota_rfm[r][k];
          if (at > x - 1 - longint'(model.rfm_cycles) && at < x) busy = 1;
          if (at >= x && (first < 0 || at < first)) first = at;
        end
      end
      $display("mix_modes: hold became a demand episode in cycle %0d, first RFMab %0d%s", x, first,
               busy ? ", an RFMab inside its tRFM" : "");
      if (!busy) check(first >= 0 && first <= x - 1 + 63, $sformatf(
            "first RFMab after the switch to demand mode at boundary %0d: by %0d, seen %0d",
            x - 1, x - 1 + 63, first));
    end
    check(switches >= 2, $sformatf("only %0d mode switches", switches));
    check(status[0] == (mix_prd_holds != 0), $sformatf(
          "STATUS.ALERT_PERIODIC %0d with %0d periodic holds", status[0], mix_prd_holds));
    check(status[10] == 1'b0, "STATUS.PERIODIC_LIVE set after the final switch to demand mode");
    csr_write(REG_STATUS, 32'h3);
    $display("mix_modes: %0d periodic holds became demand episodes", mix_conversions);
    quota_model_report("mix_modes");
    report("mix_modes");
  endtask

  // ---------------------------------------------------------------------------
  // mix_weight_zero: weights changed to 0 and back under traffic
  // ---------------------------------------------------------------------------
  // Six domains keep backlogs of random reads and writes in one shared
  // region. Three times, one or two of them get weight 0 at a boundary while
  // they hold credit and queued requests, and their weights come back at a
  // later boundary. A domain of weight 0 is still served (scheduler section
  // 6), so every request must complete.
  task t_weight_zero();
    int unsigned zeroed[$];
    rng = new(seed + 901);
    watchdog_limit = 400000;
    disabled = NUM_DOMAINS;
    cfg_timing.t_refi = 16'(rng.range(600, 1000));
    for (int d = 0; d < 6; d++) cfg_weight[d] = 8'(rng.range(1, 8));
    power_on();
    dut_setup();
    fabric.set_backpressure(0, 100);
    for (int d = 0; d < 6; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.base = make_addr(0, 0, 0, 300, 0);
      t.long_pct = 0;
      t.max_gap = 1;
      fabric.master[d].gen_random(150, t);
    end
    for (int round = 0; round < 3; round++) begin
      longint signed applied;
      string text;
      clocks(rng.range(300, 800));
      zeroed.delete();
      zeroed.push_back(rng.range(0, 5));
      if (rng.chance(50)) zeroed.push_back((zeroed[0] + rng.range(1, 5)) % 6);
      text = "";
      foreach (zeroed[i]) begin
        int unsigned d;
        d = zeroed[i];
        text = {text, $sformatf(" d%0d (weight %0d)", d, cfg_weight[d])};
        dom_shadow_write(d, 1, 0, cfg_rd_cap[d], cfg_wr_cap[d], cfg_budget[d], cfg_starve[d]);
      end
      test_phase = $sformatf("weight 0 for%s", text);
      apply_and_wait(applied);
      progress($sformatf("weight 0 at boundary %0d for%s", applied, text));
      clocks(rng.range(300, 800));
      foreach (zeroed[i]) begin
        int unsigned d;
        d = zeroed[i];
        dom_shadow_write(d, 1, rng.range(1, 8), cfg_rd_cap[d], cfg_wr_cap[d], cfg_budget[d],
                         cfg_starve[d]);
      end
      test_phase = $sformatf("weights back, round %0d", round);
      apply_and_wait(applied);
      progress($sformatf("weights back at boundary %0d", applied));
    end
    drain(100000);
    report("mix_weight_zero");
  endtask

  function void quota_model_report(string name);
    $display("%s: quota model judged %0d ACTs, %0d errors", name, quota_quota.acts_checked,
             quota_quota.errors);
    if (quota_quota.errors != 0) test_error({name, ": ", quota_quota.messages[0]});
  endfunction

  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "mix_demand": t_demand();
      "mix_alert":  t_alert();
      "mix_modes":  t_modes();
      "mix_weight_zero": t_weight_zero();
      default:      handled = 1'b0;
    endcase
  endtask

endclass

task automatic run_mix_test(string name, output bit handled);
  mix_tests tests;
  tests = new();
  tests.run(name, handled);
endtask
