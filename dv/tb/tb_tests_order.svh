// =============================================================================
// tb_tests_order.svh : ordering, budget edge and isolation defects
// =============================================================================

// =============================================================================
// Watched pair
// =============================================================================
// order_held_write watches domain 0 in one bank. A read arrives at its AR
// handshake and the write at its W beat. Each ACT of the pair is classed by
// the age of the reads of its row against the write, and the refreshes of
// the bank's rank are kept for the time they block it.
typedef struct {
  longint signed    arrival;
  logic [ROW_W-1:0] row;
  bit               served;
} order_read_t;

bit               order_watch;
bit               order_write_armed;
int unsigned      order_bank;
logic [ROW_W-1:0] order_write_row;
longint signed    order_write_arrival;
longint signed    order_write_done;
longint signed    order_restart;
longint signed    order_first_younger;
int unsigned      order_acts_older;
int unsigned      order_acts_younger;
order_read_t      order_reads      [$];
longint signed    order_refreshes  [$];
longint signed    order_aw_taken   [NUM_DOMAINS];
longint unsigned  order_aw_count   [NUM_DOMAINS];

function automatic void order_clear();
  order_watch         = 0;
  order_write_armed   = 0;
  order_write_arrival = -1;
  order_write_done    = -1;
  order_restart       = -1;
  order_first_younger = -1;
  order_acts_older    = 0;
  order_acts_younger  = 0;
  order_reads.delete();
  order_refreshes.delete();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    order_aw_taken[d] = -1;
    order_aw_count[d] = 0;
  end
endfunction

initial order_clear();

// An ACT of the pair already counted in the interval of the write's arrival
function automatic bit order_pair_spent(longint signed at);
  for (int i = iso_acts.size() - 1; i >= 0; i--) begin
    if (iso_frame_of(iso_acts[i].cycle) != iso_frame_of(at)) break;
    if (iso_acts[i].domain == 0 && iso_acts[i].bank == order_bank) return 1;
  end
  return 0;
endfunction

