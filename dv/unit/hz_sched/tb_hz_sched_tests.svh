// =============================================================================
// tb_hz_sched_tests.svh : directed and random scheduler tests
// =============================================================================

// Bank opened long enough ago that every rule from its ACT is met
function automatic void preload_open(int bank, int row);
  bank_open[bank] = 1'b1;
  open_row[bank]  = row;
  t_act[bank]     = 8 * cycle - 1000;
  open_bank(bank, row);
endfunction

function automatic void check(bit condition, string message);
  if (!condition) begin
    fail(message);
  end
endfunction

task automatic wait_fifo();
  while (enq_fifo.size() != 0) begin
    @(posedge clk);
  end
  @(posedge clk);
endtask

// ===========================================================================
// Random traffic
// ===========================================================================
task automatic test_random_mix();
  random_traffic  = 1'b1;
  random_blocks   = 1'b1;
  random_reserve  = 1'b1;
  random_throttle = 1'b1;
  start();
  run_cycles(20000);
  random_blocks   = 1'b0;
  random_throttle = 1'b0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      throttle_pair[d][b] = 1'b0;
    end
  end
  col_block  <= '0;
  act_block  <= '0;
  act_stop   <= 1'b0;
  bank_block <= '0;
  drain(4000);
  check(mode_flips >= 2, "direction never changed under mixed traffic");
  $display("random_mix: %0d columns, %0d ACT, %0d PRE, %0d auto-precharge, %0d flips, max wait %0d",
           col_cmds, act_cmds, pre_cmds, ap_cmds, mode_flips, max_wait);
endtask

task automatic test_random_read();
  longint start_cols;
  longint start_cycle;
  random_traffic = 1'b1;
  rd_percent     = 100;
  enq_percent    = 100;
  rows_per_bank  = 65536;
  start();
  run_cycles(2000);
  start_cols  = col_cmds;
  start_cycle = cycle;
  run_cycles(10000);
  $display("random_read: column utilization %0d percent, %0d ACT",
           (col_cmds - start_cols) * 100 / (cycle - start_cycle), act_cmds);
  drain(4000);
endtask

task automatic test_starve_stress();
  random_traffic = 1'b1;
  enq_percent    = 90;
  rows_per_bank  = 8;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    dom_cfg[d].starve = 16'(40 + 20 * d);
  end
  start();
  run_cycles(15000);
  drain(4000);
  $display("starve_stress: %0d columns, max wait %0d", col_cmds, max_wait);
endtask

// ===========================================================================
// Order inside a class
// ===========================================================================
function automatic void shuffled_groups(ref int order[8]);
  for (int g = 0; g < NUM_BG; g++) begin
    order[g] = g;
  end
  order.shuffle();
endfunction

task automatic test_oldest_first();
  int order[8];
  ctrl.enable = 1'b0;
  start();
  shuffled_groups(order);
  for (int g = 0; g < NUM_BG; g++) begin
    preload_open(bank_index(0, g, 0), 1);
  end
  for (int n = 0; n < NUM_BG; n++) begin
    push(1'b0, 0, bank_index(0, order[n], 0), 1, n, 1'b0);
  end
  wait_fifo();
  run_cycles(4);
  ctrl.enable <= 1'b1;
  run_cycles(40);
  check(grant_order.size() == NUM_BG, $sformatf("%0d column grants", grant_order.size()));
  for (int n = 0; n < grant_order.size(); n++) begin
    check(ent[grant_order[n]].bank == bank_index(0, order[n], 0), $sformatf(
          "column grant %0d out of age order", n));
  end
endtask

task automatic test_act_oldest();
  int order[8];
  ctrl.enable = 1'b0;
  start();
  shuffled_groups(order);
  for (int n = 0; n < NUM_BG; n++) begin
    push(1'b0, 0, bank_index(0, order[n], 2), 3, n, 1'b0);
  end
  wait_fifo();
  run_cycles(4);
  ctrl.enable <= 1'b1;
  run_cycles(60);
  check(act_order.size() == NUM_BG, $sformatf("%0d ACT grants", act_order.size()));
  for (int n = 0; n < act_order.size(); n++) begin
    check(ent[act_order[n]].bank == bank_index(0, order[n], 2), $sformatf(
          "ACT grant %0d out of age order", n));
  end
  drain(200);
