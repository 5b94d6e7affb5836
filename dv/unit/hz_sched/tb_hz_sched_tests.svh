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
  random_lag      = 1'b1;
  start();
  run_cycles(20000);
  random_blocks   = 1'b0;
  random_throttle = 1'b0;
  random_lag      = 1'b0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      throttle_pair[d][b] = 1'b0;
    end
  end
  col_block  <= '0;
  act_block  <= '0;
  act_stop   <= 1'b0;
  bank_block <= '0;
  act_lag    <= '0;
  drain(4000);
  check(mode_flips >= 2, "direction never changed under mixed traffic");
  check(lag_grants > 0, "no row grant right after an activation lag");
  $display("random_mix: %0d columns, %0d ACT, %0d PRE, %0d auto-precharge, %0d flips, max wait %0d",
           col_cmds, act_cmds, pre_cmds, ap_cmds, mode_flips, max_wait);
  $display("random_mix: %0d activation lags, %0d row grants in the cycle after a lag", lag_holds,
           lag_grants);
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

// Hits granted to row 1 of the bank before its first row command
task automatic hits_before_pre(int bank, int limit, output int hits);
  bit pre_seen;
  hits     = 0;
  pre_seen = 1'b0;
  for (int n = 0; n < limit; n++) begin
    @(posedge clk);
    if (row_grant.valid &&
        ent[slot_of(row_grant.is_write, int'(row_grant.entry))].bank == bank) begin
      pre_seen = 1'b1;
    end
    if (!pre_seen && col_grant.valid &&
        ent[slot_of(col_grant.is_write, int'(col_grant.entry))].bank == bank &&
        ent[slot_of(col_grant.is_write, int'(col_grant.entry))].row == 1) begin
      hits++;
    end
  end
  check(pre_seen, "miss never took the bank");
endtask

// A miss waits for the queued hits of its bank, but for no more than HIT_CAP
// of them, also while hits keep arriving
task automatic test_row_hit_first();
  int bank;
  int hits;
  bank = bank_index(0, 5, 3);
  ctrl.enable = 1'b0;
  start();
  preload_open(bank, 1);
  push(1'b0, 1, bank, 2, 0, 1'b0);
  for (int n = 1; n < HIT_CAP; n++) begin
    push(1'b0, 0, bank, 1, n, 1'b0);
  end
  wait_fifo();
  ctrl.enable <= 1'b1;
  hits_before_pre(bank, 150, hits);
  check(hits == HIT_CAP - 1, $sformatf("miss precharged after %0d of %0d hits", hits, HIT_CAP - 1));
  drain(500);

  ctrl.enable <= 1'b0;
  run_cycles(4);
  preload_open(bank, 1);
  push(1'b0, 1, bank, 2, 0, 1'b0);
  for (int n = 1; n <= 2 * HIT_CAP; n++) begin
    push(1'b0, 0, bank, 1, n, 1'b0);
  end
  wait_fifo();
  ctrl.enable <= 1'b1;
  hits_before_pre(bank, 200, hits);
  check(hits == HIT_CAP, $sformatf("miss precharged after %0d of %0d hits", hits, 2 * HIT_CAP));
  drain(500);

  ctrl.enable <= 1'b0;
  run_cycles(4);
  preload_open(bank, 1);
  for (int n = 0; n < 2 * HIT_CAP; n++) begin
    push(1'b0, 0, bank, 1, n, 1'b0);
  end
  wait_fifo();
  ctrl.enable <= 1'b1;
  run_cycles(10);
  push(1'b0, 1, bank, 2, 0, 1'b0);
  fork
    hits_before_pre(bank, 200, hits);
    for (int n = 0; n < 150; n++) begin
      if (count_dom(1'b0, 0) < 2 * HIT_CAP) begin
        push(1'b0, 0, bank, 1, 2 * HIT_CAP + n % 40, 1'b0);
      end
      @(posedge clk);
    end
  join
  check(hits == HIT_CAP, $sformatf(
        "miss precharged after %0d hits that kept arriving", hits));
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
// Solo turns that wait for hits
// ===========================================================================
localparam int MODE_HOLD   = 16;
localparam int TRIGGER_GAP = 16 * MODE_HOLD;
localparam int STALL_LIMIT = 2 * MODE_HOLD;
// The direction logic sees a served write through the stage 1 summaries and
// its own registers, so a stalled turn may last this much past STALL_LIMIT
localparam int STALL_SLACK = 4;

// First bus cycle from `from` on with a column command of entry k, or -1
function automatic longint col_bus_cycle(int k, longint from);
  foreach (col_log[n]) begin
    if (col_log[n].entry == k && col_log[n].cycle >= from) begin
      return col_log[n].cycle;
    end
  end
  return -1;
endfunction

// First bus cycle from `from` on with an ACT of entry k, or -1
function automatic longint act_bus_cycle(int k, longint from);
  foreach (row_log[n]) begin
    if (row_log[n].entry == k && row_log[n].cmd == CMD_ACT && row_log[n].cycle >= from) begin
      return row_log[n].cycle;
    end
  end
  return -1;
endfunction

// Write column commands on the bus in cycles from..to
function automatic int writes_served(longint from, longint to);
  int count;
  count = 0;
  foreach (col_log[n]) begin
    count += int'(col_log[n].cycle >= from && col_log[n].cycle <= to &&
                  ent[col_log[n].entry].is_write);
  end
  return count;
endfunction

// Row open for a few cycles only, so tRAS still holds its PRE
function automatic void open_recent(int bank, int row);
  preload_open(bank, row);
  t_act[bank] = 8 * cycle;
endfunction

// Bank closed shortly after an ACT, so tRC holds the next ACT
function automatic void closed_recent(int bank, longint age);
  bank_open[bank] = 1'b0;
  t_act[bank]     = 8 * cycle - age;
  t_pre[bank]     = t_act[bank] + T_RAS;
  close_bank(bank);
endfunction

// A capped domain whose three writes miss in one bank, beside a read backlog,
// gets no write mode while the bank is held not ready. After the release each
// turn starts with one of the writes a hit and serves that write alone. Then
// the capped write wins the row pick tie against reads of the same class in
// read mode, except while the trigger gap runs.
task automatic test_dir_cap_ready();
  int     bank;
  int     waited;
  int     write_entry;
  int     turns;
  int     acts;
  longint turn_start;
  longint turn_end;
  bit     hit_at_start;

  bank         = bank_index(1, 3, 2);
  rank_mask    = 1;
  ctrl.rd_idle = 16'd2000;
  read_backlog();
  start();
  run_cycles(50);

  // Writes at the cap that cannot open their row
  slow_bank    = bank;
  force_cap[1] = 1'b1;
  for (int n = 0; n < 3; n++) begin
    push(1'b1, 1, bank, 9 + n, n, 1'b0);
  end
  wait_fifo();
  run_cycles(300);
  check(mode_flips == 0, $sformatf(
        "%0d direction changes while every capped write misses", mode_flips));

  // One write per turn, each turn opened by a hit
  slow_bank = -1;
  turns     = 0;
  while (pending_writes() > 0 && turns < 4) begin
    wait_mode(1'b1, 400, waited);
    if (!write_mode) begin
      break;
    end
    turn_start   = cycle;
    hit_at_start = 1'b0;
    for (int k = RQ_DEPTH; k < NUM_ENTRIES; k++) begin
      hit_at_start |= ent[k].valid && ent[k].pending && ent[k].hit;
    end
    check(hit_at_start, $sformatf("turn %0d started with every capped write missing", turns));
    wait_mode(1'b0, 200, waited);
    turn_end = cycle;
    turns++;
    run_cycles(2);
    check(writes_served(turn_start, turn_end + 2) == 1, $sformatf(
          "turn %0d served %0d writes that miss in one bank", turns,
          writes_served(turn_start, turn_end + 2)));
    $display("dir_cap_ready: turn %0d from cycle %0d to %0d", turns, turn_start, turn_end);
  end
  check(turns == 3, $sformatf("%0d turns for three writes that miss in one bank", turns));
  check(pending_writes() == 0, $sformatf("%0d capped writes left", pending_writes()));

  // Tie of the row pick once the gap and debt allow
  backlog_target[0] = 0;
  drain(2000);
  run_cycles(TRIGGER_GAP);
  ctrl.enable <= 1'b0;
  run_cycles(4);
  for (int g = 1; g < NUM_BG; g++) begin
    push(1'b0, 0, bank_index(1, g, 0), 20 + g, g, 1'b0);
  end
  push(1'b1, 1, bank_index(1, 0, 0), 30, 0, 1'b0);
  wait_fifo();
  write_entry = find_entry(1'b1, 1, bank_index(1, 0, 0), 30);
  acts        = act_order.size();
  ctrl.enable <= 1'b1;
  wait_mode(1'b1, 60, waited);
  turn_start = cycle;
  check(write_mode, "no turn for the capped write");
  check(act_order.size() > acts && act_order[acts] == write_entry,
        "a read won the row pick tie against the capped write");
  check(ent[write_entry].hit, "turn started with the capped write missing");
  wait_mode(1'b0, 100, waited);
  turn_end = cycle;

  // No tie won while the gap runs
  drain(500);
  ctrl.enable <= 1'b0;
  run_cycles(4);
  for (int g = 1; g < NUM_BG; g++) begin
    push(1'b0, 0, bank_index(1, g, 1), 40 + g, g, 1'b0);
  end
  push(1'b1, 1, bank_index(1, 0, 1), 50, 0, 1'b0);
  wait_fifo();
  acts = act_order.size();
  ctrl.enable <= 1'b1;
  run_cycles(10);
  check(act_order.size() > acts && !ent[act_order[acts]].is_write,
        "the capped write won a row pick tie during the trigger gap");
  wait_mode(1'b1, 2 * TRIGGER_GAP, waited);
  check(write_mode, "no turn after the trigger gap");
  check(cycle - turn_end >= TRIGGER_GAP, $sformatf(
        "turn %0d cycles after the last, inside the trigger gap", cycle - turn_end));
  force_cap[1] = 1'b0;
  drain(500);
endtask

// A solo turn whose set holds A1, a hit in bank X, A2, a miss behind it in X,
// and misses B and C in banks Y and Z that wait for tRC. B and C are served in
// the turn. A2 waits out the write recovery of A1, tRP and tRCD, so it is left
// for a later turn that starts with A2 a hit, after the trigger gap that the
// first turn starts because it served writes of its set. Weights of 0 make no
// debt, and weights of 40 and 1 make a debt of 41 per cycle of the first turn,
// which outlasts the gap.
task automatic turn_bank_round(int row, output longint turn, output longint wait_cycles);
  int     x;
  int     y;
  int     z;
  int     entry_a1;
  int     entry_a2;
  int     entry_b;
  int     entry_c;
  int     waited;
  longint first_start;
  longint first_end;
  longint second_start;
  longint second_end;

  x = bank_index(1, 2, 1);
  y = bank_index(1, 4, 1);
  z = bank_index(1, 6, 1);

  // Grants in flight would show after the enable drops
  drain(2000);
  ctrl.enable <= 1'b0;
  read_backlog();
  run_cycles(20);
  push(1'b1, 1, x, row, 0, 1'b0);
  push(1'b1, 1, x, row + 1, 1, 1'b0);
  push(1'b1, 1, y, row, 2, 1'b0);
  push(1'b1, 1, z, row, 3, 1'b0);
  wait_fifo();
  entry_a1 = find_entry(1'b1, 1, x, row);
  entry_a2 = find_entry(1'b1, 1, x, row + 1);
  entry_b  = find_entry(1'b1, 1, y, row);
  entry_c  = find_entry(1'b1, 1, z, row);

  // A1 hits a fresh row, so tRAS keeps A2's PRE off it until write mode
  open_recent(x, row);
  closed_recent(y, 50);
  closed_recent(z, 50);
  force_cap[1] = 1'b1;
  ctrl.enable <= 1'b1;

  // First turn
  wait_mode(1'b1, 40, waited);
  first_start = cycle;
  check(write_mode, "no turn for the capped writes");
  wait_mode(1'b0, 200, waited);
  first_end = cycle;
  check(!write_mode, "first turn kept");
  check(ent[entry_a1].granted, "A1 not served in the first turn");
  check(ent[entry_b].granted && ent[entry_c].granted,
        "misses of the other banks not served in the first turn");
  check(ent[entry_a2].pending && !ent[entry_a2].granted,
        "A2 served in the first turn behind A1 in its bank");

  // Later turn for A2
  wait_mode(1'b1, 3000, waited);
  second_start = cycle;
  check(write_mode, "no turn for A2");
  check(ent[entry_a2].pending && ent[entry_a2].hit, "turn for A2 started while A2 missed");
  check(second_start - first_end >= TRIGGER_GAP, $sformatf(
        "turn for A2 %0d cycles after the first, inside the trigger gap", second_start - first_end));
  wait_mode(1'b0, 200, waited);
  second_end = cycle;
  run_cycles(2);
  check(col_bus_cycle(entry_a2, second_start) >= 0, "A2 not served in its turn");
  turn        = first_end - first_start;
  wait_cycles = second_start - first_end;
  $display("dir_turn_bank: first turn %0d to %0d, A2 served in cycle %0d, turn %0d to %0d",
           first_start, first_end, col_bus_cycle(entry_a2, second_start), second_start,
           second_end);
  force_cap[1] = 1'b0;
endtask

task automatic test_dir_turn_bank();
  longint turn;
  longint wait_cycles;
  rank_mask         = 1;
  ctrl.rd_idle      = 16'd2000;
  dom_cfg[0].weight = 8'd0;
  dom_cfg[1].weight = 8'd0;
  ctrl.enable       = 1'b0;
  start();
  turn_bank_round(5, turn, wait_cycles);

  // Debt of the later turn, at most a few cycles off the turn as seen here
  run_cycles(TRIGGER_GAP + 50);
  dom_cfg[0].weight = 8'd40;
  dom_cfg[1].weight = 8'd1;
  turn_bank_round(7, turn, wait_cycles);
  check(41 * (turn - 2) > TRIGGER_GAP, $sformatf(
        "first turn of %0d cycles too short for its debt to outlast the gap", turn));
  check(wait_cycles >= 41 * (turn - 2), $sformatf(
        "turn for A2 %0d cycles after a turn of %0d cycles at weight 1 against 41", wait_cycles,
        turn));
  check(wait_cycles <= 41 * (turn + 2) + 100, $sformatf(
        "turn for A2 %0d cycles after a turn of %0d cycles at weight 1 against 41, past its debt",
        wait_cycles, turn));
  drain(2000);
endtask

// A solo turn serves W1, a hit, while W2 in a fresh bank that is held not
// ready cannot be served. The turn ends STALL_LIMIT to STALL_LIMIT +
// STALL_SLACK cycles after W1.
task automatic test_dir_turn_stall();
  int     x;
  int     y;
  int     entry_w1;
  int     entry_w2;
  int     waited;
  longint turn_start;
  longint turn_end;
  longint served_at;

  x            = bank_index(1, 2, 1);
  y            = bank_index(1, 5, 1);
  rank_mask    = 1;
  ctrl.rd_idle = 16'd2000;
  ctrl.enable  = 1'b0;
  read_backlog();
  start();
  run_cycles(20);
  push(1'b1, 1, x, 5, 0, 1'b0);
  push(1'b1, 1, y, 5, 1, 1'b0);
  wait_fifo();
  entry_w1 = find_entry(1'b1, 1, x, 5);
  entry_w2 = find_entry(1'b1, 1, y, 5);
  preload_open(x, 5);
  slow_bank    = y;
  force_cap[1] = 1'b1;
  ctrl.enable <= 1'b1;

  wait_mode(1'b1, 40, waited);
  turn_start = cycle;
  check(write_mode, "no turn for the capped writes");
  wait_mode(1'b0, 300, waited);
  turn_end  = cycle;
  served_at = col_bus_cycle(entry_w1, turn_start);
  check(!write_mode, "stalled turn kept");
  check(served_at >= 0 && served_at < turn_end, "W1 not served in the turn");
  check(ent[entry_w2].pending && !ent[entry_w2].granted, "W2 served while its bank was held");
  check(turn_end - served_at >= STALL_LIMIT, $sformatf(
        "turn ended %0d cycles after W1, STALL_LIMIT %0d", turn_end - served_at, STALL_LIMIT));
  check(turn_end - served_at <= STALL_LIMIT + STALL_SLACK, $sformatf(
        "turn ended %0d cycles after W1, STALL_LIMIT %0d", turn_end - served_at, STALL_LIMIT));
  $display("dir_turn_stall: W1 served in cycle %0d, turn %0d to %0d", served_at, turn_start,
           turn_end);
  slow_bank    = -1;
  force_cap[1] = 1'b0;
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
// Age order inside a (domain, bank) pair across the queues
// ===========================================================================
// Index of the valid entry of one queue with the given domain, bank and row
function automatic int find_entry(bit is_write, int domain, int bank, int row);
  for (int k = 0; k < NUM_ENTRIES; k++) begin
    if (ent[k].valid && ent[k].is_write == is_write && ent[k].domain == domain &&
        ent[k].bank == bank && ent[k].row == row) begin
      return k;
    end
  end
  return -1;
endfunction

// A write of a pair with one ACT per interval, queued ahead of eight reads of
// the same pair, takes the first ACT after the release. Then a read queued
// ahead of writes of its pair takes the bank's ACT in write mode.
task automatic test_pair_order();
  int     bank;
  int     other;
  int     wk;
  int     rk;
  int     acts_seen;
  longint write_done;

  bank = bank_index(0, 2, 1);
  dom_cfg[0].starve = 16'hFFFF;
  throttle_pair[0][bank] = 1'b1;
  start();
  push(1'b1, 0, bank, 100, 0, 1'b0);
  for (int n = 0; n < 8; n++) begin
    push(1'b0, 0, bank, n + 1, n, 1'b0);
  end
  wait_fifo();
  wk = find_entry(1'b1, 0, bank, 100);
  check(wk >= 0, "write not queued");

  // Interval of 200 cycles, throttled again after the pair's first ACT
  write_done = -1;
  acts_seen  = 0;
  for (int interval = 0; interval < 10; interval++) begin
    throttle_pair[0][bank] = 1'b0;
    for (int n = 0; n < 200; n++) begin
      @(posedge clk);
      while (acts_seen < act_order.size()) begin
        if (ent[act_order[acts_seen]].domain == 0 && ent[act_order[acts_seen]].bank == bank) begin
          if (interval == 0 && n < 40) begin
            check(ent[act_order[acts_seen]].is_write, "a younger read took the pair's ACT");
          end
          throttle_pair[0][bank] = 1'b1;
        end
        acts_seen++;
      end
      if (write_done < 0 && !ent[wk].pending) begin
        write_done = cycle;
      end
    end
    throttle_pair[0][bank] = 1'b1;
  end
  check(write_done >= 0 && write_done < 200, $sformatf("write served in cycle %0d", write_done));
  check(pending_count() == 0, $sformatf("%0d reads left after ten intervals", pending_count()));
  throttle_pair[0][bank] = 1'b0;
  drain(500);

  // A read of domain 1 queued ahead of its writes to the same bank, in a write
  // turn that the writes of domain 2 keep
  bank  = bank_index(1, 4, 2);
  other = bank_index(0, 6, 0);
  ctrl.enable <= 1'b0;
  bank_block[bank] <= 1'b1;
  run_cycles(4);
  preload_open(other, 3);
  push(1'b0, 1, bank, 5, 0, 1'b0);
  for (int n = 0; n < 25; n++) begin
    push(1'b1, 2, other, 3, n, 1'b0);
  end
  for (int n = 0; n < 3; n++) begin
    push(1'b1, 1, bank, 6 + n, n, 1'b0);
  end
  wait_fifo();
  rk = find_entry(1'b0, 1, bank, 5);
  check(rk >= 0, "read not queued");
  acts_seen = act_order.size();
  ctrl.enable <= 1'b1;
  for (int n = 0; n < 40 && !write_mode; n++) begin
    @(posedge clk);
  end
  check(write_mode, "no write turn");
  bank_block[bank] <= 1'b0;
  for (int n = 0; n < 60; n++) begin
    @(posedge clk);
  end
  for (int n = acts_seen; n < act_order.size(); n++) begin
    if (ent[act_order[n]].bank == bank) begin
      check(act_order[n] == rk, "a younger write took the bank ahead of the read of its pair");
      break;
    end
  end
  drain(3000);
endtask

// ===========================================================================
// Activation lag
// ===========================================================================
// Row grants to the two held banks over n posedges, and the first posedge
// that showed one for each of them
task automatic watch_rows(int bank_pre, int bank_act, int limit, output int first_pre,
                          output int first_act, output int others);
  first_pre = -1;
  first_act = -1;
  others    = 0;
  for (int n = 1; n <= limit; n++) begin
    @(posedge clk);
    if (row_grant.valid) begin
      int b;
      b = ent[slot_of(row_grant.is_write, int'(row_grant.entry))].bank;
      if (b == bank_pre && first_pre < 0) begin
        first_pre = n;
      end else if (b == bank_act && first_act < 0) begin
        first_act = n;
      end else if (b != bank_pre && b != bank_act) begin
        others++;
      end
    end
  end
endtask

// An open bank with a ready PRE for a waiting miss and a closed bank with a
// waiting ACT are held in the lag while a third bank opens. Once the bits
// drop, the first grant is seen on the third posedge, because stage 1 takes
// the bits and the grant register follows stage 2. The miss is then held
// again for its ACT until well past tRP.
task automatic test_act_lag_hold();
  int bank_pre;
  int bank_act;
  int bank_other;
  int hold;
  int first_pre;
  int first_act;
  int others;

  bank_pre    = bank_index(0, 1, 2);
  bank_act    = bank_index(1, 6, 0);
  bank_other  = bank_index(1, 3, 1);
  hold        = $urandom_range(8, 3);
  ctrl.enable = 1'b0;
  start();
  preload_open(bank_pre, 3);
  push(1'b0, 0, bank_pre, 4, 0, 1'b0);
  push(1'b0, 1, bank_act, 7, 1, 1'b0);
  push(1'b0, 2, bank_other, 9, 2, 1'b0);
  wait_fifo();

  // Held banks
  act_lag[bank_pre] <= 1'b1;
  act_lag[bank_act] <= 1'b1;
  run_cycles(2);
  ctrl.enable <= 1'b1;
  watch_rows(bank_pre, bank_act, hold, first_pre, first_act, others);
  check(first_pre < 0 && first_act < 0, $sformatf(
        "row grant to a held bank in %0d cycles of lag", hold));
  check(others == 1, $sformatf("%0d ACT grants to the bank outside the lag", others));

  // Release
  act_lag[bank_pre] <= 1'b0;
  act_lag[bank_act] <= 1'b0;
  watch_rows(bank_pre, bank_act, 6, first_pre, first_act, others);
  check(first_pre >= 0, "no PRE grant after the lag");
  check(first_act >= 0, "no ACT grant after the lag");
  check((first_pre == 3 || first_act == 3) && first_pre != first_act, $sformatf(
        "row grants on posedges %0d and %0d after the release, expected the first on 3", first_pre,
        first_act));
  $display("act_lag_hold: held %0d cycles, PRE on posedge %0d, ACT on posedge %0d after release",
           hold, first_pre, first_act);

  // ACT of the miss, held past its tRP
  act_lag[bank_pre] <= 1'b1;
  watch_rows(bank_pre, bank_act, 12, first_pre, first_act, others);
  check(first_pre < 0 && !bank_open[bank_pre], "ACT grant to the precharged bank in its lag");
  check(bank_ready.act[bank_pre], "precharged bank not ready for its ACT at the release");
  act_lag[bank_pre] <= 1'b0;
  watch_rows(bank_pre, bank_act, 10, first_pre, first_act, others);
  check(first_pre == 3, $sformatf("ACT grant on posedge %0d after the release, expected 3",
        first_pre));
  drain(300);
  check(act_cmds == 3 && pre_cmds == 1, $sformatf("%0d ACT and %0d PRE on the bus", act_cmds,
        pre_cmds));
endtask

// ===========================================================================
// Starvation bound at the live timing
// ===========================================================================
function automatic longint nck_cycles(int nck);
  return longint'((nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE);
endfunction

function automatic longint max2(longint a, longint b);
  return (a > b) ? a : b;
endfunction

// Service term of the bound of Scheduler 7.2 at the timing t
function automatic longint spec_service(timing_cfg_t t);
  longint act_loss;
  longint col_loss;
  longint drain_cyc;
  longint turn;
  longint row;
  longint entry;
  longint maint;
  longint abo;
  act_loss  = max2(1, max2(nck_cycles(int'(t.t_rrd_l)), nck_cycles(int'(t.t_faw))));
  col_loss  = max2(3, nck_cycles(int'(t.t_ccd_l_wr)));
  drain_cyc = nck_cycles(int'(t.t_cwl) + 8 + int'(t.t_wr));
  turn      = 16 + 6 + nck_cycles(int'(t.t_cwl) + 8 + int'(t.t_wtr_l));
  row       = 13 + act_loss + col_loss + drain_cyc + nck_cycles(int'(t.t_rp)) +
              nck_cycles(int'(t.t_rcd));
  entry     = max2(turn, row) + 1;
  maint     = drain_cyc + 3 + nck_cycles(int'(t.t_rp)) + nck_cycles(int'(t.t_rfc1));
  abo       = 63 + drain_cyc + 255 + nck_cycles(int'(t.t_rp)) + 4 * nck_cycles(int'(t.t_rfm));
  return 32 + 2 + longint'(RQ_DEPTH + WQ_DEPTH) * entry + maint + abo;
endfunction

// Largest value of every timing register that the specification allows
function automatic timing_cfg_t timing_max();
  timing_cfg_t t;
  t             = '1;
  t.t_ccd_s     = 11'd8;
  t.t_rrd_s     = 11'd8;
  t.t_ccd_l     = 11'd16;
  t.t_rrd_l     = 11'd16;
  t.t_rtw       = 11'd16;
  t.t_rdrd_dr   = 11'd16;
  t.t_wrwr_dr   = 11'd16;
  t.t_rdwr_dr   = 11'd16;
  t.t_wrrd_dr   = 11'd16;
  t.t_faw       = 11'd40;
  return t;
endfunction

// One read whose bank is not ready for a long stretch. The bound at the live
// timing allows the wait, so a_starve_bound must stay quiet. The same wait at
// the reset timing is run by starve_bound_reset, where the assertion fires.
task automatic slow_read(int stall);
  int bank;
  bank = bank_index(0, 3, 3);
  start();
  check(longint'(u_dut.service_now) == spec_service(timing), $sformatf(
        "service term %0d, specification %0d", u_dut.service_now, spec_service(timing)));
  slow_bank = bank;
  push(1'b0, 0, bank, 7, 0, 1'b0);
  wait_fifo();
  run_cycles(stall);
  slow_bank = -1;
  drain(200);
endtask

task automatic test_starve_bound_live();
  ctrl.enable = 1'b1;
  check(spec_service(TIMING_RESET) == 6277, "service term at reset timing");
  timing = timing_max();
  slow_read(9000);
  $display("starve_bound_live: service term %0d at the largest timing", u_dut.service_now);
endtask

task automatic test_starve_bound_reset();
  slow_read(7400);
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
    "dir_cap_ready": test_dir_cap_ready();
    "dir_turn_bank": test_dir_turn_bank();
    "dir_turn_stall": test_dir_turn_stall();
    "share_3to1":    test_share_3to1();
    "share_3to1_equal": test_share_3to1_equal();
    "share_2to1":    test_share_2to1();
    "share_1to1to2": test_share_1to1to2();
    "share_rowhit":  test_share_rowhit();
    "disable":       test_disable();
    "pair_order":    test_pair_order();
    "act_lag_hold":  test_act_lag_hold();
    "starve_bound_live": test_starve_bound_live();
    "starve_bound_reset": test_starve_bound_reset();
    default:         fail($sformatf("unknown test %s", name));
  endcase
endtask
