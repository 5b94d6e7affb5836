// =============================================================================
// tb_tests_head.svh : PRE against the row of the oldest starving read
// =============================================================================

// =============================================================================
// Head row check
// =============================================================================
// A request of domain d that arrived in cycle a is taken as starving from
// cycle a + STARVE(d) + head_lag and as the head two cycles later, when it is
// the oldest starving request. head_lag is measured by the test from the
// ports (head_tests::calibrate). A row command on the bus in cycle t must keep
// the rights of the head of cycle t - 1, so a PRE in cycle t to a bank whose
// open row is hit by that head, a read, breaks section 7.1 of the scheduler
// specification. A head that is new in cycle t can still lose its row in
// that cycle. The check is on only where the test has measured head_lag and
// knows that no request is throttled or blocked.
bit               head_check_on;
int               head_lag;
logic [ROW_W-1:0] head_open_row [NUM_BANKS];
bit               head_open     [NUM_BANKS];
longint unsigned  head_violations;
longint signed    head_last_pre [NUM_BANKS];

typedef struct {
  longint signed cycle;
  int unsigned   bank;
} head_pre_t;

head_pre_t        head_pres     [$];

initial begin
  head_check_on   = 0;
  head_lag        = 0;
  head_violations = 0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    head_open[b]     = 0;
    head_last_pre[b] = -1;
  end
end

function automatic longint signed head_cycle_of(int i);
  return dep_reqs[i].arrival + longint'(cfg_starve[dep_reqs[i].domain]) + head_lag + 2;
endfunction