function automatic bit order_older_read(logic [ROW_W-1:0] row);
  foreach (order_reads[i]) begin
    if (!order_reads[i].served && order_reads[i].row == row &&
        order_reads[i].arrival < order_write_arrival)
      return 1;
  end
  return 0;
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    if (axi_awvalid && axi_awready) begin
      order_aw_taken[axi_awuser] = cycle;
      order_aw_count[axi_awuser]++;
    end
  end
  if (rst_n && order_watch) begin
    int unsigned rank;
    rank = order_bank >> 5;

    // Arrivals
    if (axi_arvalid && axi_arready && axi_aruser == 0 &&
        perf_addr_bank(axi_araddr) == order_bank) begin
      order_read_t r;
      r.arrival = cycle;
      r.row     = axi_araddr[ROW_SHIFT +: ROW_W];
      r.served  = 0;
      order_reads.push_back(r);
    end
    if (order_write_armed && order_write_arrival < 0 && axi_wvalid && axi_wready) begin
      order_write_arrival = cycle;
      // A throttle that holds the write on arrival was caused by an older read
      if (order_pair_spent(cycle)) order_restart = model.boundary_after(cycle + ISO_IN_FLIGHT);
    end

    // ACTs of the pair
    if (cmd1_valid && cmd_e'(cmd1_type) == CMD_ACT && cmd1_trace_valid &&
        cmd1_trace_domain == 0 && int'({cmd1_rank, cmd1_bg, cmd1_ba}) == order_bank &&
        order_write_arrival >= 0 && order_write_done < 0 && cmd1_row != order_write_row) begin
      if (order_older_read(cmd1_row)) begin
        order_acts_older++;
        order_restart = model.boundary_after(cycle + ISO_IN_FLIGHT);
      end else begin
        order_acts_younger++;
        if (order_first_younger < 0) order_first_younger = cycle;
      end
    end
    if (cmd1_valid && (cmd_e'(cmd1_type) == CMD_REFAB || cmd_e'(cmd1_type) == CMD_REFSB) &&
        cmd1_rank == rank[0]) begin
      order_refreshes.push_back(cycle);
    end

    // Column commands of the pair
    if (cmd0_valid && is_col_cmd(cmd_e'(cmd0_type)) && cmd0_trace_valid &&
        cmd0_trace_domain == 0 && int'({cmd0_rank, cmd0_bg, cmd0_ba}) == order_bank) begin
      logic [ROW_W-1:0] row;
      row = model.open_row[order_bank];
      if (is_write_cmd(cmd_e'(cmd0_type))) begin
        if (row == order_write_row && order_write_done < 0) order_write_done = cycle;
      end else begin
        foreach (order_reads[i]) begin
          if (!order_reads[i].served && order_reads[i].row == row) begin
            order_reads[i].served = 1;
            break;
          end
        end
      end
    end
  end
end

// Cycles in which a refresh of the rank can hold the bank, counted back
// from the REF as the shared-ID test does
function automatic int unsigned order_refresh_hold();
  return PERF_HOLD_CYCLES + 2 + perf_cycles_of(cfg_timing.t_cwl + NCK_PER_CYCLE + cfg_timing.t_wr)
      + perf_cycles_of(cfg_timing.t_rp) + 1 + perf_cycles_of(cfg_timing.t_rfc1);
endfunction

// Wait of the write as Scheduler 7.2 counts it, with one change. A throttle
// restarts the wait only when an older read of the pair spent the interval's
// budget, because a domain's younger requests must not keep an older one out.
function automatic longint signed order_write_wait(longint signed now);
  longint signed start;
  longint signed blocked;
  start = (order_restart > order_write_arrival) ? order_restart : order_write_arrival;
  blocked = 0;
  foreach (order_refreshes[i]) begin
    if (order_refreshes[i] + perf_cycles_of(cfg_timing.t_rfc1) >= start &&
        order_refreshes[i] <= now)
      blocked += order_refresh_hold();
  end
  return now - start - blocked;
endfunction

// The write attacker ignores its status bits, as throttled_writes does
task automatic order_status_ignored(bit ignored);
  if (ignored) force wr_domain_full = '0;
  else release wr_domain_full;
endtask

// Attacker writes taken on W and not yet written, sampled every cycle
bit              attack_sampling;
longint unsigned attack_queued_sum;
longint unsigned attack_queued_min;
longint unsigned attack_queued_cycles;

always @(posedge clk) begin
  if (rst_n && attack_sampling) begin
    longint unsigned queued;
    queued = perf_w_beats[0] - perf_wr_cols[0];
    attack_queued_sum += queued;
    if (attack_queued_cycles == 0 || queued < attack_queued_min) attack_queued_min = queued;
    attack_queued_cycles++;
  end
end

// Maintenance in one window, for the burst-attacker spread
longint unsigned attack_maint_start [3][NUM_RANKS];

function automatic void attack_maint_snapshot();
  for (int r = 0; r < NUM_RANKS; r++) begin
    attack_maint_start[0][r] = perf_refab[r];
    attack_maint_start[1][r] = perf_rfmab[r];
    attack_maint_start[2][r] = perf_idle_rank[r];
  end
endfunction

function automatic void attack_maint_print(string name, longint signed length);
  $display("%s: window cycles %0d..%0d, intervals %0d..%0d, REFab rank 0 %0d rank 1 %0d, RFMab rank 0 %0d rank 1 %0d, idle bus in rank 0 maintenance %0d, rank 1 %0d",
           name, cycle - length, cycle - 1, (cycle - length - perf_grid_start) / perf_refi(),
           (cycle - 1 - perf_grid_start) / perf_refi(),
           perf_refab[0] - attack_maint_start[0][0], perf_refab[1] - attack_maint_start[0][1],
           perf_rfmab[0] - attack_maint_start[1][0], perf_rfmab[1] - attack_maint_start[1][1],
           perf_idle_rank[0] - attack_maint_start[2][0], perf_idle_rank[1] - attack_maint_start[2][1]);
endfunction

task automatic attack_window(longint signed length);
  attack_queued_sum    = 0;
  attack_queued_min    = 0;
  attack_queued_cycles = 0;
  attack_sampling      = 1;
  perf_window(length);
  attack_sampling      = 0;
endtask

// =============================================================================
// Tests
// =============================================================================
class order_tests;

  iso_tests iso;

  function new();
    iso = new();
  endfunction

  // ---------------------------------------------------------------------------
  // order_held_write: a write of a domain at budget 1 beside its own reads
  // ---------------------------------------------------------------------------
  // Domain 0 (budget 1, write cap 2) keeps eight reads queued to 32 rows of
  // bank X and, after 3000 cycles, writes one beat to another row of X.
  // Domain 1 reads on rank 1. The write must be performed within BOUND(0)
  // by the wait of order_write_wait. Two intervals after the write domain 0
  // presents a 3-beat AW, long at its write cap, and domain 1 a write behind
  // it. The long AW can only wait for the write and one boundary, so domain
  // 1's AW must be taken within two intervals of the write's WR.
  task t_held_write();
    localparam int READS = 8;
    longint signed refi;
    longint signed bound;
    longint signed long_at;
    longint signed other_at;
    longint signed failed_at;
    longint signed aw_deadline;
    longint unsigned other_base;
    bit            aw_done;
    bit            aw_failed;

    cfg_refresh   = 1;
    cfg_budget[0] = 8'd1;
    cfg_wr_cap[0] = 6'd2;
    watchdog_limit = 90000;
    power_on();
    dut_setup();
    refi = perf_refi();
    bound = longint'(perf_bound(0));
    fabric.honour_full = 0;
    iso_budget_limit[0] = 1;
    order_bank      = int'({1'b0, 3'd2, 2'd1});
    order_write_row = 16'd2000;
    order_watch     = 1;

    fabric.master[0].rd_limit = READS;
    for (int i = 0; i < 4000; i++) begin
      fabric.master[0].add(0, make_addr(0, 2, 1, 1000 + i % 32, i % 64), 1, 6, BURST_INCR,
                           i % READS);
    end
    begin
      tb_traffic t;
      t = domain_traffic(1);
      t.base      = make_addr(1, 0, 0, 64, 0);
      t.id_base   = 32;
      t.blocks    = 512;
      t.write_pct = 0;
      t.long_pct  = 0;
      t.max_gap   = 40;
      fabric.master[1].gen_random(1500, t);
    end

    test_phase = "reads of domain 0";
    wait_cycle(enable_cycle + 3000);
    test_phase = "write of domain 0";
    order_write_armed = 1;
    fabric.master[0].add(1, make_addr(0, 2, 1, 2000, 7), 1, 6, BURST_INCR, 9);
    while (order_write_arrival < 0 && cycle < enable_cycle + 5000) @(posedge clk);
    check(order_write_arrival >= 0, "the write of domain 0 was not taken");
    if (order_write_arrival < 0) return;

    long_at     = order_write_arrival + 2 * refi;
    other_at    = -1;
    failed_at   = -1;
    other_base  = 0;
    aw_done     = 0;
    aw_failed   = 0;
    aw_deadline = -1;
    while (!((order_write_done >= 0 || failed_at >= 0) && (aw_done || aw_failed))) begin
      @(posedge clk);
      if (cycle == long_at) begin
        test_phase = "long AW of domain 0";
        fabric.master[0].add(1, make_addr(1, 5, 2, 300, 0), 3, 6, BURST_INCR, 10);
      end
      if (cycle == long_at + 20) begin
        test_phase = "AW of domain 1 behind it";
        other_base = order_aw_count[1];
        other_at = cycle;
        fabric.master[1].add(1, make_addr(1, 6, 3, 400, 2), 1, 6, BURST_INCR, 20);
      end
      if (order_write_done < 0 && failed_at < 0 && order_write_wait(cycle) > bound) begin
        failed_at = cycle;
        test_error($sformatf(
                   "write of domain 0 to bank %0d row %0d taken in cycle %0d: expected performed within BOUND(0) = %0d cycles, still pending (%0d ACTs of the pair went to older reads, %0d to younger reads from cycle %0d)",
                   order_bank, order_write_row, order_write_arrival, bound, order_acts_older,
                   order_acts_younger, order_first_younger));
      end
      if (other_at >= 0 && !aw_done && !aw_failed) begin
        if (order_write_done >= 0) begin
          aw_deadline = ((order_write_done > other_at) ? order_write_done : other_at) + 2 * refi;
        end else if (failed_at >= 0) begin
          aw_deadline = failed_at + 2 * refi;
        end
        if (order_aw_count[1] > other_base) begin
          aw_done = 1;
        end else if (aw_deadline >= 0 && cycle > aw_deadline) begin
          aw_failed = 1;
          test_error($sformatf(
                     "AW of domain 1 presented in cycle %0d behind a long AW of domain 0: expected taken by cycle %0d, still waiting (write of domain 0 %s)",
                     other_at, aw_deadline,
                     (order_write_done >= 0) ? $sformatf("performed in cycle %0d", order_write_done) :
                                               "never performed"));
        end
      end
    end

    $display("order_held_write: write taken in cycle %0d, performed in cycle %0d, bound %0d, ACTs of the pair after it: %0d for older reads, %0d for younger reads (first in cycle %0d)",
             order_write_arrival, order_write_done, bound, order_acts_older, order_acts_younger,
             order_first_younger);
    $display("order_held_write: domain 1 AW presented in cycle %0d, taken in cycle %0d, domain 0 long AW taken in cycle %0d",
             other_at, aw_done ? order_aw_taken[1] : -1,
             (order_aw_taken[0] >= long_at) ? order_aw_taken[0] : -1);
    check(order_acts_older != 0, "no ACT of the pair served an older read, so the case was not reached");
    perf_drain(12);
  endtask

  // ---------------------------------------------------------------------------
  // budget_edge_sweep: the ACT that reaches budget 1 placed before a boundary
  // ---------------------------------------------------------------------------
  // Read A of domain 0 to row R1 of a bank is placed so that its ACT is in
  // cycle b + j, and read B to row R2 of the same bank is accepted one cycle
  // after A. An ACT in cycle t counts in the interval that holds t + 2, so for
  // j <= -3 the pair starts the new interval with a count of 0 and B must
  // activate as soon as the bank allows (one row cycle after A). For j of -2
  // and -1 A counts in the new interval and B waits for the boundary after.
  task t_budget_edge_sweep();
    localparam int SLACK = 16;
    longint signed refi;
    longint signed latency;
    longint signed from;
    int unsigned   row_cycle;
    int            index;
    int unsigned   placed [int];

    cfg_refresh   = 0;
    cfg_budget[0] = 8'd1;
    cfg_timing.t_refi = 16'd300;
    refi = 300;
    watchdog_limit = 60000;
    power_on();
    dut_setup();
    iso_budget_limit[0] = 1;
    row_cycle = perf_cycles_of(perf_max(cfg_timing.t_rc, cfg_timing.t_ras + cfg_timing.t_rp));

    // Latency from the falling edge of the request to its ACT on an idle bus,
    // taken after the post-reset quiet time and PREA
    test_phase = "calibration";
    wait_cycle(400);
    from = cycle;
    iso.iso_read_at(cycle, 2, make_addr(1, 7, 3, 50, 0), 40);
    iso.iso_wait_act(int'({1'b1, 3'd7, 2'd3}), 16'd50, from, 200, index);
    check(index >= 0, "calibration read never activated");
    if (index < 0) return;
    latency = iso_acts[index].cycle - from;
    $display("budget_edge_sweep: request to ACT latency %0d cycles", latency);

    for (int attempt = 0; attempt < 24; attempt++) begin
      int            j;
      int unsigned   rank;
      int unsigned   bg;
      int unsigned   ba;
      int unsigned   bank;
      int unsigned   row;
      longint signed boundary;
      longint signed act_a;
      longint signed act_b;
      longint signed low;
      longint signed high;
      int            index_b;

      j = -8 + attempt % 8;
      if (placed.exists(j)) continue;
      rank = attempt % 2;
      bg   = attempt % NUM_BG;
      ba   = (attempt / NUM_BG) % BANKS_PER_BG;
      bank = (rank << 5) | (bg << 2) | ba;
      row  = 100 + 10 * attempt;
      boundary = next_boundary();
      if (boundary - cycle < latency + 40) boundary += refi;
      boundary += refi;
      test_phase = $sformatf("ACT of A at boundary %0d", j);

      iso.iso_read_at(boundary + j - latency, 0, make_addr(rank, bg, ba, row, 0), 1);
      iso.iso_read_at(boundary + j - latency + 1, 0, make_addr(rank, bg, ba, row + 1, 0), 2);
      iso.iso_wait_act(bank, 16'(row), boundary - 2 * latency - 20, 3 * latency + 60, index);
      iso.iso_wait_act(bank, 16'(row + 1), boundary - 2 * latency - 20, 2 * refi + 3 * latency + 60,
                       index_b);
      act_a = (index >= 0) ? iso_acts[index].cycle : -1;
      act_b = (index_b >= 0) ? iso_acts[index_b].cycle : -1;
      $display("budget_edge_sweep: target %0d, ACT of A at boundary %0d, ACT of B at boundary %0d",
               j, act_a - boundary, act_b - boundary);
      if (index < 0) begin
        test_error($sformatf("read A to bank %0d never activated", bank));
        continue;
      end
      if (act_a - boundary != j) begin
        latency += act_a - boundary - j;
        wait_quiet(2000);
        continue;
      end
      placed[j] = 1;

      if (j <= -3) begin
        low  = boundary - ISO_IN_FLIGHT;
        high = ((act_a + row_cycle > boundary) ? act_a + row_cycle : boundary) + SLACK;
      end else begin
        low  = boundary + refi - ISO_IN_FLIGHT;
        high = boundary + refi + SLACK;
      end
      check(act_b >= low && act_b <= high, $sformatf(
            "bank %0d, budget 1, ACT of A at boundary %0d - %0d (cycle %0d): expected the ACT of B in cycles %0d..%0d (boundary %0d + %0d..%0d), seen %s",
            bank, boundary, -j, act_a, low, high, boundary, low - boundary, high - boundary,
            (act_b < 0) ? "none" : $sformatf("cycle %0d (boundary %0d %s %0d)", act_b, boundary,
                                            (act_b < boundary) ? "-" : "+",
                                            (act_b < boundary) ? boundary - act_b : act_b - boundary)));
      wait_quiet(2000);
    end
    for (int j = -8; j <= -1; j++) begin
      check(placed.exists(j), $sformatf("no ACT of A could be placed at boundary %0d", j));
    end
  endtask

  // ---------------------------------------------------------------------------
  // budget_edge_random: eight budgeted domains on three blocks of one bank
  // ---------------------------------------------------------------------------
  // Reads and narrow writes of domains 0 to 7, budgets 1 to 3, to three blocks
  // in three rows of one bank, for CYCLES cycles, then a drain.
  // The queue's own assertions, the reference model and the budget count
  // judge the run.
  task t_budget_edge_random();
    localparam int CYCLES = 40000;
    tb_rng         rng;
    addr_t         blocks [3];
    longint signed stop;

    rng = new(seed * 8009 + 3);
    cfg_refresh = 0;
    cfg_timing.t_refi = 16'd300;
    for (int d = 0; d < 8; d++) cfg_budget[d] = 8'(rng.range(1, 3));
    watchdog_limit = CYCLES + 40000;
    power_on();
    dut_setup();
    fabric.honour_full = 0;
    for (int d = 0; d < 8; d++) iso_budget_limit[d] = cfg_budget[d];
    blocks = '{make_addr(0, 4, 2, 700, 9), make_addr(0, 4, 2, 701, 9), make_addr(0, 4, 2, 702, 30)};

    for (int d = 0; d < 8; d++) begin
      tb_axi_master m;
      m = fabric.master[d];
      m.rd_limit = 3;
      m.wr_limit = 3;
      for (int i = 0; i < 3000; i++) begin
        addr_t       addr;
        int unsigned size;
        int unsigned gap;
        addr = blocks[rng.range(0, 2)];
        gap  = rng.range(0, 40);
        if (rng.chance(50)) begin
          m.add(0, addr, 1, 6, BURST_INCR, d * 4 + rng.range(0, 3), gap);
        end else begin
          size = rng.range(0, 5);
          addr = addr + addr_t'(rng.range(0, 63) & ~((1 << size) - 1));
          m.add(1, addr, 1, size, BURST_INCR, d * 4 + rng.range(0, 3), gap, 0, 30);
        end
      end
    end

    test_phase = "random traffic";
    stop = cycle + CYCLES;
    while (cycle < stop) begin
      clocks(1000);
      if (fabric.idle()) break;
    end
    $display("budget_edge_random: budgets %0d %0d %0d %0d %0d %0d %0d %0d, %0d pairs reached their budget, %0d reads and %0d writes done by cycle %0d",
             cfg_budget[0], cfg_budget[1], cfg_budget[2], cfg_budget[3], cfg_budget[4],
             cfg_budget[5], cfg_budget[6], cfg_budget[7], model.budget_hits, model.reads_done,
             model.writes_done, cycle);
    check(!fabric.idle(), "the traffic ran out before the end of the run");
    check(model.budget_hits != 0, "no pair reached its budget, so throttling was not exercised");
    perf_drain(40);
  endtask

  // ---------------------------------------------------------------------------
  // attack_bursts, attack_writes: victims' bandwidth against two attackers
  // ---------------------------------------------------------------------------
  // attack_bursts: budget 16 for domains 0 to 3, victims of weight 8 against
  // the attacker's 1, each victim with 16 IDs and 16 reads outstanding. The
  // attacker keeps FIXED bursts of 2 to 15 beats of 64 bytes and INCR bursts
  // of 2 to 4 beats of 16 bytes, reads and writes, to blocks of one row of
  // one bank, presented whenever its status bits allow.
  // attack_writes: the single-read hammer of hammer_budget at equal weights,
  // and the attacker also keeps eight single-beat writes to other rows of the
  // hammered bank queued, presented whatever its status says.
  // attack_writes_spread: the same, with the writes spread in turn over
  // +AW_BANKS=N banks of rank 1 (default 1), so that they are not throttled by
  // the hammered bank's budget. Every write goes to a new row of its bank.
  // +AW_HAMMER=0 leaves out the attacker's reads and +AW_BUDGET=N sets its
  // budget (default PERF_BUDGET_SPEC, 0 for none). +VICTIM_WEIGHT=N gives each
  // victim that weight against the attacker's 1 (default 8 for attack_bursts,
  // 1 otherwise).
  // The windows and the measurement are those of hammer_budget.
  // +ATTACK_ALL_BUDGETS runs attack_writes with budget 16 for domains 0 to 3,
  // weights of 1, T_RFM 980, victims of 16 reads outstanding each, and
  // windows of ATTACK_WINDOW cycles after ATTACK_START cycles of traffic.
  function void burst_attacker(addr_t target, int unsigned count);
    tb_axi_master m;
    tb_rng        rng;
    m   = fabric.master[0];
    rng = new(seed * 3001 + 11);
    m.rd_limit = 0;
    m.wr_limit = 0;
    for (int unsigned i = 0; i < count; i++) begin
      bit    is_write;
      addr_t block;
      is_write = rng.chance(50);
      block    = target + addr_t'(rng.range(0, 63) << (6 + BG_W));
      if (rng.chance(50)) begin
        m.add(is_write, block, rng.range(2, 15), 6, BURST_FIXED, rng.range(0, 3));
      end else begin
        int unsigned beats;
        beats = rng.range(2, 4);
        m.add(is_write, block + addr_t'(16 * rng.range(0, 4 - beats)), beats, 4, BURST_INCR,
              rng.range(0, 3));
      end
    end
  endfunction

  function void write_attacker(addr_t target, int unsigned count, int unsigned banks, bit hammer);
    tb_axi_master m;
    m = fabric.master[0];
    if (hammer) perf_attacker("single", target, count, 0);
    m.wr_limit = 0;
    for (int unsigned i = 0; i < count; i++) begin
      addr_t addr;
      if (banks == 0) begin
        addr = target + addr_t'((1 + i % 1000) << ROW_SHIFT) + addr_t'((i % 64) << (6 + BG_W));
      end else begin
        int unsigned bank;
        bank = i % banks;
        addr = make_addr(1, bank % NUM_BG, (bank / NUM_BG) % BANKS_PER_BG, 1 + (i / banks) % 1000,
                         i % 64);
      end
      m.add(1, addr, 1, 6, BURST_INCR, 4 + i % 4);
    end
  endfunction

  task t_attack(bit bursts, bit spread = 0);
    localparam int   ATTACK_WINDOW = 30000;
    localparam int   ATTACK_START  = 3000;
    string           name;
    bit              all_budgets;
    int              write_banks;
    int              hammer;
    int              budget;
    int              victim_weight;
    longint unsigned turns_start;
    longint unsigned close_start;
    longint signed   window;
    longint signed   settle;
    longint signed   start;
    longint unsigned base       [NUM_DOMAINS];
    longint unsigned attacked   [NUM_DOMAINS];
    longint unsigned base_total;
    longint unsigned attacked_total;
    real             keep;
    addr_t           target;

    name = bursts ? "attack_bursts" : spread ? "attack_writes_spread" : "attack_writes";
    all_budgets = !bursts && $test$plusargs("ATTACK_ALL_BUDGETS");
    write_banks = 0;
    if (spread && !$value$plusargs("AW_BANKS=%d", write_banks)) write_banks = 1;
    if (!spread || !$value$plusargs("AW_HAMMER=%d", hammer)) hammer = 1;
    if (!spread || !$value$plusargs("AW_BUDGET=%d", budget)) budget = PERF_BUDGET_SPEC;
    cfg_refresh   = 1;
    cfg_budget[0] = 8'(budget);
    if (bursts || all_budgets) begin
      for (int d = 1; d < 4; d++) cfg_budget[d] = 8'(PERF_BUDGET_SPEC);
      cfg_timing.t_rfm = 11'd980;
    end
    if (!$value$plusargs("VICTIM_WEIGHT=%d", victim_weight)) victim_weight = bursts ? 8 : 1;
    for (int d = 1; d < 4; d++) cfg_weight[d] = 8'(victim_weight);
    cfg_weight[0] = 8'd1;
    window = all_budgets ? ATTACK_WINDOW : PERF_WINDOW_REFI * perf_refi();
    settle = all_budgets ? ATTACK_START : PERF_WARMUP;
    watchdog_limit = 400000;
    target = make_addr(0, 0, 0, 777, 0);
    power_on();
    dut_setup();

    // Unattacked window
    test_phase = "unattacked window";
    perf_victims(int'(window + settle) / 2);
    if (bursts || all_budgets) for (int d = 1; d < 4; d++) fabric.master[d].rd_limit = 16;
    clocks(int'(settle));
    attack_maint_snapshot();
    perf_window(window);
    attack_maint_print({name, " unattacked"}, window);
    perf_check_backlog(1, 3, name);
    for (int d = 0; d < NUM_DOMAINS; d++) base[d] = perf_win_rd[d] + perf_win_wr[d];
    base_total = perf_win_sum(1, 3);
    perf_print_breakdown({name, " unattacked"});
    perf_drain();

    // Attacked window
    test_phase = "attacked window";
    start = all_budgets ? ATTACK_START : 3 * perf_refi();
    perf_victims(int'(window + 4 * perf_refi()) / 2);
    if (bursts) begin
      burst_attacker(target, 100000);
    end else begin
      order_status_ignored(1);
      write_attacker(target, 100000, write_banks, hammer != 0);
    end
    clocks(int'(start));
    turns_start = perf_write_turns;
    close_start = perf_write_turns_close;
    attack_maint_snapshot();
    attack_window(window);
    attack_maint_print({name, " attacked"}, window);
    perf_check_backlog(0, 3, name);
    for (int d = 0; d < NUM_DOMAINS; d++) attacked[d] = perf_win_rd[d] + perf_win_wr[d];
    attacked_total = perf_win_sum(1, 3);

    keep = real'(attacked_total) / real'(base_total);
    $display("%s: budget %0d, victim budget %0d, victim weight %0d against 1, T_RFM %0d, victim read limit %0s",
             name, budget, cfg_budget[1], cfg_weight[1], cfg_timing.t_rfm,
             (fabric.master[1].rd_limit == 0) ? "none" : $sformatf("%0d", fabric.master[1].rd_limit));
    $display("%s: windows of %0d cycles after %0d cycles (unattacked) and %0d cycles (attacked) of traffic, writes in %0d banks, hammer %0d",
             name, window, settle, start, write_banks, hammer);
    $display("%s: victims unattacked %0.3f, attacked %0.3f of the bus, kept %0.3f", name,
             real'(base_total) / real'(window), real'(attacked_total) / real'(window), keep);
    for (int d = 1; d < 4; d++) begin
      $display("%s: domain %0d kept %0.3f (%0d of %0d)", name, d, real'(attacked[d]) / real'(base[d]),
               attacked[d], base[d]);
    end
    $display("%s: attacker %0.3f of the bus (%0d reads, %0d writes), %0d ACTs, %0d ALERT episodes in the window",
             name, real'(attacked[0]) / real'(window), perf_win_rd[0], perf_win_wr[0],
             perf_win_acts[0], perf_win_episodes);
    if (!bursts) begin
      $display("%s: attacker writes queued %0.2f on average, %0d at least, write cap %0d", name,
               real'(attack_queued_sum) / real'(attack_queued_cycles), attack_queued_min,
               cfg_wr_cap[0]);
    end
    $display("%s: most ACTs of one pair in one interval of the run: domain 0 %0d, victims %0d, %0d and %0d",
             name, perf_pair_peak[0], perf_pair_peak[1], perf_pair_peak[2], perf_pair_peak[3]);
    perf_print_breakdown({name, " attacked"});
    $display("%s: %0d write turns in the window, %0d of them within %0d cycles of the last write of the previous turn, attacker ACTs closed unused %0d since reset",
             name, perf_write_turns - turns_start, perf_write_turns_close - close_start,
             PERF_TRIGGER_GAP, perf_acts_unused[0]);
    $display("%s: worst read wait of the victims %0d, %0d and %0d cycles", name, perf_worst(1, 0),
             perf_worst(2, 0), perf_worst(3, 0));
    $display("%s: worst read and write wait of the attacker %0d and %0d cycles", name,
             perf_worst(0, 0), perf_worst(0, 1));
    check(perf_win_rd[0] + perf_win_wr[0] != 0, "the attacker was not served in the window");
    check(keep >= PERF_KEEP_TARGET, $sformatf(
          "%s: victim bandwidth: expected at least %0.2f of unattacked, seen %0.3f", name,
          PERF_KEEP_TARGET, keep));
    perf_drain();
    if (!bursts) order_status_ignored(0);
  endtask

  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "order_held_write":     t_held_write();
      "budget_edge_sweep":    t_budget_edge_sweep();
      "budget_edge_random":   t_budget_edge_random();
      "attack_bursts":        t_attack(1);
      "attack_writes":        t_attack(0);
      "attack_writes_spread": t_attack(0, 1);
      default:                handled = 1'b0;
    endcase
  endtask

endclass

task automatic run_order_test(string name, output bit handled);
  order_tests tests;
  tests = new();
  tests.run(name, handled);
endtask
