// =============================================================================
// tb_tests_iso.svh : domain status, budget boundary and dependant tests
// =============================================================================

// =============================================================================
// Domain status rule
// =============================================================================
// A request presented in cycle n must be taken when its domain's status bit
// was clear in cycle n - 2, which covers a regulator that reacts one cycle
// late. The specification leaves open bursts longer than one beat, error
// bursts, a full write queue and an AW behind a streaming burst, so those
// are not judged. Nor is an AW whose domain took more than the margin in the
// three cycles before, because no status bit could have covered that.
bit                     iso_full_rule;
longint unsigned        iso_aw_checked;
longint unsigned        iso_ar_checked;
logic [NUM_DOMAINS-1:0] iso_wr_full_hist [2];
logic [NUM_DOMAINS-1:0] iso_rd_full_hist [2];
int unsigned            iso_recent_beats [3] [NUM_DOMAINS];
longint unsigned        iso_aw_beats;
longint unsigned        iso_wr_freed;
longint signed          iso_free_at      [$];
int unsigned            iso_w_left       [$];
bit                     iso_w_stream     [$];
bit                     iso_streaming;

initial begin
  iso_full_rule  = 0;
  iso_aw_checked = 0;
  iso_ar_checked = 0;
  iso_aw_beats   = 0;
  iso_wr_freed   = 0;
  iso_streaming  = 0;
  iso_wr_full_hist = '{'1, '1};
  iso_rd_full_hist = '{'1, '1};
end