endtask

// ===========================================================================
// Auto-precharge and row-hit first
// ===========================================================================
task automatic test_auto_pre();
  int bank;
  bank = bank_index(1, 3, 1);
  ctrl.enable = 1'b0;
  start();
  preload_open(bank, 9);
  for (int n = 0; n < 3; n++) begin
    push(1'b0, 0, bank, 9, n, 1'b0);
  end
  wait_fifo();
  ctrl.enable <= 1'b1;
  run_cycles(30);
  check(ap_cmds == 1, $sformatf("%0d auto-precharges for three hits", ap_cmds));
  check(grant_order.size() == 3, "three hits not served");

  // A queued write hit keeps the row open for the read
  ctrl.enable <= 1'b0;
  run_cycles(40);
  preload_open(bank, 11);
  push(1'b1, 1, bank, 11, 40, 1'b0);
  push(1'b0, 0, bank, 11, 41, 1'b0);
  wait_fifo();
  ap_cmds = 0;
  ctrl.enable <= 1'b1;
  run_cycles(20);
  check(ap_cmds == 0, "read closed a row that a queued write hits");
  drain(500);
  check(ap_cmds == 1, "last hit did not close the row");
endtask

task automatic test_row_hit_first();
  int     bank;
  longint miss_cycle;
  longint last_hit;
  bank = bank_index(0, 5, 3);
  ctrl.enable = 1'b0;
  start();
  preload_open(bank, 1);
  push(1'b0, 1, bank, 2, 0, 1'b0);
  for (int n = 1; n < 7; n++) begin
    push(1'b0, 0, bank, 1, n, 1'b0);
  end
  wait_fifo();
  ctrl.enable <= 1'b1;
  miss_cycle = -1;
  last_hit   = -1;
  for (int n = 0; n < 200; n++) begin
    @(posedge clk);
    if (row_grant.valid && miss_cycle < 0) begin
      miss_cycle = cycle;
    end
    if (col_grant.valid && ent[slot_of(col_grant.is_write, int'(col_grant.entry))].row == 1) begin
      last_hit = cycle;
    end
  end
  check(miss_cycle > last_hit && last_hit > 0, "miss served before the queued hits");

  // A starving miss takes the bank while hits keep arriving
  dom_cfg[1].starve <= 16'd30;
  miss_cycle = -1;
  for (int n = 0; n < 300; n++) begin
    if (n < 250 && count_dom(1'b0, 0) < 12) begin
      push(1'b0, 0, bank, 2, n % 64, 1'b0);
    end
    if (n == 20) begin
      push(1'b0, 1, bank, 4, 0, 1'b0);
    end
    @(posedge clk);
    if (row_grant.valid && !row_grant.is_act && miss_cycle < 0) begin
      miss_cycle = n - 20;
    end
  end
  check(miss_cycle > 25 && miss_cycle < 100, $sformatf(
        "starving miss precharged after %0d cycles", miss_cycle));
  drain(1000);
endtask

// A write and a read of domain 1 share a row of one bank, and a younger read
// of domain 0 wants the other row. Domain 1 has weight 0, so once the three
// are queued and the scheduler is enabled, the read of domain 0 opens its row
// first. The write is then the head, closes that row
// and opens its own, which the older read hits. Once the write is served the
// read hit is the oldest starving entry, while write mode lasts a few cycles
// more and no queued hit of that direction holds the row against the miss.
// The row of the read hit must stay open until its column command.
// Readiness follows the bank state alone, as in the formal harness.
task automatic test_head_row_kept();
  int     bank;
  longint write_col;
  longint hit_col;
  bank              = bank_index(0, 0, 0);
  free_ready        = 1'b1;
  ctrl.wq_high      = 6'd1;
  ctrl.wq_low       = 6'd0;
  ctrl.rd_idle      = 16'd4;
  dom_cfg[0].weight = 8'd2;
  dom_cfg[1].weight = 8'd0;
  dom_cfg[0].starve = 16'd3;
  dom_cfg[1].starve = 16'd3;
  ctrl.enable       = 1'b0;
  start();
  push(1'b1, 1, bank, 1, 0, 1'b0);
  push(1'b0, 1, bank, 1, 1, 1'b0);
  push(1'b0, 0, bank, 0, 2, 1'b0);
  wait_fifo();
  ctrl.enable <= 1'b1;
  run_cycles(80);

  write_col = -1;
  hit_col   = -1;
  foreach (col_log[n]) begin
    if (ent[col_log[n].entry].is_write && write_col < 0) begin
      write_col = col_log[n].cycle;
    end
    if (!ent[col_log[n].entry].is_write && ent[col_log[n].entry].row == 1 && hit_col < 0) begin
      hit_col = col_log[n].cycle;
    end
  end
  check(write_col >= 0 && hit_col > write_col, $sformatf(
        "write served in cycle %0d, read hit in cycle %0d", write_col, hit_col));
  foreach (row_log[n]) begin
    if ($test$plusargs("TRACE")) begin
      $display("cycle %0d %s bank %0d entry %0d", row_log[n].cycle, row_log[n].cmd.name(),
               row_log[n].bank, row_log[n].entry);
    end
    check(!(row_log[n].cycle > write_col && row_log[n].cycle < hit_col), $sformatf(
          "%s of entry %0d on the bus in cycle %0d closes the row of the read hit", row_log[n].cmd.name(),
          row_log[n].entry, row_log[n].cycle));
  end
  $display("head_row_kept: write served in cycle %0d, read hit in cycle %0d", write_col, hit_col);
  drain(200);
endtask

// ===========================================================================
// Direction
// ===========================================================================
function automatic void read_backlog();
  backlog_target[0] = 16;
  rows_per_bank     = 4;
endfunction

task automatic test_dir_high();
  int waited;
  int write_count;
  dom_cfg[1].wr_cap = 6'd32;
  read_backlog();
  start();
  run_cycles(50);
  for (int n = 0; n < 20; n++) begin
    push(1'b1, 1, $urandom_range(NUM_BANKS - 1, 0), 7, n, 1'b0);
  end
  run_cycles(200);
  check(!write_mode && mode_flips == 0, "write mode below the high watermark");
  for (int n = 0; n < 8; n++) begin
    push(1'b1, 1, $urandom_range(NUM_BANKS - 1, 0), 7, 20 + n, 1'b0);
  end
  wait_mode(1'b1, 200, waited);
  check(write_mode, "no write mode at the high watermark");
  wait_mode(1'b0, 600, waited);
  write_count = pending_writes();
  check(!write_mode, "write mode kept after draining");
  check(write_count <= int'(ctrl.wq_low), $sformatf("read mode with %0d writes", write_count));
  drain(2000);
endtask

task automatic test_dir_urgent();
  int waited;
  read_backlog();
  start();
  run_cycles(50);
  push(1'b1, 1, bank_index(1, 2, 2), 6, 5, 1'b0);
  wait_fifo();
  run_cycles(100);
  check(!write_mode, "write mode with one plain write");
  push(1'b0, 2, bank_index(1, 2, 2), 6, 5, 1'b0);
  wait_mode(1'b1, 60, waited);
  check(write_mode, "no write mode for an urgent write");
  drain(2000);
endtask

task automatic test_dir_starve();
  int waited;
  read_backlog();
  dom_cfg[1].starve = 16'd60;
  start();
  run_cycles(50);
  push(1'b1, 1, bank_index(0, 4, 0), 6, 5, 1'b0);
  wait_fifo();
  wait_mode(1'b1, 200, waited);
  check(write_mode, "no write mode for a starving write");
  check(waited >= 50, $sformatf("write mode after %0d cycles, before starving", waited));
  drain(2000);
endtask

task automatic test_dir_cap();
  int waited;
  read_backlog();
  start();
  run_cycles(50);
  push(1'b1, 1, bank_index(0, 4, 0), 6, 5, 1'b0);
  wait_fifo();
  run_cycles(50);
  check(!write_mode, "write mode with one plain write");
  force_cap[1] = 1'b1;
  wait_mode(1'b1, 40, waited);
  check(write_mode, "no write mode for a domain at its write cap");
  force_cap[1] = 1'b0;
  drain(2000);
endtask

function automatic int pending_writes();
  int count;
  count = 0;
  for (int k = RQ_DEPTH; k < NUM_ENTRIES; k++) begin
    count += int'(ent[k].valid && ent[k].pending);
  end
  return count;
endfunction

// Six writes sit below a cap of 32 until the cap drops to 8, so every one of
// them is queued when the turn starts. The turn's length in cycles is returned.
task automatic run_cap_turn(output int turn);
  int waited;
  dom_cfg[1].wr_cap = 6'd32;
  read_backlog();
  start();
  run_cycles(50);
  for (int n = 0; n < 6; n++) begin
    push(1'b1, 1, bank_index(1, n, 1), 9, n, 1'b0);
  end
  wait_fifo();
  run_cycles(50);
  check(!write_mode, "write mode below the cap");
  dom_cfg[1].wr_cap = 6'd8;
  wait_mode(1'b1, 40, waited);
  check(write_mode, "no write mode for a domain at its write cap");
  wait_mode(1'b0, 400, turn);
  check(!write_mode, "write mode kept after the turn");
endtask

task automatic test_dir_cap_turn();
  int turn;
  int left;
  run_cap_turn(turn);
  run_cycles(2);
  left = pending_writes();
  check(left == 0, $sformatf("read mode with %0d writes of the capped domain left", left));
  check(mode_flips == 2, $sformatf("%0d direction changes for one turn", mode_flips));
  drain(2000);
endtask

task automatic test_dir_cap_share();
  int     waited;
  int     turn;
  longint turn_end;
  longint gap;
  dom_cfg[0].weight = 8'd30;
  run_cap_turn(turn);
  turn_end = cycle;

  // Refill to the cap at once
  dom_cfg[1].wr_cap = 6'd32;
  for (int n = 0; n < 6; n++) begin
    push(1'b1, 1, bank_index(1, n, 2), 11, n, 1'b0);
  end
  wait_fifo();
  dom_cfg[1].wr_cap = 6'd8;
  wait_mode(1'b1, 4000, waited);
  check(write_mode, "no second turn for a domain at its write cap");
  gap = cycle - turn_end;
  check(gap >= 30 * longint'(turn) - 30, $sformatf(
        "second turn %0d cycles after a turn of %0d cycles at weight 1 against 30", gap, turn));
  $display("dir_cap_share: turn of %0d cycles, second turn %0d cycles later", turn, gap);
  run_cycles(1);
  check(mode_flips == 3, $sformatf("%0d direction changes up to the second turn", mode_flips));
  drain(3000);
endtask

task automatic test_dir_idle();
  int waited;
  start();
  run_cycles(20);
  push(1'b1, 1, bank_index(0, 4, 0), 6, 5, 1'b0);
  push(1'b1, 1, bank_index(1, 4, 0), 6, 5, 1'b0);
  wait_mode(1'b1, 200, waited);
  check(write_mode, "no write mode after the read idle time");
  check(waited >= int'(ctrl.rd_idle), $sformatf("write mode after %0d idle cycles", waited));
  drain(500);
endtask

task automatic test_dir_no_write();
  int bank;
  bank = bank_index(0, 1, 1);
  ctrl.wq_high = 6'd2;
  ctrl.wq_low = 6'd0;
  dom_cfg[1].wr_cap = 6'd32;
  start();
  for (int n = 0; n < 12; n++) begin
    push(1'b0, 0, bank_index(1, n % 8, 0), 5, n, 1'b0);
  end
  push(1'b0, 0, bank, 3, 7, 1'b0);
  for (int n = 0; n < 3; n++) begin
    push(1'b1, 1, bank, 3, 7, 1'b0);
  end
  drain(2000);
  run_cycles(40);
  check(mode_flips >= 3, $sformatf("%0d direction changes for writes behind a read", mode_flips));
  check(!write_mode, "write mode kept with no writes");
endtask

task automatic test_dir_throttled();
  int waited;
  ctrl.wq_high = 6'd4;
  dom_cfg[1].wr_cap = 6'd32;
  read_backlog();
  for (int b = 0; b < NUM_BANKS; b++) begin
    throttle_pair[1][b] = 1'b1;
  end
  start();
  run_cycles(50);
  for (int n = 0; n < 8; n++) begin
    push(1'b1, 1, bank_index(1, n, 3), 12, n, 1'b0);
  end
  run_cycles(600);
  check(mode_flips == 0, $sformatf("%0d direction changes for throttled writes", mode_flips));
  for (int b = 0; b < NUM_BANKS; b++) begin
    throttle_pair[1][b] = 1'b0;
  end
  wait_mode(1'b1, 60, waited);
  check(write_mode, "no write mode once the writes are released");
  drain(2000);
endtask

// ===========================================================================
// Shares and enable
// ===========================================================================
// Two backlogged read domains with weights 3 and 1, each holding reads in
// proportion to its weight, and a third domain whose only write never becomes
// eligible. The ratio of column commands must be 3 within 10 percent.
task automatic test_share_3to1();
  longint base0;
  longint base1;
  real    ratio;
  dom_cfg[0].weight = 8'd3;
  dom_cfg[1].weight = 8'd1;
  dom_cfg[2].weight = 8'd1;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    dom_cfg[d].starve = 16'hFFFF;
  end
  backlog_target[0] = 42;
  backlog_target[1] = 14;
  rows_per_bank     = 2;
  start();
  push(1'b1, 2, bank_index(1, 7, 3), 2, 0, 1'b1);
  run_cycles(2000);
  base0 = col_by_dom[0];
  base1 = col_by_dom[1];
  run_cycles(12000);
  ratio = real'(col_by_dom[0] - base0) / real'(col_by_dom[1] - base1);
  $display("share_3to1: domain 0 %0d, domain 1 %0d, ratio %0.3f", col_by_dom[0] - base0,
           col_by_dom[1] - base1, ratio);
  check(ratio >= 2.7 && ratio <= 3.3, $sformatf("share ratio %0.3f outside 2.7 to 3.3", ratio));
  backlog_target[0] = 0;
  backlog_target[1] = 0;
  run_cycles(3000);
endtask

// Backlogged read domains with equal queue depths and random rows, so nearly
// every read needs its own ACT. Each domain's share of the column commands
// must match its weight within SHARE_TOL.
localparam real SHARE_TOL = 0.05;

task automatic share_equal(string name, int weights[], int depth);
  longint base [NUM_DOMAINS];
  longint count[NUM_DOMAINS];
  longint total;
  int     weight_sum;
  weight_sum = 0;
  foreach (weights[d]) begin
    dom_cfg[d].weight = 8'(weights[d]);
    backlog_target[d] = depth;
    weight_sum += weights[d];
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    dom_cfg[d].starve = 16'hFFFF;
  end
  rows_per_bank = 65536;
  start();
  run_cycles(2000);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    base[d] = col_by_dom[d];
  end
  run_cycles(12000);
  total = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    count[d] = col_by_dom[d] - base[d];
    total += count[d];
  end
  $display("%s: column utilization %0.3f", name, real'(total) / 12000.0);
  foreach (weights[d]) begin
    real share;
    real expected;
    share    = real'(count[d]) / real'(total);
    expected = real'(weights[d]) / real'(weight_sum);
    $display("%s: domain %0d weight %0d, %0d columns, share %0.3f, expected %0.3f", name, d,
             weights[d], count[d], share, expected);
    check(share >= expected * (1.0 - SHARE_TOL) && share <= expected * (1.0 + SHARE_TOL),
          $sformatf("domain %0d share %0.3f, expected %0.3f", d, share, expected));
  end
  drain(4000);
endtask

task automatic test_share_3to1_equal();
  share_equal("share_3to1_equal", '{3, 1}, 24);
endtask

task automatic test_share_2to1();
  share_equal("share_2to1", '{2, 1}, 24);
endtask

task automatic test_share_1to1to2();
  share_equal("share_1to1to2", '{1, 1, 2}, 16);
endtask

function automatic int queued_dom(int domain);
  int n;
  n = 0;
  foreach (enq_fifo[k]) begin
    n += int'(enq_fifo[k].domain == domain);
  end
  return n;
endfunction

// Three domains keep one row open in every bank group of rank 0 with streams
// of hits, and a fourth domain reads other rows of the same banks. Its misses
// wait for the hits until they starve, and meanwhile they must not hold back
// the activations of the streaming domains.
task automatic test_share_rowhit();
  dom_cfg[3].starve = 16'd256;
  start();
  for (int n = 0; n < 12000; n++) begin
    if (count_dom(1'b0, 3) + queued_dom(3) < 4) begin
      push(1'b0, 3, bank_index(0, $urandom_range(NUM_BG - 1, 0), 0), $urandom_range(200, 2),
           $urandom_range(63, 0), 1'b0);
    end
    for (int d = 0; d < 3; d++) begin
      if (count_dom(1'b0, d) + queued_dom(d) < 12) begin
        push(1'b0, d, bank_index(0, $urandom_range(NUM_BG - 1, 0), 0), 1, $urandom_range(63, 0),
             1'b0);
      end
    end
    @(posedge clk);
  end
  for (int d = 0; d < 4; d++) begin
    $display("share_rowhit: domain %0d worst wait %0d cycles, %0d columns", d, max_wait_dom[d],
             col_by_dom[d]);
  end
  for (int d = 0; d < 3; d++) begin
    check(max_wait_dom[d] < longint'(dom_cfg[d].starve), $sformatf(
          "hit stream of domain %0d waited %0d cycles", d, max_wait_dom[d]));
  end
  check(col_by_dom[3] > 0, "the misses of domain 3 were never served");
  check(max_wait_dom[3] < longint'(dom_cfg[3].starve) + SERVICE, $sformatf(
        "misses of domain 3 waited %0d cycles", max_wait_dom[3]));
  drain(4000);
endtask

task automatic test_disable();
  ctrl.enable = 1'b0;
  random_traffic = 1'b1;
  start();
  run_cycles(300);
  check(col_cmds == 0 && act_cmds == 0, "commands while disabled");
  ctrl.enable <= 1'b1;
  run_cycles(2000);
  check(col_cmds > 0, "nothing served after enable");
  drain(3000);
endtask

// ===========================================================================
// Dispatch
// ===========================================================================
task automatic run_test(string name);
  case (name)
    "random_mix":    test_random_mix();
    "random_read":   test_random_read();
    "starve_stress": test_starve_stress();
    "oldest_first":  test_oldest_first();
    "act_oldest":    test_act_oldest();
    "auto_pre":      test_auto_pre();
    "row_hit_first": test_row_hit_first();
    "head_row_kept": test_head_row_kept();
    "dir_high":      test_dir_high();
    "dir_urgent":    test_dir_urgent();
    "dir_starve":    test_dir_starve();
    "dir_cap":       test_dir_cap();
    "dir_cap_turn":  test_dir_cap_turn();
    "dir_cap_share": test_dir_cap_share();
    "dir_idle":      test_dir_idle();
    "dir_no_write":  test_dir_no_write();
    "dir_throttled": test_dir_throttled();
    "share_3to1":    test_share_3to1();
    "share_3to1_equal": test_share_3to1_equal();
    "share_2to1":    test_share_2to1();
    "share_1to1to2": test_share_1to1to2();
    "share_rowhit":  test_share_rowhit();
    "disable":       test_disable();
    default:         fail($sformatf("unknown test %s", name));
  endcase
endtask
