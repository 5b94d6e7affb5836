// =============================================================================
// tb_tests_quota.svh : periodic quota, determinism and mode switch tests
// =============================================================================

// =============================================================================
// Quota prediction and records
// =============================================================================
localparam int PRD_ALERT_BOUND     = 63;
localparam int PRD_STATUS_ALERT    = 0;
localparam int PRD_STATUS_LATE     = 1;
localparam int PRD_STATUS_OVER     = 3;
localparam int PRD_STATUS_PERIODIC = 10;

tb_ref_quota_grid_pkg::tb_ref_quota quota_quota;
bit                            quota_enable_prev;
longint signed                 quota_rfm [NUM_RANKS] [$];
longint signed                 quota_ref [NUM_RANKS] [$];
longint signed                 quota_falls [$];
bit                            quota_alert_prev;

initial begin
  quota_quota       = new();
  quota_enable_prev = 0;
  quota_alert_prev  = 1;
end

always @(posedge clk) begin
  if (dut_alert_n === 1'b0 && quota_alert_prev) quota_falls.push_back(cycle);
  quota_alert_prev = (dut_alert_n !== 1'b0);
  if (!rst_n) begin
    if (quota_enable_prev) quota_quota.restart(-1);
    quota_enable_prev = 0;
  end else begin
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL) begin
      if (apb_pwdata[0] && !quota_enable_prev) quota_quota.restart(cycle + 1);
      quota_enable_prev = apb_pwdata[0];
    end
    if (cmd1_valid && cmd_e'(cmd1_type) == CMD_ACT && cmd1_trace_valid) begin
      quota_quota.on_act(cycle, int'(cmd1_trace_domain), int'({cmd1_rank, cmd1_bg, cmd1_ba}));
    end
    if (cmd1_valid && cmd_e'(cmd1_type) == CMD_RFMAB) quota_rfm[cmd1_rank].push_back(cycle);
    if (cmd1_valid && (cmd_e'(cmd1_type) == CMD_REFAB || cmd_e'(cmd1_type) == CMD_REFSB)) begin
      quota_ref[cmd1_rank].push_back(cycle);
    end
  end
end

// =============================================================================
// Tests
// =============================================================================
class quota_tests;

  int unsigned quota [NUM_DOMAINS];
  int unsigned phase [NUM_DOMAINS];
  int unsigned rot_len;
  int unsigned period;
  int unsigned quiet;
  int unsigned cap;

  function void quota_defaults();
    rot_len = PRD_ROT_RESET;
    period  = 682;
    quiet   = 32;
    cap     = 5;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      quota[d] = 1;
      phase[d] = d % PRD_ROT_RESET;
    end
  endfunction

  // Every domain in every period: rotation length 1, all phases 0. Sixteen
  // quotas of 1 need a cap of 16, which stays below a threshold of 255.
  function void quota_flat(int unsigned act_cap);
    quota_defaults();
    rot_len = 1;
    cap = act_cap;
    for (int d = 0; d < NUM_DOMAINS; d++) phase[d] = 0;
  endfunction

  // Quota registers, written before the common setup applies them
  task quota_program();
    csr_write(REG_PRD_ROT, 32'(rot_len));
    quota_quota.set_rot_len(rot_len);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      csr_write(dom_reg(d, 'h10), {13'd0, 3'(phase[d]), 8'd0, 8'(quota[d])});
      quota_quota.set_domain(d, quota[d], phase[d]);
    end
    quota_quota.period  = longint'(period);
    quota_quota.act_cap = cap;
    quota_quota.quiet   = quiet;
    cfg_prd_period = 32'(period);
    cfg_prd_cfg    = {16'd0, 8'(cap), 8'(quiet)};
  endtask

  task quota_start(bit periodic_mode, bit first_run);
    if (first_run) begin
      power_on();
    end else begin
      controller_reset(6);
      rst_n <= 1'b1;
      clocks(2);
    end
    cfg_refresh  = 1;
    cfg_periodic = periodic_mode;
    quota_program();
    quota_quota.apply(cycle, periodic_mode);
    dut_setup();
  endtask

  function longint signed quota_origin();
    return enable_cycle + GRID_OFFSET;
  endfunction

  function void quota_model_verdict(string name);
    $display("%s: quota model judged %0d ACTs, %0d errors", name, quota_quota.acts_checked,
             quota_quota.errors);
    if (quota_quota.errors != 0) test_error({name, ": ", quota_quota.messages[0]});
  endfunction

  // ACTs of a domain to a bank in a rank period
  function int unsigned quota_count(int domain, int unsigned bank, longint signed index,
                                  longint signed from, longint signed last_cycle);
    int unsigned count;
    count = 0;
    foreach (iso_acts[i]) begin
      if (iso_acts[i].cycle < from || iso_acts[i].cycle > last_cycle) continue;
      if (iso_acts[i].domain != domain || iso_acts[i].bank != bank) continue;
      if (quota_quota.index_of(int'(bank) / BANKS_PER_RANK, iso_acts[i].cycle) == index) count++;
    end
    return count;
  endfunction

  function void quota_clear_records();
    iso_acts.delete();
    for (int r = 0; r < NUM_RANKS; r++) begin
      quota_rfm[r].delete();
      quota_ref[r].delete();
    end
  endfunction

  task quota_expect_status_clear(string name);
    logic [31:0] status;
    csr_read(REG_STATUS, status);
    check(!status[PRD_STATUS_OVER], $sformatf("%s: STATUS.QUOTA_OVER set by a legal setting",
                                                name));
  endtask

  // ---------------------------------------------------------------------------
  // quota_spy: another domain's ACTs to the spy's bank do not move the spy's
  // ---------------------------------------------------------------------------
  // Spy domain 0 (quota 2) and victim domain 4 (quota 5) share phase 0 and
  // bank 14. The spy keeps a backlog of row misses to the bank. In each of its
  // periods, once the spy has taken its quota, the victim activates the bank
  // 0, 1, 2 or 5 times. The spy's ACT cycles, taken from the grid origin of
  // each run, must be the same in every run, and each side gets exactly its
  // own quota.
  task quota_spy_run(int unsigned victim_acts, int unsigned length, bit first_run,
                   output longint spy_cycles[$]);
    localparam int SPY = 0;
    localparam int VICTIM = 4;
    localparam int BANK = 14;
    longint signed origin;
    longint signed done_index;
    longint signed triggered [$];
    int unsigned   victim_row;

    quota_defaults();
    cap = 10;
    quota[SPY] = 2;
    quota[VICTIM] = 5;
    quota_clear_records();
    quota_start(1, first_run);
    origin = quota_origin();
    fabric.master[SPY].rd_limit = 4;
    for (int i = 0; i < 80; i++) begin
      fabric.master[SPY].add(0, make_addr(0, 3, 2, 1000 + i, 0), 1, 6, BURST_INCR, i % 4);
    end
    done_index = -1;
    victim_row = 5000;
    test_phase = $sformatf("spy run with %0d victim ACTs", victim_acts);
    while (cycle < origin + length - period) begin
      longint signed index;
      @(posedge clk);
      index = quota_quota.index_of(0, cycle);
      if (index == done_index) continue;
      if (quota_count(SPY, BANK, index, origin, cycle) < quota[SPY]) continue;
      done_index = index;
      triggered.push_back(index);
      clocks(100);
      for (int k = 0; k < int'(victim_acts); k++) begin
        fabric.master[VICTIM].add(0, make_addr(0, 3, 2, victim_row, 0), 1, 6, BURST_INCR, 64 + k);
        victim_row++;
      end
    end
    wait_cycle(origin + length);
    fabric.master[SPY].flush();
    wait_quiet();

    spy_cycles.delete();
    foreach (iso_acts[i]) begin
      if (iso_acts[i].cycle >= origin + length) break;
      if (iso_acts[i].domain == SPY && iso_acts[i].bank == BANK) begin
        spy_cycles.push_back(iso_acts[i].cycle - origin);
      end
    end
    check(triggered.size() >= 3, $sformatf("the spy reached its quota in only %0d periods",
                                           triggered.size()));
    foreach (triggered[i]) begin
      int unsigned spy;
      int unsigned victim;
      spy    = quota_count(SPY, BANK, triggered[i], origin, origin + length);
      victim = quota_count(VICTIM, BANK, triggered[i], origin, origin + length);
      check(spy == quota[SPY], $sformatf(
            "run with %0d victim ACTs, period %0d: expected %0d spy ACTs, seen %0d", victim_acts,
            triggered[i], quota[SPY], spy));
      check(victim == victim_acts, $sformatf(
            "run with %0d victim ACTs, period %0d: expected %0d victim ACTs, seen %0d",
            victim_acts, triggered[i], victim_acts, victim));
    end
    for (longint signed index = 1; index < quota_quota.index_of(0, origin + length); index++) begin
      int unsigned spy;
      bit          own;
      spy = quota_count(SPY, BANK, index, origin, origin + length);
      own = quota_quota.phase_of(0, index) == int'(phase[SPY]);
      check(own || spy == 0, $sformatf("spy activated in period %0d, which is not its phase",
                                       index));
      check(!own || spy == quota[SPY], $sformatf(
            "run with %0d victim ACTs, spy period %0d: expected its quota of %0d ACTs, seen %0d",
            victim_acts, index, quota[SPY], spy));
    end
    $display("quota_spy: %0d victim ACTs per period, %0d spy ACTs, the first at origin + %0d",
             victim_acts, spy_cycles.size(), (spy_cycles.size() != 0) ? spy_cycles[0] : -1);
    quota_expect_status_clear("quota_spy");
  endtask

  task t_quota_spy();
    int unsigned counts [4] = '{0, 1, 2, 5};
    longint      base   [$];
    int unsigned length;

    watchdog_limit = 200000;
    length = 20 * 682;
    foreach (counts[n]) begin
      longint seen [$];
      quota_spy_run(counts[n], length, n == 0, seen);
      if (n == 0) begin
        base = seen;
        check(base.size() != 0, "the spy never activated");
        continue;
      end
      for (int i = 0; i < base.size() || i < seen.size(); i++) begin
        if (i >= base.size() || i >= seen.size() || base[i] != seen[i]) begin
          test_error($sformatf(
                     "spy ACT %0d with %0d victim ACTs per period: expected origin + %0d as with none, seen origin + %0d",
                     i, counts[n], (i < base.size()) ? base[i] : -1,
                     (i < seen.size()) ? seen[i] : -1));
          break;
        end
      end
    end
    quota_model_verdict("quota_spy");
  endtask

  // ---------------------------------------------------------------------------
  // quota_lockout: a domain that spends its quota leaves the others theirs
  // ---------------------------------------------------------------------------
  // Domains 0 (quota 3) and 4 (quota 2) share phase 0 and bank 9 and both
  // keep a backlog of row misses there. Domains 8 and 12 move to phases 1 and
  // 2, so phase 0 holds exactly the cap of 5. Domain 0 presents first. In
  // every phase-0 period after the first, each gets exactly its own quota.
  task t_quota_lockout();
    localparam int FIRST = 0;
    localparam int OTHER = 4;
    localparam int BANK = 9;
    longint signed origin;
    int unsigned   length;
    int unsigned   periods;

    watchdog_limit = 100000;
    length = 24 * 682;
    quota_defaults();
    quota[FIRST] = 3;
    quota[OTHER] = 2;
    phase[8] = 1;
    phase[12] = 2;
    quota_start(1, 1);
    origin = quota_origin();
    fabric.master[FIRST].rd_limit = 6;
    fabric.master[OTHER].rd_limit = 6;
    for (int i = 0; i < 80; i++) begin
      fabric.master[FIRST].add(0, make_addr(0, 2, 1, 2000 + i, 0), 1, 6, BURST_INCR, i % 4);
      fabric.master[OTHER].add(0, make_addr(0, 2, 1, 7000 + i, 3), 1, 6, BURST_INCR, 64 + i % 4);
    end
    fabric.master[OTHER].rd_hold_until = cycle + 200;
    test_phase = "lock-out periods";
    wait_cycle(origin + length);
    fabric.master[FIRST].flush();
    fabric.master[OTHER].flush();
    wait_quiet();

    periods = 0;
    for (longint signed index = 2; index < quota_quota.index_of(0, origin + length); index++) begin
      int unsigned first;
      int unsigned other;
      if (quota_quota.phase_of(0, index) != 0) continue;
      first = quota_count(FIRST, BANK, index, origin, origin + length);
      other = quota_count(OTHER, BANK, index, origin, origin + length);
      $display("quota_lockout: period %0d, domain %0d %0d ACTs, domain %0d %0d ACTs", index, FIRST,
               first, OTHER, other);
      check(first == quota[FIRST] && other == quota[OTHER], $sformatf(
            "period %0d: expected %0d and %0d ACTs, seen %0d and %0d", index, quota[FIRST],
            quota[OTHER], first, other));
      periods++;
    end
    check(periods >= 3, $sformatf("only %0d phase-0 periods were judged", periods));
    quota_expect_status_clear("quota_lockout");
    quota_model_verdict("quota_lockout");
  endtask

  // ---------------------------------------------------------------------------
  // quota_determinism: periodic RFM cycles with quotas set
  // ---------------------------------------------------------------------------
  // Run 0 has random traffic of domains 1 to 3, run 1 adds domain 5
  // hammering one row, run 2 adds an ALERT on each rank, and run 3 has only
  // single reads whose ACTs are placed from four cycles before to three
  // cycles after the ACT stop of a rank-0 quiet window. Every run must give
  // the RFMab and REF cycles of run 0, taken from its own grid origin, and
  // those of the grid. No ACT reaches a rank inside its quiet window.
  function void quota_list(int rank, longint signed origin, longint signed length, bit want_ref,
                         output longint q[$]);
    q.delete();
    if (want_ref) begin
      foreach (quota_ref[rank][i]) begin
        if (quota_ref[rank][i] >= origin && quota_ref[rank][i] < origin + length)
          q.push_back(quota_ref[rank][i] - origin);
      end
    end else begin
      foreach (quota_rfm[rank][i]) begin
        if (quota_rfm[rank][i] >= origin && quota_rfm[rank][i] < origin + length)
          q.push_back(quota_rfm[rank][i] - origin);
      end
    end
  endfunction

  function void quota_same(string what, longint a[$], longint b[$]);
    for (int i = 0; i < a.size() || i < b.size(); i++) begin
      if (i >= a.size() || i >= b.size() || a[i] != b[i]) begin
        test_error($sformatf("%s %0d: expected origin + %0d as in run 0, seen origin + %0d", what,
                             i, (i < a.size()) ? a[i] : -1, (i < b.size()) ? b[i] : -1));
        return;
      end
    end
  endfunction

  // No ACT to a rank between the start of a quiet window and its slot
  function void quota_check_quiet(longint signed origin, longint signed length, string what);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      longint slots[$];
      for (longint signed k = 0; quota_quota.slot(rank, k) < origin + length; k++) begin
        slots.push_back(quota_quota.slot(rank, k));
      end
      foreach (slots[s]) begin
        foreach (iso_acts[i]) begin
          if (iso_acts[i].bank / BANKS_PER_RANK != rank) continue;
          if (iso_acts[i].cycle > slots[s] - longint'(quiet) && iso_acts[i].cycle <= slots[s]) begin
            test_error($sformatf("%s: ACT to rank %0d in cycle %0d, inside the quiet window of the slot in cycle %0d",
                                 what, rank, iso_acts[i].cycle, slots[s]));
            return;
          end
        end
      end
    end
  endfunction

  task quota_background(int first, int count, int unsigned bursts);
    for (int d = first; d < first + count; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.write_pct = 40;
      t.max_gap = 40;
      t.long_pct = 2;
      fabric.master[d].gen_random(bursts, t);
    end
  endtask

  task t_quota_determinism();
    longint        base_rfm [NUM_RANKS] [$];
    longint        base_ref [NUM_RANKS] [$];
    longint signed length;
    int            placed   [int];

    watchdog_limit = 300000;
    length = 8 * 1365;
    for (int run = 0; run < 4; run++) begin
      longint signed origin;
      int unsigned   alerts;

      quota_flat(16);
      quota_clear_records();
      quota_start(1, run == 0);
      origin = quota_origin();
      alerts = u_dram.alert_count();
      test_phase = $sformatf("determinism run %0d", run);
      if (run < 3) quota_background(1, 3, 300);
      if (run == 1) begin
        addr_t rows[$];
        rows.push_back(make_addr(0, 1, 1, 901, 0));
        fabric.master[5].rd_limit = 1;
        fabric.master[5].gen_hammer(rows, 2000, 80);
      end
      if (run == 2) begin
        fork
          begin
            wait_cycle(origin + 2000);
            perf_raise_alert(0, 1);
            wait_cycle(origin + 5000);
            perf_raise_alert(1, 1);
          end
        join_none
      end
      if (run == 3) begin
        longint signed latency;
        longint signed from;
        int            index;
        iso_tests      helper;
        helper = new();

        // Request to ACT latency, in the middle of a period
        wait_cycle(quota_quota.slot(0, 1) + 300);
        from = cycle;
        helper.iso_read_at(cycle, 1, make_addr(0, 5, 0, 77, 0), 20);
        helper.iso_wait_act(5 << 2, 16'd77, from, 200, index);
        check(index >= 0, "calibration read never activated");
        latency = (index >= 0) ? iso_acts[index].cycle - from : 10;
        for (int j = -6; j <= 3; j++) begin
          longint signed stop;
          int unsigned   bg;
          bg = (j + 6) % NUM_BG;
          stop = quota_quota.slot(0, longint'(j + 9)) - longint'(quiet);
          helper.iso_read_at(stop + j - latency, 1, make_addr(0, bg, 2, 300 + j + 6, 0), 20);
          helper.iso_wait_act((bg << 2) | 2, 16'(300 + j + 6), stop - 20, 400, index);
          if (index >= 0) begin
            $display("quota_determinism: target ACT stop %s %0d, ACT at stop %s %0d",
                     (j < 0) ? "-" : "+", (j < 0) ? -j : j,
                     (iso_acts[index].cycle < stop) ? "-" : "+",
                     (iso_acts[index].cycle < stop) ? stop - iso_acts[index].cycle :
                     iso_acts[index].cycle - stop);
            placed[int'(iso_acts[index].cycle - stop)] = 1;
          end
        end
        for (int j = -4; j < 0; j++) begin
          check(placed.exists(j), $sformatf("no ACT could be placed %0d cycles before the ACT stop",
                                            -j));
        end
      end
      wait_cycle(origin + length);
      for (int d = 0; d < NUM_DOMAINS; d++) fabric.master[d].flush();
      wait_quiet();
      if (run != 2) begin
        check(u_dram.alert_count() == alerts, $sformatf("run %0d: expected no ALERT, seen %0d",
                                                       run, u_dram.alert_count() - alerts));
      end
      quota_check_quiet(origin, length - 200, $sformatf("run %0d", run));

      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        longint rfm_q [$];
        longint ref_q [$];
        quota_list(rank, origin, length, 0, rfm_q);
        quota_list(rank, origin, length, 1, ref_q);
        $display("quota_determinism: run %0d rank %0d, %0d RFMab, first at origin + %0d, %0d REF",
                 run, rank, rfm_q.size(), (rfm_q.size() != 0) ? rfm_q[0] : -1, ref_q.size());
        if (run == 0) begin
          base_rfm[rank] = rfm_q;
          base_ref[rank] = ref_q;
          foreach (rfm_q[k]) begin
            check(rfm_q[k] == quota_quota.slot(rank, k) - origin, $sformatf(
                  "rank %0d RFMab %0d: expected on the grid at origin + %0d, seen origin + %0d",
                  rank, k, quota_quota.slot(rank, k) - origin, rfm_q[k]));
          end
          check(rfm_q.size() >= 10, $sformatf("rank %0d: only %0d RFMab in run 0", rank,
                                              rfm_q.size()));
        end else begin
          quota_same($sformatf("run %0d rank %0d RFMab", run, rank), base_rfm[rank], rfm_q);
          quota_same($sformatf("run %0d rank %0d REF", run, rank), base_ref[rank], ref_q);
        end
      end
      if (run == 2) begin
        logic [31:0] status;
        csr_read(REG_STATUS, status);
        check(status[PRD_STATUS_ALERT], "run 2: STATUS.ALERT_PERIODIC not set");
        csr_write(REG_STATUS, 32'(1) << PRD_STATUS_ALERT);
      end
      quota_expect_status_clear("quota_determinism");
    end
    quota_model_verdict("quota_determinism");
  endtask

  // ---------------------------------------------------------------------------
  // Grid and episode checks of the switch tests
  // ---------------------------------------------------------------------------
  // Scheduled commands of both ranks from cycle from on: RFMab slots every
  // period and REFab slots every tREFI. A command whose slot falls inside the
  // tRFM or tRFC1 of the rank's previous scheduled command issues when that
  // ends, and rank 1 follows rank 0 by one cycle when both fall in one cycle
  // (Refresh, RFM and ALERT Back-Off, 6.1).
  function void quota_grid(int rank, longint signed origin, longint signed from,
                           longint signed last_cycle, output longint rfm_q[$],
                           output longint ref_q[$]);
    longint signed rfm_slot;
    longint signed ref_slot;
    longint signed busy;
    longint signed refi;
    int            t_rfc;
    refi     = longint'(cfg_timing.t_refi);
    t_rfc    = (int'(cfg_timing.t_rfc1) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
    rfm_slot = quota_quota.slot(rank, 0);
    ref_slot = origin + refi / 8 + ((rank == 0) ? 0 : refi / 2) + 4;
    busy     = -1;
    rfm_q.delete();
    ref_q.delete();
    while (rfm_slot - longint'(quiet) < from) rfm_slot += longint'(period);
    while (ref_slot - longint'(quiet) < from) ref_slot += refi;
    while (1) begin
      bit            take_ref;
      longint signed at;
      take_ref = ref_slot < rfm_slot;
      at = take_ref ? ref_slot : rfm_slot;
      if (busy > at) at = busy;
      if (at > last_cycle) break;
      if (take_ref) begin
        ref_q.push_back(at);
        busy = at + t_rfc;
        ref_slot += refi;
      end else begin
        rfm_q.push_back(at);
        busy = at + model.rfm_cycles;
        rfm_slot += longint'(period);
      end
    end
  endfunction

  function bit quota_has(longint q[$], longint value);
    foreach (q[i]) if (q[i] == value) return 1;
    return 0;
  endfunction

  // Compares the scheduled commands seen in [from, last_cycle] with the grid
  // and returns how many were compared
  function int quota_check_grid(string name, longint signed origin, longint signed from,
                                longint signed last_cycle);
    longint rank0_rfm [$];
    longint rank0_ref [$];
    int     checked;
    checked = 0;
    quota_grid(0, origin, from, last_cycle + 400, rank0_rfm, rank0_ref);
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint want_rfm [$];
      longint want_ref [$];
      longint seen_rfm [$];
      longint seen_ref [$];
      quota_grid(r, origin, from, last_cycle, want_rfm, want_ref);
      if (r == 1) begin
        foreach (want_rfm[i]) begin
          if (quota_has(rank0_rfm, want_rfm[i]) || quota_has(rank0_ref, want_rfm[i])) want_rfm[i]++;
        end
        foreach (want_ref[i]) begin
          if (quota_has(rank0_rfm, want_ref[i]) || quota_has(rank0_ref, want_ref[i])) want_ref[i]++;
        end
      end
      foreach (quota_rfm[r][i]) begin
        if (quota_rfm[r][i] >= from && quota_rfm[r][i] <= last_cycle)
          seen_rfm.push_back(quota_rfm[r][i]);
      end
      foreach (quota_ref[r][i]) begin
        if (quota_ref[r][i] >= from && quota_ref[r][i] <= last_cycle)
          seen_ref.push_back(quota_ref[r][i]);
      end
      for (int i = 0; i < want_rfm.size() || i < seen_rfm.size(); i++) begin
        if (i >= want_rfm.size() || i >= seen_rfm.size() || want_rfm[i] != seen_rfm[i]) begin
          test_error($sformatf("%s: rank %0d RFMab %0d from cycle %0d: expected cycle %0d, seen %0d",
                               name, r, i, from, (i < want_rfm.size()) ? want_rfm[i] : -1,
                               (i < seen_rfm.size()) ? seen_rfm[i] : -1));
          break;
        end
        checked++;
      end
      for (int i = 0; i < want_ref.size() || i < seen_ref.size(); i++) begin
        if (i >= want_ref.size() || i >= seen_ref.size() || want_ref[i] != seen_ref[i]) begin
          test_error($sformatf("%s: rank %0d REFab %0d from cycle %0d: expected cycle %0d, seen %0d",
                               name, r, i, from, (i < want_ref.size()) ? want_ref[i] : -1,
                               (i < seen_ref.size()) ? seen_ref[i] : -1));
          break;
        end
        checked++;
      end
    end
    return checked;
  endfunction

  // A periodic hold in force at the switch to demand mode becomes a demand
  // episode with its charged domain (6.4). Its stall cycles run from f + 3 + B
  // to the end check e of its RFMs (3.3), and its RFMs after the switch count
  // as demand RFMs. These checks stand beside the reference model, which
  // compares every counter first, and STALL is cleared after them.
  task quota_hold_counters(string name, longint signed switch_cycle);
    longint signed   f;
    longint signed   e;
    longint signed   first;
    int              charged;
    int              stop;
    int              rfms;
    longint unsigned value;
    longint signed   setup;
    longint signed   rfm_q [$];

    check_counters();
    f       = quota_falls[$];
    stop    = int'(cfg_abo[5:0]);
    charged = model.episodes[model.episodes.size() - 1].charged;
    for (int r = 0; r < NUM_RANKS; r++) begin
      foreach (quota_rfm[r][i]) begin
        if (quota_rfm[r][i] > switch_cycle) rfm_q.push_back(quota_rfm[r][i]);
      end
    end
    rfm_q.sort();
    first = (rfm_q.size() != 0) ? rfm_q[0] : switch_cycle;
    e     = first + model.rfm_cycles + model.abo_settle + 1;
    rfms  = 0;
    foreach (rfm_q[i]) begin
      if (rfm_q[i] > e + 2) break;
      rfms++;
      e = rfm_q[i] + model.rfm_cycles + model.abo_settle + 1;
    end
    $display("%s: ALERT_n fell %0d, first RFMab after the switch %0d, end check %0d, charged domain %0d",
             name, f, first, e, charged);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      longint unsigned want;
      want = (d == charged) ? longint'(e - f - 2 - stop) : 0;
      counter_read(cnt_reg(d, CNT_STALL), value, setup);
      check(value == want, $sformatf("%s: STALL[%0d] expected %0d (cycles %0d to %0d), seen %0d",
                                     name, d, want, f + 3 + stop, e, value));
      counter_read(cnt_reg(d, CNT_RFM), value, setup);
      want = (d == charged) ? longint'(rfms) : 0;
      check(value == want, $sformatf("%s: RFM[%0d] expected %0d, seen %0d", name, d, want, value));
    end
    counter_read(gcnt_reg(GCNT_EPISODE), value, setup);
    check(value == 1, $sformatf("%s: EPISODE expected 1, seen %0d", name, value));
    for (int d = 0; d < NUM_DOMAINS; d++) counter_clear(d, CNT_STALL);
  endtask

  // ---------------------------------------------------------------------------
  // quota_switch_p2d, quota_switch_d2p: mode switches with ALERT pending
  // ---------------------------------------------------------------------------
  // The period is 600, so the boundary at origin + 1365 falls 162 cycles after
  // a rank-0 slot and 138 cycles before a rank-1 slot. Periodic to demand: an
  // ALERT raised on rank 0 30 cycles before the boundary is held by periodic
  // rules, and once demand mode takes effect the first RFMab must follow the
  // boundary within 63 cycles. The hold then runs as a demand episode, whose
  // stall cycles are checked against the episode timeline. Demand to
  // periodic: an ALERT 10 cycles before the boundary is served as a demand
  // episode (the DRAM model checks its 63 cycles), the rank-1 slot inside that
  // episode's tRFM issues late and sets PRD_LATE, and every later RFMab and
  // REFab is on the grid, collisions of a rank's scheduled commands included.
  task t_quota_switch(bit to_demand);
    string         name;
    longint signed origin;
    longint signed boundary;
    longint signed applied;
    longint signed first;
    logic [31:0]   status;

    name = to_demand ? "quota_switch_p2d" : "quota_switch_d2p";
    watchdog_limit = 100000;
    quota_flat(16);
    period = 600;
    quota_clear_records();
    quota_start(to_demand, 1);
    origin = quota_origin();
    boundary = origin + 1365;
    quota_background(1, 3, 150);
    wait_cycle(origin + 200);

    fork
      begin
        wait_cycle(boundary - (to_demand ? 30 : 10));
        @(negedge clk);
        perf_raise_alert(0, to_demand);
      end
    join_none
    test_phase = "mode switch";
    cfg_periodic = !to_demand;
    csr_write(REG_MODE, {31'd0, cfg_periodic});
    quota_quota.apply(boundary, cfg_periodic);
    model.set_mode(cfg_periodic, boundary + 1);
    apply_and_wait(applied);
    check(applied == boundary, $sformatf("%s: apply expected at %0d, predicted %0d", name, boundary,
                                         applied));
    wait_cycle(boundary + 3000);
    wait_quiet();

    first = -1;
    foreach (quota_rfm[0][i]) begin
      if (quota_rfm[0][i] >= boundary - 10) begin
        first = quota_rfm[0][i];
        break;
      end
    end
    $display("%s: ALERT raised at boundary - %0d, first rank-0 RFMab at boundary + %0d", name,
             to_demand ? 30 : 10, first - boundary);
    check(first >= 0, $sformatf("%s: no RFMab after the ALERT", name));
    csr_read(REG_STATUS, status);
    if (to_demand) begin
      check(first >= 0 && first <= boundary + PRD_ALERT_BOUND, $sformatf(
            "%s: first RFMab after demand mode took effect in cycle %0d: expected by %0d, seen %0d",
            name, boundary, boundary + PRD_ALERT_BOUND, first));
      check(status[PRD_STATUS_ALERT], $sformatf("%s: STATUS.ALERT_PERIODIC not set", name));
      check(!status[PRD_STATUS_PERIODIC], $sformatf("%s: still in periodic mode", name));
      quota_hold_counters(name, boundary);
    end else begin
      int checked;
      check(status[PRD_STATUS_LATE], $sformatf(
            "%s: STATUS.PRD_LATE not set although the rank-1 slot in cycle %0d fell in the episode",
            name, quota_quota.slot(1, 2)));
      check(status[PRD_STATUS_PERIODIC], $sformatf("%s: not in periodic mode", name));
      checked = quota_check_grid(name, origin, boundary + 400, cycle - 130);
      $display("%s: %0d scheduled commands checked against the grid", name, checked);
      check(checked >= 20, $sformatf("%s: only %0d scheduled commands checked", name, checked));
    end
    csr_write(REG_STATUS, 32'h3);
    quota_expect_status_clear(name);
  endtask

  // ---------------------------------------------------------------------------
  // quota_mode_traffic: mode changes and a quota change under traffic
  // ---------------------------------------------------------------------------
  // Random traffic of domains 0 to 3 runs across six boundaries. The mode
  // alternates at each, and in periodic mode domains 1 and 2 get quotas of 3
  // and 2 (19 of the cap of 20). At the end domain 3 gets a quota of 10,
  // which exceeds the cap and must set STATUS.QUOTA_OVER.
  task t_quota_mode_traffic();
    longint signed applied;
    logic [31:0]   status;

    watchdog_limit = 200000;
    quota_flat(20);
    quota_clear_records();
    quota_start(0, 1);
    fabric.set_backpressure(10, 90);
    quota_background(0, 4, 400);
    for (int step = 0; step < 6; step++) begin
      longint signed boundary;
      clocks(300);
      boundary = next_boundary();
      if (boundary - cycle < 40) boundary += longint'(cfg_timing.t_refi);
      test_phase = $sformatf("mode change %0d", step);
      cfg_periodic = !cfg_periodic;
      csr_write(REG_MODE, {31'd0, cfg_periodic});
      if (step == 3) begin
        quota[1] = 3;
        quota[2] = 2;
        for (int d = 1; d < 3; d++) begin
          csr_write(dom_reg(d, 'h10), {13'd0, 3'(phase[d]), 8'd0, 8'(quota[d])});
          quota_quota.set_domain(d, quota[d], phase[d]);
        end
      end
      while (cycle < boundary - 30) @(posedge clk);
      quota_quota.apply(boundary, cfg_periodic);
      model.set_mode(cfg_periodic, boundary + 1);
      apply_and_wait(applied);
      check(applied == boundary, $sformatf("mode change %0d: apply expected at %0d, predicted %0d",
                                           step, boundary, applied));
    end
    wait_quiet();
    quota_expect_status_clear("quota_mode_traffic");

    quota[3] = 10;
    cfg_periodic = 1;
    csr_write(REG_MODE, 32'd1);
    csr_write(dom_reg(3, 'h10), {13'd0, 3'(phase[3]), 8'd0, 8'(quota[3])});
    quota_quota.set_domain(3, quota[3], phase[3]);
    quota_quota.apply(next_boundary(), cfg_periodic);
    apply_and_wait(applied);
    clocks(4);
    csr_read(REG_STATUS, status);
    check(status[PRD_STATUS_OVER], "STATUS.QUOTA_OVER not set by quotas of 28 against a cap of 20");
    csr_write(REG_STATUS, 32'hF);
    quota_model_verdict("quota_mode_traffic");
  endtask

  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "quota_spy":          t_quota_spy();
      "quota_lockout":      t_quota_lockout();
      "quota_determinism":  t_quota_determinism();
      "quota_switch_p2d":   t_quota_switch(1);
      "quota_switch_d2p":   t_quota_switch(0);
      "quota_mode_traffic": t_quota_mode_traffic();
      default:            handled = 1'b0;
    endcase
  endtask

endclass

task automatic run_quota_test(string name, output bit handled);
  quota_tests tests;
  tests = new();
  tests.run(name, handled);
endtask