always @(posedge clk) begin
  if (!rst_n) begin
    iso_wr_full_hist = '{'1, '1};
    iso_rd_full_hist = '{'1, '1};
    iso_aw_beats     = 0;
    iso_wr_freed     = 0;
    iso_streaming    = 0;
    iso_free_at.delete();
    iso_w_left.delete();
    iso_w_stream.delete();
    for (int k = 0; k < 3; k++) for (int d = 0; d < NUM_DOMAINS; d++) iso_recent_beats[k][d] = 0;
  end else begin
    bit   good;
    int   domain;
    int   beats;

    while (iso_free_at.size() != 0 && iso_free_at[0] <= cycle) begin
      void'(iso_free_at.pop_front());
      iso_wr_freed++;
    end

    // Judge the requests presented in this cycle
    if (iso_full_rule && axi_awvalid) begin
      domain = int'(axi_awuser);
      beats  = int'(axi_awlen) + 1;
      good   = burst_resp(axi_awaddr, axi_awlen, axi_awsize, axi_awburst,
                          model.domain_enabled[domain]) == RESP_SET_OKAY;
      if (beats == 1 && good && !iso_streaming && !iso_wr_full_hist[1][domain] &&
          iso_aw_beats - iso_wr_freed < WQ_DEPTH &&
          iso_recent_beats[0][domain] + iso_recent_beats[1][domain] +
          iso_recent_beats[2][domain] + 1 <= int'(cfg_sched[21:16])) begin
        iso_aw_checked++;
        if (!axi_awready) begin
          test_error($sformatf(
                     "AW of domain %0d held although its status bit was clear two cycles before (%0d of %0d write queue entries in use)",
                     domain,
                     iso_aw_beats - iso_wr_freed,
                     WQ_DEPTH
                     ));
        end
      end
    end
    if (iso_full_rule && axi_arvalid && !iso_rd_full_hist[1][axi_aruser]) begin
      iso_ar_checked++;
      if (!axi_arready) begin
        test_error($sformatf("AR of domain %0d held although its status bit was clear two cycles before",
                             axi_aruser));
      end
    end

    // Write entries seen from outside: an AW reserves its beats, and an entry
    // is free once its data has been launched
    iso_recent_beats[2] = iso_recent_beats[1];
    iso_recent_beats[1] = iso_recent_beats[0];
    for (int d = 0; d < NUM_DOMAINS; d++) iso_recent_beats[0][d] = 0;
    if (axi_awvalid && axi_awready) iso_recent_beats[0][axi_awuser] = int'(axi_awlen) + 1;
    if (axi_awvalid && axi_awready) begin
      domain = int'(axi_awuser);
      beats  = int'(axi_awlen) + 1;
      good   = burst_resp(axi_awaddr, axi_awlen, axi_awsize, axi_awburst,
                          model.domain_enabled[domain]) == RESP_SET_OKAY;
      if (good) iso_aw_beats += longint'(beats);
      iso_w_left.push_back(beats);
      iso_w_stream.push_back(good && (beats > int'(cfg_wr_cap[domain]) || beats > WQ_DEPTH));
      if (iso_w_stream[$]) iso_streaming = 1;
    end
    if (axi_wvalid && axi_wready && iso_w_left.size() != 0) begin
      iso_w_left[0]--;
      if (iso_w_left[0] == 0) begin
        if (iso_w_stream[0]) iso_streaming = 0;
        void'(iso_w_left.pop_front());
        void'(iso_w_stream.pop_front());
      end
    end
    if (cmd0_valid && is_write_cmd(cmd_e'(cmd0_type)) && cmd0_trace_valid) begin
      iso_free_at.push_back(cycle + longint'(cfg_timing.t_wrdata) + 1);
    end

    iso_wr_full_hist[1] = iso_wr_full_hist[0];
    iso_rd_full_hist[1] = iso_rd_full_hist[0];
    iso_wr_full_hist[0] = wr_domain_full;
    iso_rd_full_hist[0] = rd_domain_full;
  end
end

// =============================================================================
// Budget counts on the interval grid
// =============================================================================
// An ACT whose count update is still in flight at a boundary counts in the new
// interval. The update is read in the ACT's bus cycle and written back in the
// next, so the ACTs of the last ISO_IN_FLIGHT cycles before a boundary belong
// to the interval that starts there.
localparam int ISO_IN_FLIGHT = 2;

int unsigned     iso_budget_limit [NUM_DOMAINS];
int unsigned     iso_frame_acts   [NUM_DOMAINS] [NUM_BANKS];
longint signed   iso_frame;
longint unsigned iso_frame_over;

initial begin
  iso_frame      = -1;
  iso_frame_over = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    iso_budget_limit[d] = 0;
    for (int b = 0; b < NUM_BANKS; b++) iso_frame_acts[d][b] = 0;
  end
end

function automatic longint signed iso_frame_of(longint signed at);
  if (perf_grid_start < 0 || at + ISO_IN_FLIGHT < perf_grid_start) return -1;
  return (at + ISO_IN_FLIGHT - perf_grid_start) / longint'(cfg_timing.t_refi);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    iso_frame = -1;
  end else if (cmd1_valid && cmd_e'(cmd1_type) == CMD_ACT && cmd1_trace_valid) begin
    longint signed frame;
    int unsigned   domain;
    int unsigned   bank;
    frame  = iso_frame_of(cycle);
    domain = int'(cmd1_trace_domain);
    bank   = int'({cmd1_rank, cmd1_bg, cmd1_ba});
    if (frame != iso_frame) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int b = 0; b < NUM_BANKS; b++) iso_frame_acts[d][b] = 0;
      end
      iso_frame = frame;
    end
    iso_frame_acts[domain][bank]++;
    if (iso_budget_limit[domain] != 0 && iso_frame_acts[domain][bank] > iso_budget_limit[domain])
    begin
      iso_frame_over++;
      test_error($sformatf(
                 "domain %0d bank %0d: ACT %0d of interval %0d (cycles %0d..%0d) is over the budget of %0d",
                 domain,
                 bank,
                 iso_frame_acts[domain][bank],
                 frame,
                 perf_grid_start + frame * longint'(cfg_timing.t_refi) - ISO_IN_FLIGHT,
                 perf_grid_start + (frame + 1) * longint'(cfg_timing.t_refi) - ISO_IN_FLIGHT - 1,
                 iso_budget_limit[domain]
                 ));
    end
  end
end

// =============================================================================
// ACT record
// =============================================================================
typedef struct {
  longint signed cycle;
  int unsigned   domain;
  int unsigned   bank;
  logic [ROW_W-1:0] row;
} iso_act_t;

iso_act_t iso_acts[$];

always @(posedge clk) begin
  if (rst_n && cmd1_valid && cmd_e'(cmd1_type) == CMD_ACT) begin
    iso_act_t a;
    a.cycle  = cycle;
    a.domain = cmd1_trace_valid ? int'(cmd1_trace_domain) : NUM_DOMAINS;
    a.bank   = int'({cmd1_rank, cmd1_bg, cmd1_ba});
    a.row    = cmd1_row;
    iso_acts.push_back(a);
  end
end

// =============================================================================
// Tests
// =============================================================================
class iso_tests;

  // First ACT to a bank and row at or after a cycle, or -1
  function int iso_find_act(int unsigned bank, logic [ROW_W-1:0] row, longint signed from);
    foreach (iso_acts[i]) begin
      if (iso_acts[i].cycle >= from && iso_acts[i].bank == bank && iso_acts[i].row == row) return i;
    end
    return -1;
  endfunction

  function int unsigned iso_count_acts(int unsigned domain, int unsigned bank, longint signed from,
                                       longint signed last_cycle);
    int unsigned count;
    count = 0;
    foreach (iso_acts[i]) begin
      if (iso_acts[i].cycle >= from && iso_acts[i].cycle <= last_cycle &&
          iso_acts[i].domain == domain && iso_acts[i].bank == bank)
        count++;
    end
    return count;
  endfunction

  // Queue one single-beat read at the falling edge, so the fabric presents it
  // at the next rising edge whatever the order of processes at that edge
  task iso_read_at(longint signed at, int unsigned domain, addr_t addr, int unsigned id);
    while (cycle < at) @(posedge clk);
    @(negedge clk);
    fabric.master[domain].add(0, addr, 1, 6, BURST_INCR, id);
  endtask

  task iso_write_at(longint signed at, int unsigned domain, addr_t addr, int unsigned id);
    while (cycle < at) @(posedge clk);
    @(negedge clk);
    fabric.master[domain].add(1, addr, 1, 6, BURST_INCR, id);
  endtask

  task iso_wait_act(int unsigned bank, logic [ROW_W-1:0] row, longint signed from,
                    longint signed limit, output int index);
    index = iso_find_act(bank, row, from);
    while (index < 0 && cycle < from + limit) begin
      @(posedge clk);
      index = iso_find_act(bank, row, from);
    end
  endtask

  // ---------------------------------------------------------------------------
  // domain_full_rule: the traffic of domain_full with the status rule judged
  // ---------------------------------------------------------------------------
  task t_domain_full_rule();
    iso_full_rule = 1;
    t_domain_full();
    $display("domain_full_rule: %0d AW and %0d AR judged against the status rule", iso_aw_checked,
             iso_ar_checked);
    check(iso_aw_checked != 0 && iso_ar_checked != 0, "no request was judged against the status rule");
    iso_full_rule = 0;
  endtask

  // ---------------------------------------------------------------------------
  // budget_boundary: ACTs placed from three cycles before to one after a
  // boundary, with the budget exact on both sides
  // ---------------------------------------------------------------------------
  // Domain 0 has a budget of 2. For each offset j one bank gets one ACT early
  // in an interval, one ACT in cycle boundary + j and then a backlog of three
  // reads. The interval that starts at the boundary must give the bank
  // exactly two ACTs, the placed one included when it is in flight at the
  // boundary, and the last read is served in the interval after.
  task t_budget_boundary();
    localparam int BUDGET = 2;
    longint signed latency;
    longint signed from;
    int            index;
    int unsigned   placed [int];
    longint signed refi;

    cfg_refresh   = 0;
    cfg_budget[0] = 8'(BUDGET);
    cfg_rd_cap[0] = 7'd32;
    cfg_timing.t_refi = 16'd400;
    refi = 400;
    watchdog_limit = 60000;
    power_on();
    dut_setup();
    perf_budget_limit[0] = BUDGET;
    iso_budget_limit[0]  = BUDGET;

    // Latency from the falling edge of the request to its ACT on an idle bus
    test_phase = "calibration";
    clocks(20);
    from = cycle;
    iso_read_at(cycle, 2, make_addr(1, 7, 3, 50, 0), 40);
    iso_wait_act(int'({1'b1, 3'd7, 2'd3}), 16'd50, from, 200, index);
    check(index >= 0, "calibration read never activated");
    if (index < 0) return;
    latency = iso_acts[index].cycle - from;
    $display("budget_boundary: request to ACT latency %0d cycles", latency);

    for (int attempt = 0; attempt < 10; attempt++) begin
      int            j;
      int unsigned   bank;
      int unsigned   rank;
      int unsigned   bg;
      int unsigned   ba;
      longint signed start;
      longint signed boundary;
      longint signed seen;
      int unsigned   row;
      int unsigned   old_count;
      int unsigned   new_count;
      int unsigned   next_count;

      j = -3 + attempt % 5;
      if (placed.exists(j)) continue;
      rank = attempt % 2;
      bg = attempt % NUM_BG;
      ba = (attempt / 2) % BANKS_PER_BG;
      bank = (rank << 5) | (bg << 2) | ba;
      row = 100 * (attempt + 1);
      start = next_boundary();
      boundary = start + refi;
      test_phase = $sformatf("offset %0d", j);

      iso_read_at(start + 40 - latency, 0, make_addr(rank, bg, ba, row, 0), 1);
      iso_read_at(boundary + j - latency, 0, make_addr(rank, bg, ba, row + 1, 0), 2);
      iso_wait_act(bank, 16'(row + 1), start, refi + 40, index);
      seen = (index >= 0) ? iso_acts[index].cycle - boundary : 999;
      for (int k = 0; k < 3; k++) begin
        fabric.master[0].add(0, make_addr(rank, bg, ba, row + 2 + k, 0), 1, 6, BURST_INCR, 3 + k);
      end
      while (cycle < boundary + refi + 200) @(posedge clk);

      // The placed ACT counts in the new interval when it is at most
      // ISO_IN_FLIGHT cycles before the boundary
      old_count = iso_count_acts(0, bank, start - ISO_IN_FLIGHT, boundary - ISO_IN_FLIGHT - 1);
      new_count = iso_count_acts(0, bank, boundary - ISO_IN_FLIGHT,
                                 boundary + refi - ISO_IN_FLIGHT - 1);
      next_count = iso_count_acts(0, bank, boundary + refi - ISO_IN_FLIGHT, cycle);
      $display("budget_boundary: target offset %0d, ACT at offset %0d, ACTs per interval %0d, %0d, %0d",
               j, seen, old_count, new_count, next_count);
      if (index >= 0 && seen != j) latency += seen - j;
      if (seen != j) continue;
      placed[j] = 1;
      check(old_count == ((seen < -ISO_IN_FLIGHT) ? 2 : 1) && new_count == BUDGET &&
            next_count == 3 - old_count, $sformatf(
            "bank %0d, ACT at boundary %0d %s %0d: expected %0d, %0d and %0d ACTs in the intervals around it, seen %0d, %0d and %0d",
            bank, boundary, (j < 0) ? "-" : "+", (j < 0) ? -j : j,
            (seen < -ISO_IN_FLIGHT) ? 2 : 1, BUDGET, (seen < -ISO_IN_FLIGHT) ? 1 : 2, old_count,
            new_count, next_count));
    end
    for (int j = -3; j <= 1; j++) begin
      check(placed.exists(j), $sformatf("no ACT could be placed at boundary %0d", j));
    end
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // dep_write_read, dep_read_write: a throttled entry with a dependant from
  // another domain
  // ---------------------------------------------------------------------------
  // Domain 0 (budget 1) spends its ACT on bank X, then sends a request to
  // block Y of another row of X, which is throttled. Domain 1 then sends the
  // other kind of request to Y, which is linked behind it. The throttled entry
  // must activate on domain 1's budget: the ACT names domain 1, comes well
  // before the next boundary, and domain 1 is served within its bound. The
  // interval is long, so waiting for domain 0's budget would break the bound.
  task t_dependant(bit write_first);
    string         name;
    int unsigned   bank;
    addr_t         first;
    addr_t         shared;
    longint signed start;
    longint signed boundary;
    longint signed sent;
    int            index;
    int unsigned   bound;

    name = write_first ? "dep_write_read" : "dep_read_write";
    cfg_refresh   = 0;
    cfg_budget[0] = 8'd1;
    cfg_budget[1] = 8'd4;
    cfg_starve[1] = 16'd128;
    cfg_timing.t_refi = 16'd8000;
    watchdog_limit = 60000;
    power_on();
    dut_setup();
    perf_budget_limit[0] = 1;
    perf_budget_limit[1] = 4;
    iso_budget_limit[0]  = 1;
    iso_budget_limit[1]  = 4;
    bank   = int'({1'b0, 3'd2, 2'd1});
    first  = make_addr(0, 2, 1, 300, 0);
    shared = make_addr(0, 2, 1, 301, 7);
    bound  = perf_bound(1);

    // Domain 0 is at its budget, so its status bit is set, and it must
    // present its request anyway
    fabric.honour_full = 0;
    start = next_boundary();
    boundary = start + 8000;
    test_phase = "budget spent";
    iso_read_at(start + 20, 0, first, 1);
    iso_wait_act(bank, 16'd300, start, 200, index);
    check(index >= 0 && iso_acts[index].domain == 0, "domain 0 did not spend its ACT on bank X");
    clocks(40);

    test_phase = "throttled entry";
    if (write_first) begin
      fabric.master[0].add(1, shared, 1, 6, BURST_INCR, 2);
      while (perf_w_beats[0] == 0) @(posedge clk);
      clocks(20);
      fabric.master[1].add(0, shared, 1, 6, BURST_INCR, 17);
    end else begin
      fabric.master[0].add(0, shared, 1, 6, BURST_INCR, 2);
      clocks(20);
      fabric.master[1].add(1, shared, 1, 6, BURST_INCR, 17);
    end
    sent = cycle;
    iso_wait_act(bank, 16'd301, sent - 20, longint'(bound) + 200, index);
    wait_quiet(longint'(boundary - cycle) + 2000);
    index = iso_find_act(bank, 16'd301, sent - 20);

    check(index >= 0, $sformatf("%s: block Y was never activated", name));
    if (index >= 0) begin
      $display("%s: ACT of block Y in cycle %0d, %0d cycles after the dependant, trace domain %0d, next boundary %0d",
               name, iso_acts[index].cycle, iso_acts[index].cycle - sent, iso_acts[index].domain,
               boundary);
      check(iso_acts[index].domain == 1, $sformatf(
            "%s: ACT of the throttled entry: expected trace domain 1 (the dependant), seen %0d",
            name, iso_acts[index].domain));
      check(iso_acts[index].cycle < boundary, $sformatf(
            "%s: ACT of the throttled entry waited for the boundary in cycle %0d", name,
            boundary));
    end
    $display("%s: domain 1 worst %s wait %0d cycles, bound %0d", name,
             write_first ? "read" : "write", perf_worst(1, !write_first), bound);
    check(perf_worst(1, !write_first) <= longint'(bound), $sformatf(
          "%s: the dependant of domain 1: expected served within %0d cycles, seen %0d", name,
          bound, perf_worst(1, !write_first)));
    check(iso_count_acts(0, bank, start, boundary - 1) == 1, $sformatf(
          "%s: domain 0 bank %0d: expected 1 ACT in the interval, seen %0d", name, bank,
          iso_count_acts(0, bank, start, boundary - 1)));
    check(iso_count_acts(1, bank, start, boundary - 1) == 1, $sformatf(
          "%s: domain 1 bank %0d: expected 1 ACT in the interval, seen %0d", name, bank,
          iso_count_acts(1, bank, start, boundary - 1)));
  endtask

  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "domain_full_rule": t_domain_full_rule();
      "budget_boundary":  t_budget_boundary();
      "dep_write_read":   t_dependant(1);
      "dep_read_write":   t_dependant(0);
      default:            handled = 1'b0;
    endcase
  endtask

endclass

task automatic run_iso_test(string name, output bit handled);
  iso_tests tests;
  tests = new();
  tests.run(name, handled);
endtask