// Head of cycle at: the oldest request that is starving by cycle at - 2, or -1
function automatic int head_at(longint signed at);
  int oldest;
  oldest = -1;
  foreach (dep_reqs[i]) begin
    if (dep_reqs[i].served >= 0 || head_cycle_of(i) > at) continue;
    if (oldest < 0 || dep_reqs[i].arrival < dep_reqs[oldest].arrival) oldest = i;
  end
  return oldest;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int b = 0; b < NUM_BANKS; b++) head_open[b] = 0;
  end else begin
    if (cmd1_valid) begin
      int unsigned bank;
      bank = int'({cmd1_rank, cmd1_bg, cmd1_ba});
      case (cmd_e'(cmd1_type))
        CMD_ACT: begin
          head_open[bank]     = 1;
          head_open_row[bank] = cmd1_row;
        end
        CMD_PRE: begin
          int i;
          head_last_pre[bank] = cycle;
          head_pres.push_back('{cycle, bank});
          i = head_check_on ? head_at(cycle - 1) : -1;
          if (i >= 0 && head_open[bank] && !dep_reqs[i].is_write &&
              int'(tb_ref_model::block_bank(dep_reqs[i].block)) == bank &&
              dep_reqs[i].block[BLOCK_ADDR_W-1 -: ROW_W] == head_open_row[bank]) begin
            head_violations++;
            test_error($sformatf(
                       "PRE to bank %0d closes row %h, hit by the read of domain %0d that arrived in cycle %0d and is the head from cycle %0d",
                       bank, head_open_row[bank], dep_reqs[i].domain, dep_reqs[i].arrival,
                       head_cycle_of(i)));
          end
          head_open[bank] = 0;
        end
        CMD_PREA: for (int b = 0; b < BANKS_PER_RANK; b++) head_open[(int'(cmd1_rank) << 5) | b] = 0;
        CMD_PRESB: begin
          for (int g = 0; g < NUM_BG; g++) head_open[int'({cmd1_rank, 3'(g), cmd1_ba})] = 0;
        end
        default: ;
      endcase
    end
    if (cmd0_valid && (cmd_e'(cmd0_type) == CMD_RDA || cmd_e'(cmd0_type) == CMD_WRA)) begin
      head_open[int'({cmd0_rank, cmd0_bg, cmd0_ba})] = 0;
    end
  end
end

// =============================================================================
// Tests
// =============================================================================
class head_tests;
  iso_tests iso;
  dep_tests dep;

  function new();
    iso = new();
    dep = new();
  endfunction

  function int find_act(int unsigned bank, logic [ROW_W-1:0] row, longint signed from);
    return iso.iso_find_act(bank, row, from);
  endfunction

  // ---------------------------------------------------------------------------
  // Starving lag from the ports
  // ---------------------------------------------------------------------------
  // A domain of weight 0 gets no row command while a weighted domain has
  // live row work, except through the starving class (scheduler
  // specification, section 6). Domain 3 (weight 0) reads a closed bank of
  // rank 1 while domain 6 keeps 16-beat reads to random rows of the eight
  // banks of one bank index in rank 0 queued. Those are served at the row
  // cycle of each bank, so domain 6 always has misses queued, and the ACT of
  // domain 3 waits until its read is starving. Stage 1 registers the
  // starving bit in the cycle c in which it rises and the ACT is on the bus
  // in c + 3, so the lag is the ACT latency minus the threshold minus 3.
  //
  // A sample is dropped when the ACT comes before the threshold, which
  // happens when every bank of domain 6 is open at once or its credit
  // reloads. A sample can also come late when the read splitter serves
  // domain 6 first. The lag taken is the most frequent one, seen at least
  // three times.
  task calibrate(output bit valid);
    localparam int SAMPLES = 6;
    tb_rng         rng;
    int            lags  [SAMPLES];
    int            count [int];
    int            best;

    rng = new(seed * 31 + 7);
    for (int i = 0; i < 100; i++) begin
      fabric.master[6].add(0, make_addr(0, 0, 0, rng.range(1000, 60000), 0), 16, 6, BURST_INCR,
                           96 + i % 8);
    end
    clocks(150);
    valid = 1;
    for (int k = 0; k < SAMPLES; k++) begin
      addr_t         addr;
      int unsigned   bank;
      longint signed from;
      int            index;
      int            req;
      addr  = make_addr(1, k, 1, 900 + k, 0);
      bank  = int'({1'b1, 3'(k), 2'd1});
      from  = cycle;
      iso.iso_read_at(cycle + 1, 3, addr, 48 + k);
      iso.iso_wait_act(bank, 16'(900 + k), from, int'(cfg_starve[3]) + 200, index);
      req = dep.find_req(3, 0, addr, from);
      if (index < 0 || req < 0) begin
        test_error($sformatf("calibration read %0d of domain 3 was not activated", k));
        valid = 0;
        continue;
      end
      lags[k] = int'(iso_acts[index].cycle - dep_reqs[req].arrival) - int'(cfg_starve[3]) - 3;
      $display("head_pre_race: calibration %0d, AR in cycle %0d, ACT in cycle %0d, lag %0d%s", k,
               dep_reqs[req].arrival, iso_acts[index].cycle, lags[k],
               (lags[k] < 0) ? ", before the threshold, dropped" : "");
      clocks(20);
      if (lags[k] < 0) continue;
      if (!count.exists(lags[k])) count[lags[k]] = 0;
      count[lags[k]]++;
    end
    best = -1;
    foreach (count[lag]) if (best < 0 || count[lag] > count[best]) best = lag;
    if (best < 0 || count[best] < 3) begin
      test_error("calibration: no starving lag was seen three times");
      valid = 0;
    end
    head_lag = best;
    $display("head_pre_race: starving lag %0d cycles after AR plus threshold", head_lag);
    fabric.master[6].flush();
    wait_quiet(20000);
  endtask

  // ---------------------------------------------------------------------------
  // head_pre_race: a PRE in flight as a read hit becomes the head
  // ---------------------------------------------------------------------------
  // Domain 1 (weight 1) streams single-beat writes that hit one row in every
  // bank group of rank 0, which holds the controller in write mode (WQ_HIGH
  // 4, WQ_LOW 1). In each trial domain 4 (threshold 64) reads bank X of rank
  // 1, which activates X and then waits as a read hit. Domain 2 then writes
  // another row of X, so a PRE to X is picked by the row-hit-first rule of
  // write mode. Domains 2 and 4 have weight 255, so their row commands never
  // wait behind those of domain 1. The arrival of the write is stepped so
  // that its PRE would reach the bus from two cycles before to three cycles
  // after the cycle in which the read becomes the head. From the cycle after
  // that no PRE may reach X until the read's column command is on the bus.
  // The PRE latency is measured first with a read of domain 5, which never
  // starves.
  task t_head_pre_race();
    localparam int THRESHOLD = 64;
    localparam int FIRST     = -2;
    localparam int LAST      = 3;
    bit            valid;
    int            pre_latency;
    int            placed      [int];
    int            trial;

    cfg_refresh     = 0;
    cfg_sched       = 32'h0004_0104;
    cfg_weight[3]   = 8'd0;
    cfg_weight[2]   = 8'd255;
    cfg_weight[4]   = 8'd255;
    cfg_weight[5]   = 8'd255;
    cfg_weight[6]   = 8'd255;
    cfg_rd_cap[6]   = 7'd48;
    cfg_wr_cap[1]   = 6'd16;
    for (int d = 0; d < NUM_DOMAINS; d++) cfg_starve[d] = 16'hFFFF;
    cfg_starve[3]   = 16'(THRESHOLD);
    cfg_starve[4]   = 16'(THRESHOLD);
    cfg_timing.t_refi = 16'd30000;
    watchdog_limit  = 80000;
    power_on();
    dut_setup();

    test_phase = "calibration";
    calibrate(valid);
    if (!valid) return;

    // Write stream of domain 1
    test_phase = "write stream";
    for (int i = 0; i < 6000; i++) begin
      fabric.master[1].add(1, make_addr(0, i % NUM_BG, 0, 7, (i / NUM_BG) % 64), 1, 6, BURST_INCR,
                           16 + i % 4);
    end
    clocks(200);

    // PRE latency with a read that never starves
    test_phase = "PRE latency";
    pre_latency = -1;
    for (trial = 0; trial < 2; trial++) begin
      int unsigned   bank;
      longint signed from;
      int            index;
      int            req;
      bank = int'({1'b1, 3'(trial), 2'd0});
      from = cycle;
      iso.iso_read_at(cycle + 1, 5, make_addr(1, trial, 0, 500, 0), 80 + trial);
      iso.iso_wait_act(bank, 16'd500, from, 100, index);
      check(index >= 0, "the read of domain 5 was not activated in write mode");
      clocks(30);
      from = cycle;
      iso.iso_write_at(cycle + 1, 2, make_addr(1, trial, 0, 501, 0), 36);
      while (cycle < from + 100 && head_last_pre[bank] < from) @(posedge clk);
      req = dep.find_req(2, 1, make_addr(1, trial, 0, 501, 0), from);
      if (head_last_pre[bank] < from || req < 0) begin
        test_error($sformatf("PRE latency: no PRE to bank %0d within 100 cycles of the write", bank));
        return;
      end
      $display("head_pre_race: PRE latency from the W beat %0d cycles",
               head_last_pre[bank] - dep_reqs[req].arrival);
      if (pre_latency < 0 || head_last_pre[bank] - dep_reqs[req].arrival < pre_latency)
        pre_latency = int'(head_last_pre[bank] - dep_reqs[req].arrival);
      clocks(40);
    end

    // Trials
    head_check_on = 1;
    for (int step = FIRST; step <= LAST; step++) begin
      for (int attempt = 0; attempt < 3 && !placed.exists(step); attempt++) begin
        int unsigned   bank;
        int unsigned   bg;
        int unsigned   ba;
        addr_t         read_addr;
        addr_t         write_addr;
        longint signed from;
        longint signed head;
        longint signed predicted;
        longint signed pre;
        longint signed column;
        int            index;
        int            read_req;
        int            write_req;

        trial++;
        bg         = trial % NUM_BG;
        ba         = 1 + (trial / NUM_BG) % 3;
        bank       = int'({1'b1, 3'(bg), 2'(ba)});
        read_addr  = make_addr(1, bg, ba, 600 + trial, 0);
        write_addr = make_addr(1, bg, ba, 700 + trial, 0);
        test_phase = $sformatf("trial %0d", trial);
        from       = cycle;
        iso.iso_read_at(cycle + 1, 4, read_addr, 64 + trial % 8);
        iso.iso_wait_act(bank, 16'(600 + trial), from, 60, index);
        read_req = dep.find_req(4, 0, read_addr, from);
        if (index < 0 || read_req < 0) begin
          test_error($sformatf("trial %0d: the read of domain 4 was not activated", trial));
          continue;
        end
        head = head_cycle_of(read_req);
        iso.iso_write_at(head + step - pre_latency - 1, 2, write_addr, 36);
        while (cycle < head + 400 && (dep_reqs[read_req].served < 0 ||
                                      dep.find_req(2, 1, write_addr, from) < 0 ||
                                      dep_reqs[dep.find_req(2, 1, write_addr, from)].served < 0))
          @(posedge clk);
        write_req = dep.find_req(2, 1, write_addr, from);
        if (write_req < 0 || dep_reqs[read_req].served < 0 || dep_reqs[write_req].served < 0) begin
          test_error($sformatf("trial %0d: the read or the write to bank %0d was not served",
                               trial, bank));
          continue;
        end
        predicted = dep_reqs[write_req].arrival + pre_latency;
        column    = dep_reqs[read_req].served;
        pre       = first_pre(bank, dep_reqs[write_req].arrival);
        $display("head_pre_race: trial %0d bank %0d, head from %0d, PRE predicted %0d (%0d), first PRE %0d (%0d), column command of the read %0d%s",
                 trial, bank, head, predicted, predicted - head, pre, pre - head, column,
                 (pre >= 0 && pre < column) ? ", row closed first" : "");
        if (predicted - head == step) placed[step] = 1;
        clocks(40);
      end
      check(placed.exists(step), $sformatf(
            "PRE could not be placed %0d cycles from the cycle in which the read becomes the head",
            step));
    end
    head_check_on = 0;
    fabric.master[1].flush();
    wait_quiet(20000);
    $display("head_pre_race: %0d PREs against the row of the head", head_violations);
  endtask

  // First PRE to a bank after a cycle, from the command record
  function longint signed first_pre(int unsigned bank, longint signed from);
    foreach (head_pres[i]) begin
      if (head_pres[i].cycle > from && head_pres[i].bank == bank) return head_pres[i].cycle;
    end
    return -1;
  endfunction

  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "head_pre_race": t_head_pre_race();
      default:         handled = 1'b0;
    endcase
  endtask

endclass

task automatic run_head_test(string name, output bit handled);
  head_tests tests;
  tests = new();
  tests.run(name, handled);
endtask
