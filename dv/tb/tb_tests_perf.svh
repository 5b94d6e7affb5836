// =============================================================================
// tb_tests_perf.svh : fairness, isolation and performance tests
// =============================================================================

// =============================================================================
// Targets and allowances
// =============================================================================
localparam real PERF_UTIL_TARGET   = 0.70;
localparam real PERF_KEEP_TARGET   = 0.85;
localparam real PERF_SHARE_TOL     = 0.10;
localparam int  PERF_BUDGET_SPEC   = 16;
localparam int  PERF_WINDOW_REFI   = 16;
localparam int  PERF_WARMUP        = 2000;
localparam int  PERF_ID_READ       = 30;
localparam int  PERF_HOLD_CYCLES   = 20;
localparam int  PERF_MODE_HOLD     = 16;

// =============================================================================
// Command and port observer
// =============================================================================
typedef struct {
  longint signed arrival;
  int unsigned   domain;
  int unsigned   bank;
} perf_req_t;

typedef struct {
  addr_t       addr;
  logic [7:0]  len;
  logic [2:0]  size;
  logic [1:0]  burst;
  int unsigned domain;
} perf_aw_t;

typedef struct {
  longint signed accept;
  int unsigned   domain;
} perf_ar_t;

// Configuration seen on APB
bit              perf_enabled;
longint signed   perf_grid_start;

// Traffic counts since reset
longint unsigned perf_rd_cols      [NUM_DOMAINS];
longint unsigned perf_wr_cols      [NUM_DOMAINS];
longint unsigned perf_acts         [NUM_DOMAINS];
longint unsigned perf_w_beats      [NUM_DOMAINS];
longint unsigned perf_w_stall;
longint unsigned perf_w_stall_taken;
longint unsigned perf_cols;
longint unsigned perf_wq_peak      [NUM_DOMAINS];

// Activations per (domain, bank) in the current refresh interval
int unsigned     perf_budget_limit [NUM_DOMAINS];
int unsigned     perf_pair_acts    [NUM_DOMAINS]                                      [NUM_BANKS];
longint signed   perf_interval;
longint unsigned perf_pairs_full   [NUM_DOMAINS];
longint unsigned perf_pairs_over;
int unsigned     perf_pair_peak    [NUM_DOMAINS];
longint unsigned perf_act_adjacent [NUM_DOMAINS];
longint signed   perf_last_act     [NUM_DOMAINS];

// Open rows, since column commands carry no row
logic [ROW_W-1:0] perf_open_row    [NUM_BANKS];
bit              perf_open_used    [NUM_BANKS];
bit              perf_open_valid   [NUM_BANKS];
int unsigned     perf_open_domain  [NUM_BANKS];
longint unsigned perf_acts_unused  [NUM_DOMAINS];

// Last cycle of a maintenance block per rank and of a throttle per pair,
// after which the wait of a request starts again
longint signed   perf_block_end    [NUM_RANKS];
longint signed   perf_throttle_end [NUM_DOMAINS]                                      [NUM_BANKS];

// Queue wait per request, matched by block, and the last column command of
// each (domain, bank) pair
perf_req_t       perf_pending      [logic [BLOCK_ADDR_W:0]]                           [$];
longint signed   perf_pair_served  [NUM_DOMAINS]                                      [NUM_BANKS];
perf_aw_t        perf_aw_order     [$];
int unsigned     perf_w_beat;
longint signed   perf_worst_wait   [NUM_DOMAINS]                                      [2];
longint unsigned perf_unmatched;

// Where the data bus goes, for the breakdown of a bandwidth loss
longint unsigned perf_bus_idle;
longint unsigned perf_idle_turn;
longint unsigned perf_idle_episode;
longint unsigned perf_idle_refresh;
longint unsigned perf_turns;
longint unsigned perf_ar_held;
longint unsigned perf_aw_held;
longint unsigned perf_ar_attacker;
longint unsigned perf_throttled_wr;
longint signed   perf_rank_busy_end [NUM_RANKS];
longint signed   perf_alert_low_end;
int              perf_last_dir;
longint signed   perf_last_col;

// Write turns, and those that start within the trigger gap of the last one
localparam int   PERF_TRIGGER_GAP = 16 * PERF_MODE_HOLD;
longint unsigned perf_write_turns;
longint unsigned perf_write_turns_close;
longint signed   perf_write_turn_end;

// Maintenance per rank, and idle bus cycles while one rank is in tRFC1 or tRFM
longint unsigned perf_refab        [NUM_RANKS];
longint unsigned perf_rfmab        [NUM_RANKS];
longint unsigned perf_idle_rank    [NUM_RANKS];

// Read return per ID
perf_ar_t        perf_ar_order     [NUM_IDS]                                          [$];
longint signed   perf_id_last_r    [NUM_IDS];
longint signed   perf_worst_excess [NUM_IDS]                                          [NUM_DOMAINS];
longint signed   perf_worst_return [NUM_DOMAINS];

function automatic void perf_clear();
  perf_enabled    = 0;
  perf_grid_start = -1;
  perf_w_stall    = 0;
  perf_w_stall_taken = 0;
  perf_cols       = 0;
  perf_interval   = -1;
  perf_pairs_over = 0;
  perf_unmatched  = 0;
  perf_w_beat     = 0;
  perf_pending.delete();
  perf_aw_order.delete();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    perf_rd_cols[d]      = 0;
    perf_wr_cols[d]      = 0;
    perf_acts[d]         = 0;
    perf_w_beats[d]      = 0;
    perf_wq_peak[d]      = 0;
    perf_budget_limit[d] = 0;
    perf_pairs_full[d]   = 0;
    perf_pair_peak[d]    = 0;
    perf_act_adjacent[d] = 0;
    perf_acts_unused[d]  = 0;
    perf_last_act[d]     = -100;
    perf_worst_wait[d]   = '{0, 0};
    perf_worst_return[d] = 0;
    for (int b = 0; b < NUM_BANKS; b++) perf_pair_acts[d][b] = 0;
  end
  for (int i = 0; i < NUM_IDS; i++) begin
    perf_ar_order[i].delete();
    perf_id_last_r[i] = -1;
    for (int d = 0; d < NUM_DOMAINS; d++) perf_worst_excess[i][d] = 0;
  end
  for (int b = 0; b < NUM_BANKS; b++) perf_open_valid[b] = 0;
  for (int r = 0; r < NUM_RANKS; r++) perf_block_end[r] = -1;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      perf_throttle_end[d][b] = -1;
      perf_pair_served[d][b]  = -1;
    end
  end
  perf_bus_idle      = 0;
  perf_idle_turn     = 0;
  perf_idle_episode  = 0;
  perf_idle_refresh  = 0;
  perf_turns         = 0;
  perf_ar_held       = 0;
  perf_aw_held       = 0;
  perf_ar_attacker   = 0;
  perf_throttled_wr  = 0;
  perf_alert_low_end = -1;
  perf_last_dir      = -1;
  perf_last_col      = -1;
  perf_write_turns   = 0;
  perf_write_turns_close = 0;
  perf_write_turn_end = -1;
  for (int r = 0; r < NUM_RANKS; r++) perf_rank_busy_end[r] = -1;
  for (int r = 0; r < NUM_RANKS; r++) begin
    perf_refab[r]     = 0;
    perf_rfmab[r]     = 0;
    perf_idle_rank[r] = 0;
  end
endfunction

initial perf_clear();

function automatic int unsigned perf_addr_bank(addr_t addr);
  return int'({addr[6+BG_W+COL_BURST_W+BA_W], addr[6 +: BG_W], addr[6+BG_W+COL_BURST_W +: BA_W]});
endfunction

// Wait of a request as the scheduler specification counts it, restarted by
// every maintenance block of its rank and every throttled interval of its pair.
// A request served before its pair's throttle ends was served by the ACT that
// reached the budget, or was a row hit, so that throttle does not restart it.
// A request still pending inside a throttle counts no wait.
function automatic longint signed perf_wait(perf_req_t req, longint signed now, bit pending = 0);
  longint signed start;
  longint signed restart;
  start = req.arrival;
  restart = perf_block_end[req.bank >> 5];
  if (restart > start) start = restart;
  restart = perf_throttle_end[req.domain][req.bank];
  if (restart > now && pending) return 0;
  if (restart > start && restart <= now) start = restart;
  return (now > start) ? now - start : 0;
endfunction

function automatic logic [BLOCK_ADDR_W:0] perf_key(bit is_write, addr_t addr);
  return {is_write, addr[MEM_ADDR_W-1:6]};
endfunction

function automatic logic [BLOCK_ADDR_W:0] perf_cmd_key(bit is_write, logic rank, logic [2:0] bg,
                                                       logic [1:0] ba, logic [9:0] col);
  return {is_write, perf_open_row[{rank, bg, ba}], rank, ba, col[9:4], bg};
endfunction

// An ACT whose row closes with no column command is counted against its domain
function automatic void perf_close_bank(int unsigned bank);
  if (perf_open_valid[bank] && !perf_open_used[bank]) perf_acts_unused[perf_open_domain[bank]]++;
  perf_open_valid[bank] = 0;
endfunction

function automatic void perf_row_cmd(cmd_e cmd, int unsigned rank, int unsigned bg, int unsigned ba,
                                     logic [ROW_W-1:0] row, int unsigned domain);
  case (cmd)
    CMD_ACT: begin
      int unsigned bank;
      bank = (rank << 5) | (bg << 2) | ba;
      perf_open_row[bank]    = row;
      perf_open_used[bank]   = 0;
      perf_open_valid[bank]  = 1;
      perf_open_domain[bank] = domain;
    end
    CMD_PRE: perf_close_bank((rank << 5) | (bg << 2) | ba);
    CMD_REFAB, CMD_REFSB, CMD_RFMAB: perf_block_end[rank] = cycle + BLOCK_COVER + 1;
    CMD_PREA: for (int b = 0; b < BANKS_PER_RANK; b++) perf_close_bank((rank << 5) | b);
    CMD_PRESB: for (int g = 0; g < NUM_BG; g++) perf_close_bank((rank << 5) | (g << 2) | ba);
    default: ;
  endcase
endfunction

// Age of the oldest request of a domain still waiting for its column command
function automatic longint signed perf_oldest_pending(int unsigned domain, bit is_write);
  longint signed oldest;
  oldest = 0;
  foreach (perf_pending[key]) begin
    if (key[BLOCK_ADDR_W] != is_write) continue;
    foreach (perf_pending[key][i]) begin
      if (perf_pending[key][i].domain == domain && perf_wait(perf_pending[key][i], cycle, 1) >
          oldest) begin
        oldest = perf_wait(perf_pending[key][i], cycle, 1);
      end
    end
  end
  return oldest;
endfunction

// Longest time for which a pair has held a pending request with no column
// command of its own, counted from the later of that request's arrival and
// the pair's last column command. Quota holds and maintenance do not restart
// it, so it shows a pair whose ACTs serve none of its requests.
function automatic longint signed perf_pair_stall(output int unsigned domain,
                                                  output int unsigned bank,
                                                  output longint signed arrival);
  longint signed worst;
  worst   = 0;
  domain  = 0;
  bank    = 0;
  arrival = -1;
  foreach (perf_pending[key]) begin
    foreach (perf_pending[key][i]) begin
      perf_req_t     req;
      longint signed from;
      req  = perf_pending[key][i];
      from = req.arrival;
      if (perf_pair_served[req.domain][req.bank] > from) begin
        from = perf_pair_served[req.domain][req.bank];
      end
      if (cycle - from > worst) begin
        worst   = cycle - from;
        domain  = req.domain;
        bank    = req.bank;
        arrival = req.arrival;
      end
    end
  end
  return worst;
endfunction

function automatic longint signed perf_worst(int unsigned domain, bit is_write);
  longint signed pending;
  pending = perf_oldest_pending(domain, is_write);
  return (pending > perf_worst_wait[domain][is_write]) ? pending : perf_worst_wait[domain][is_write];
endfunction

// Close the interval that just ended and check every pair against its budget
function automatic void perf_close_interval();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int unsigned acts;
      acts = perf_pair_acts[d][b];
      if (acts > perf_pair_peak[d]) perf_pair_peak[d] = acts;
      if (perf_budget_limit[d] != 0 && acts == perf_budget_limit[d]) perf_pairs_full[d]++;
      if (perf_budget_limit[d] != 0 && acts > perf_budget_limit[d]) begin
        perf_pairs_over++;
        test_error($sformatf(
                   "domain %0d bank %0d interval %0d (cycles %0d..%0d): expected at most %0d ACTs, seen %0d",
                   d,
                   b,
                   perf_interval,
                   perf_grid_start + perf_interval * longint'(cfg_timing.t_refi),
                   perf_grid_start + (perf_interval + 1) * longint'(cfg_timing.t_refi) - 1,
                   perf_budget_limit[d],
                   acts
                   ));
      end
      perf_pair_acts[d][b] = 0;
    end
  end
endfunction

function automatic void perf_note_act(longint signed now, int unsigned domain, int unsigned bank);
  longint signed index;
  if (perf_grid_start < 0 || now < perf_grid_start) return;
  index = (now - perf_grid_start) / longint'(cfg_timing.t_refi);
  if (index != perf_interval) begin
    if (perf_interval >= 0) perf_close_interval();
    perf_interval = index;
  end
  perf_pair_acts[domain][bank]++;
  if (cfg_budget[domain] != 0 && perf_pair_acts[domain][bank] >= int'(cfg_budget[domain])) begin
    perf_throttle_end[domain][bank] = perf_grid_start + (index + 1) * longint'(cfg_timing.t_refi);
  end
  if (now == perf_last_act[domain] + 1) perf_act_adjacent[domain]++;
  perf_last_act[domain] = now;
endfunction

function automatic void perf_note_col(longint signed now, bit is_write, int unsigned domain,
                                      logic [BLOCK_ADDR_W:0] key);
  perf_req_t req;
  longint signed wait_cycles;
  perf_cols++;
  if (is_write) perf_wr_cols[domain]++;
  else perf_rd_cols[domain]++;
  if (!perf_pending.exists(key) || perf_pending[key].size() == 0) begin
    perf_unmatched++;
    return;
  end
  req = perf_pending[key].pop_front();
  if (perf_pending[key].size() == 0) perf_pending.delete(key);
  wait_cycles = perf_wait(req, now);
  if (wait_cycles > perf_worst_wait[req.domain][is_write]) begin
    perf_worst_wait[req.domain][is_write] = wait_cycles;
  end
endfunction

function automatic void perf_note_ar();
  perf_ar_t entry;
  entry.accept = cycle;
  entry.domain = int'(axi_aruser);
  perf_ar_order[axi_arid].push_back(entry);
  for (int unsigned n = 0; n <= int'(axi_arlen); n++) begin
    addr_t addr;
    perf_req_t req;
    addr = beat_addr(axi_araddr, axi_arlen, axi_arsize, axi_arburst, n);
    req.arrival = cycle;
    req.domain = int'(axi_aruser);
    req.bank = perf_addr_bank(addr);
    perf_pending[perf_key(0, addr)].push_back(req);
  end
endfunction

function automatic void perf_note_r();
  perf_ar_t entry;
  longint signed ready;
  if (!axi_rlast || perf_ar_order[axi_rid].size() == 0) return;
  entry = perf_ar_order[axi_rid].pop_front();
  ready = entry.accept;
  if (perf_id_last_r[axi_rid] > ready) ready = perf_id_last_r[axi_rid];
  if (cycle - ready > perf_worst_excess[axi_rid][entry.domain]) begin
    perf_worst_excess[axi_rid][entry.domain] = cycle - ready;
  end
  if (cycle - entry.accept > perf_worst_return[entry.domain]) begin
    perf_worst_return[entry.domain] = cycle - entry.accept;
  end
  perf_id_last_r[axi_rid] = cycle;
endfunction

function automatic void perf_note_w();
  perf_aw_t  burst;
  perf_req_t req;
  addr_t     addr;
  if (perf_aw_order.size() == 0) return;
  burst = perf_aw_order[0];
  addr = beat_addr(burst.addr, burst.len, burst.size, burst.burst, perf_w_beat);
  req.arrival = cycle;
  req.domain = burst.domain;
  req.bank = perf_addr_bank(addr);
  perf_pending[perf_key(1, addr)].push_back(req);
  perf_w_beats[burst.domain]++;
  perf_w_beat++;
  if (perf_w_beat == int'(burst.len) + 1) begin
    void'(perf_aw_order.pop_front());
    perf_w_beat = 0;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    perf_enabled = 0;
    perf_pending.delete();
    perf_aw_order.delete();
    perf_w_beat = 0;
    for (int i = 0; i < NUM_IDS; i++) perf_ar_order[i].delete();
  end else begin
    // Interval grid from the ENABLE write
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL &&
        apb_pstrb[0]) begin
      if (apb_pwdata[0] && !perf_enabled) begin
        perf_grid_start = cycle + 1;
        perf_interval   = -1;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          for (int b = 0; b < NUM_BANKS; b++) perf_pair_acts[d][b] = 0;
        end
      end
      perf_enabled = apb_pwdata[0];
    end

    // AXI port
    if (axi_awvalid && axi_awready) begin
      perf_aw_t burst;
      burst.addr   = axi_awaddr;
      burst.len    = axi_awlen;
      burst.size   = axi_awsize;
      burst.burst  = axi_awburst;
      burst.domain = int'(axi_awuser);
      perf_aw_order.push_back(burst);
    end
    if (axi_wvalid && !axi_wready) perf_w_stall++;
    if (axi_wvalid && !axi_wready && perf_aw_order.size() != 0) perf_w_stall_taken++;
    if (axi_arvalid && !axi_arready) perf_ar_held++;
    if (axi_arvalid && !axi_arready && axi_aruser == 0) perf_ar_attacker++;
    if (axi_awvalid && !axi_awready) perf_aw_held++;
    perf_classify_bus();
    if (axi_wvalid && axi_wready) perf_note_w();
    if (axi_arvalid && axi_arready) perf_note_ar();
    if (axi_rvalid && axi_rready) perf_note_r();

    // Command bus
    if (cmd0_valid && is_col_cmd(cmd_e'(cmd0_type))) begin
      int unsigned bank;
      bank = int'({cmd0_rank, cmd0_bg, cmd0_ba});
      perf_note_col(cycle, is_write_cmd(cmd_e'(cmd0_type)), int'(cmd0_trace_domain), perf_cmd_key(
                    is_write_cmd(cmd_e'(cmd0_type)), cmd0_rank, cmd0_bg, cmd0_ba, cmd0_col));
      perf_open_used[bank] = 1;
      if (cmd0_trace_valid) perf_pair_served[cmd0_trace_domain][bank] = cycle;
      if (cmd_e'(cmd0_type) == CMD_RDA || cmd_e'(cmd0_type) == CMD_WRA) perf_close_bank(bank);
    end
    if (cmd1_valid) begin
      perf_row_cmd(cmd_e'(cmd1_type), int'(cmd1_rank), int'(cmd1_bg), int'(cmd1_ba), cmd1_row,
                   int'(cmd1_trace_domain));
    end
    if (cmd1_valid && cmd_e'(cmd1_type) == CMD_ACT && cmd1_trace_valid) begin
      perf_acts[cmd1_trace_domain]++;
      perf_note_act(cycle, int'(cmd1_trace_domain), int'({cmd1_rank, cmd1_bg, cmd1_ba}));
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      longint unsigned queued;
      queued = perf_w_beats[d] - perf_wr_cols[d];
      if (queued > perf_wq_peak[d]) perf_wq_peak[d] = queued;
    end
  end
end

// Idle data-bus cycles by the most likely cause: the gap of a direction
// switch, an ALERT episode (ALERT_n low or an RFMab within tRFM), a refresh
// (REFab or REFsb within tRFC), or other
function automatic void perf_classify_bus();
  bit busy;
  if (!dut_alert_n) perf_alert_low_end = cycle;
  if (cmd1_valid && (cmd_e'(cmd1_type) == CMD_RFMAB)) begin
    perf_rank_busy_end[cmd1_rank] = cycle + perf_cycles_of(cfg_timing.t_rfm);
    perf_alert_low_end = cycle + perf_cycles_of(cfg_timing.t_rfm);
    perf_rfmab[cmd1_rank]++;
  end
  if (cmd1_valid && (cmd_e'(cmd1_type) == CMD_REFAB)) begin
    perf_rank_busy_end[cmd1_rank] = cycle + perf_cycles_of(cfg_timing.t_rfc1);
    perf_refab[cmd1_rank]++;
  end
  if (cmd1_valid && (cmd_e'(cmd1_type) == CMD_REFSB)) begin
    perf_rank_busy_end[cmd1_rank] = cycle + perf_cycles_of(cfg_timing.t_rfcsb);
  end
  if (fabric.master[0].wr_q.size() != 0 || perf_w_beats[0] != perf_wr_cols[0]) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (perf_throttle_end[0][b] > cycle) begin
        perf_throttled_wr++;
        break;
      end
    end
  end
  busy = cmd0_valid && is_col_cmd(cmd_e'(cmd0_type));
  if (busy) begin
    int dir;
    dir = is_write_cmd(cmd_e'(cmd0_type)) ? 1 : 0;
    if (perf_last_dir >= 0 && dir != perf_last_dir) begin
      perf_turns++;
      if (perf_last_col >= 0) perf_idle_turn += cycle - perf_last_col - 1;
      if (dir == 0) perf_write_turn_end = perf_last_col;
    end
    if (dir == 1 && perf_last_dir != 1) begin
      perf_write_turns++;
      if (perf_write_turn_end >= 0 && cycle - perf_write_turn_end < PERF_TRIGGER_GAP) begin
        perf_write_turns_close++;
      end
    end
    perf_last_dir = dir;
    perf_last_col = cycle;
    return;
  end
  perf_bus_idle++;
  if (perf_alert_low_end >= cycle) perf_idle_episode++;
  else if (perf_rank_busy_end[0] >= cycle || perf_rank_busy_end[1] >= cycle) perf_idle_refresh++;
  for (int r = 0; r < NUM_RANKS; r++) if (perf_rank_busy_end[r] >= cycle) perf_idle_rank[r]++;
endfunction

// =============================================================================
// Common steps
// =============================================================================
longint unsigned perf_win_rd   [NUM_DOMAINS];
longint unsigned perf_win_wr   [NUM_DOMAINS];
longint unsigned perf_win_acts [NUM_DOMAINS];
longint unsigned perf_win_stall;
longint signed   perf_win_cycles;
int unsigned     perf_win_episodes;
longint unsigned perf_win_break [10];

// Column commands per domain over the next length cycles
task automatic perf_window(longint signed length);
  longint unsigned rd_start  [NUM_DOMAINS];
  longint unsigned wr_start  [NUM_DOMAINS];
  longint unsigned act_start [NUM_DOMAINS];
  longint unsigned stall_start;
  longint signed   start;
  int unsigned     episode_start;
  longint unsigned break_start [10];
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    rd_start[d]  = perf_rd_cols[d];
    wr_start[d]  = perf_wr_cols[d];
    act_start[d] = perf_acts[d];
  end
  stall_start   = perf_w_stall;
  episode_start = mon.episodes;
  start = cycle;
  perf_break_snapshot(break_start);
  clocks(int'(length));
  perf_break_snapshot(perf_win_break);
  for (int i = 0; i < 10; i++) perf_win_break[i] -= break_start[i];
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    perf_win_rd[d]   = perf_rd_cols[d] - rd_start[d];
    perf_win_wr[d]   = perf_wr_cols[d] - wr_start[d];
    perf_win_acts[d] = perf_acts[d] - act_start[d];
  end
  perf_win_stall    = perf_w_stall - stall_start;
  perf_win_episodes = mon.episodes - episode_start;
  perf_win_cycles   = cycle - start;
endtask

function automatic void perf_break_snapshot(output longint unsigned values[10]);
  values = '{perf_bus_idle, perf_idle_turn, perf_idle_episode, perf_idle_refresh, perf_turns,
             perf_ar_held, perf_aw_held, perf_ar_attacker, perf_throttled_wr,
             perf_w_stall_taken};
endfunction

// Breakdown of the last window's idle data-bus cycles and port holds
function automatic void perf_print_breakdown(string name);
  $display("%s: idle bus %0d cycles: %0d in direction switches (%0d switches), %0d in ALERT episodes, %0d in refresh, %0d other",
           name, perf_win_break[0], perf_win_break[1], perf_win_break[4], perf_win_break[2],
           perf_win_break[3], longint'(perf_win_break[0]) - longint'(perf_win_break[1]) -
           longint'(perf_win_break[2]) - longint'(perf_win_break[3]));
  $display("%s: AR held %0d cycles (%0d of them domain 0), AW held %0d, W stalled %0d (%0d after its AW was taken), domain 0 writes queued while throttled %0d cycles",
           name, perf_win_break[5], perf_win_break[7], perf_win_break[6], perf_win_stall,
           perf_win_break[9], perf_win_break[8]);
endfunction

function automatic longint unsigned perf_win_sum(int unsigned first, int unsigned last);
  longint unsigned total;
  total = 0;
  for (int unsigned d = first; d <= last; d++) total += perf_win_rd[d] + perf_win_wr[d];
  return total;
endfunction

function automatic real perf_rate(longint unsigned count);
  return real'(count) / real'(perf_win_cycles);
endfunction

// A figure only counts when every domain still had requests to present
function automatic void perf_check_backlog(int unsigned first, int unsigned last, string what);
  for (int unsigned d = first; d <= last; d++) begin
    check(fabric.master[d].rd_q.size() + fabric.master[d].wr_q.size() != 0, $sformatf(
          "%s: domain %0d ran out of requests inside the window, so the figure is not a saturated one",
          what,
          d
          ));
  end
endfunction

function automatic void perf_report_stuck(longint signed limit);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    longint signed rd_age;
    longint signed wr_age;
    rd_age = perf_oldest_pending(d, 0);
    wr_age = perf_oldest_pending(d, 1);
    if (rd_age != 0 || wr_age != 0) begin
      $display("perf: domain %0d oldest read waiting %0d cycles, oldest write %0d cycles", d,
               rd_age, wr_age);
    end
  end
  test_error($sformatf(
             "%0d responses still outstanding %0d cycles after the traffic stopped (%s)",
             model.outstanding(),
             limit,
             fabric.state_text()
             ));
endfunction

// Drop what the masters have not yet presented and wait for the rest
task automatic perf_drain(int unsigned intervals = 12);
  longint signed start;
  longint signed limit;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    fabric.master[d].rd_q.delete();
    fabric.master[d].wr_q.delete();
  end
  test_phase = "drain";
  start = cycle;
  limit = longint'(intervals) * perf_refi();
  while (!(fabric.idle() && model.outstanding() == 0)) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      perf_report_stuck(limit);
      return;
    end
  end
  clocks(2);
endtask

function automatic longint signed perf_refi();
  return longint'(cfg_timing.t_refi);
endfunction

function automatic int unsigned perf_cycles_of(int unsigned nck);
  return (nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
endfunction

function automatic int unsigned perf_max(int unsigned a, int unsigned b);
  return (a > b) ? a : b;
endfunction

// Service term of the starvation bound, from the terms of the scheduler
// specification at the programmed timing
function automatic int unsigned perf_service_term();
  int unsigned write_close;
  int unsigned act_loss;
  int unsigned col_loss;
  int unsigned turn;
  int unsigned row;
  int unsigned entry;
  int unsigned maint;
  int unsigned abo;
  write_close = perf_cycles_of(cfg_timing.t_cwl + NCK_PER_CYCLE + cfg_timing.t_wr);
  act_loss    = perf_max(1, perf_max(perf_cycles_of(cfg_timing.t_rrd_l),
                                      perf_cycles_of(cfg_timing.t_faw)));
  col_loss    = perf_max(3, perf_cycles_of(cfg_timing.t_ccd_l_wr));
  turn  = PERF_MODE_HOLD + 6 + perf_cycles_of(cfg_timing.t_cwl + NCK_PER_CYCLE + cfg_timing.t_wtr_l);
  row   = 13 + act_loss + col_loss + write_close + perf_cycles_of(cfg_timing.t_rp) +
      perf_cycles_of(cfg_timing.t_rcd);
  entry = ((turn > row) ? turn : row) + 1;
  maint = write_close + BLOCK_COVER + perf_cycles_of(cfg_timing.t_rp) +
      perf_cycles_of(cfg_timing.t_rfc1);
  abo   = 63 + write_close + 255 + perf_cycles_of(cfg_timing.t_rp) +
      4 * perf_cycles_of(cfg_timing.t_rfm);
  return 32 + 2 + (RQ_DEPTH + WQ_DEPTH) * entry + maint + abo;
endfunction

function automatic int unsigned perf_bound(int unsigned domain);
  return int'(cfg_starve[domain]) + perf_service_term();
endfunction

function automatic addr_t perf_random_addr(tb_rng rng);
  return make_addr(rng.range(0, NUM_RANKS - 1), rng.range(0, NUM_BG - 1),
                   rng.range(0, BANKS_PER_BG - 1), rng.range(0, 65535), rng.range(0, 63));
endfunction

// Single-beat reads spread over the whole memory, sixteen IDs per domain
function automatic void perf_random_reads(int unsigned domain, tb_rng rng, int unsigned count);
  for (int unsigned i = 0; i < count; i++) begin
    fabric.master[domain].add(0, perf_random_addr(rng), 1, 6, BURST_INCR,
                              domain * 16 + rng.range(0, 15));
  end
endfunction

// Sixteen-beat INCR reads over one row of every bank group. With walk set the
// stream moves to the next row at the end of the columns, otherwise it wraps.
function automatic void perf_row_stream(int unsigned domain, int unsigned rank, int unsigned ba,
                                        int unsigned row, int unsigned first_col,
                                        int unsigned cols, int unsigned bursts, int unsigned id,
                                        bit walk);
  for (int unsigned i = 0; i < bursts; i++) begin
    int unsigned col;
    int unsigned this_row;
    col = first_col + (2 * i) % cols;
    this_row = walk ? row + (2 * i) / cols : row;
    fabric.master[domain].add(0, make_addr(rank, 0, ba, this_row, col), 16, 6, BURST_INCR, id);
  end
endfunction

task automatic perf_read_counter(int unsigned domain, int unsigned offset,
                                 output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  csr_read(REG_CNT_BASE + APB_ADDR_W'(domain) * REG_CNT_STRIDE + APB_ADDR_W'(offset), low);
  csr_read(REG_CNT_BASE + APB_ADDR_W'(domain) * REG_CNT_STRIDE + APB_ADDR_W'(offset + 4), high);
  value = {high, low};
endtask

// =============================================================================
// util_random4: random 64-byte reads from four domains
// =============================================================================
// Refresh is on. The window is PERF_WINDOW_REFI refresh intervals long and
// starts PERF_WARMUP cycles after ENABLE.
task automatic t_util_random4();
  longint signed   window;
  longint unsigned total;
  real             util;

  cfg_refresh = 1;
  window = PERF_WINDOW_REFI * perf_refi();
  power_on();
  dut_setup();
  for (int d = 0; d < 4; d++) begin
    tb_rng rng;
    rng = new(seed * 1009 + d);
    perf_random_reads(d, rng, int'(window + PERF_WARMUP) / 3);
  end

  test_phase = "warm-up";
  clocks(PERF_WARMUP);
  test_phase = "measurement window";
  perf_window(window);
  perf_check_backlog(0, 3, "util_random4");
  total = perf_win_sum(0, 3);
  util  = perf_rate(total);
  $display("util_random4: utilization %0.3f (%0d column commands in cycles %0d..%0d)", util, total,
           cycle - perf_win_cycles, cycle - 1);
  for (int d = 0; d < 4; d++) begin
    $display("util_random4: domain %0d %0.3f", d, perf_rate(perf_win_sum(d, d)));
  end
  check(util >= PERF_UTIL_TARGET, $sformatf(
        "data-bus utilization over cycles %0d..%0d: expected at least %0.2f, seen %0.3f",
        cycle - perf_win_cycles,
        cycle - 1,
        PERF_UTIL_TARGET,
        util
        ));
  perf_drain();
endtask

// =============================================================================
// hammer_budget, hammer_nobudget: one domain hammers a row at threshold 64
// =============================================================================
// Domain 0 attacks and domains 1 to 3 read at random. The victims' baseline
// is their bandwidth with the attacker idle. hammer_spread reports, beside it,
// a run in which the attacker sends the same requests spread over rows and
// banks, on the same seed. The budget is PERF_BUDGET_SPEC unless
// +HAMMER_BUDGET=N is given. +VICTIM_WEIGHT=N gives each victim that weight
// against the attacker's weight of 1. +REPORT_ONLY=1 reports the figure
// without checking it, for the runs that the specification only reports.
task automatic perf_victims(int unsigned count);
  for (int d = 1; d < 4; d++) begin
    tb_rng rng;
    rng = new(seed * 2003 + d);
    perf_random_reads(d, rng, count);
  end
endtask

// One read or burst outstanding at a time, so every read finds the row closed.
// With spread set, every request goes to a random row and bank instead.
function automatic void perf_attacker(string mode, addr_t target, int unsigned count, bit spread);
  tb_axi_master m;
  tb_rng        rng;
  tb_rng        place;
  m     = fabric.master[0];
  rng   = new(seed * 3001 + 7);
  place = new(seed * 3011 + 5);
  m.rd_limit = 1;
  m.wr_limit = 1;
  if (mode == "single") begin
    for (int unsigned i = 0; i < count; i++) begin
      m.add(0, spread ? perf_random_addr(place) : target, 1, 6, BURST_INCR, 0);
    end
    return;
  end

  // Single reads mixed with read bursts and with write bursts, some of them
  // longer than the write cap
  for (int unsigned i = 0; i < count; i++) begin
    addr_t addr;
    addr = spread ? perf_random_addr(place) & ~addr_t'(12'hFFF) : target;
    case (i % 8)
      6: m.add(0, addr, rng.range(4, 16), 6, BURST_INCR, 1);
      7: m.add(0, addr, rng.range(2, 8), 6, BURST_FIXED, 2);
      default: m.add(0, addr, 1, 6, BURST_INCR, 0);
    endcase
    if (i % 8 == 0) begin
      int unsigned beats;
      beats = rng.chance(50) ? rng.range(2, int'(cfg_wr_cap[0])) : rng.range(12, 16);
      m.add(1, addr + addr_t'(BLOCK_BYTES * rng.range(0, 1)), beats, 6, BURST_INCR, 3, 20);
    end
  end
endfunction

task automatic t_hammer_bandwidth(bit with_budget, bit spread_only = 0);
  string           mode;
  string           name;
  int              budget;
  int              victim_weight;
  int              report_only;
  longint signed   window;
  longint unsigned base      [NUM_DOMAINS];
  longint unsigned attacked  [NUM_DOMAINS];
  longint unsigned base_total;
  longint unsigned spread_total;
  longint unsigned attacked_total;
  real             keep;
  addr_t           target;

  if (!$value$plusargs("ATTACK=%s", mode)) mode = "single";
  if (!$value$plusargs("HAMMER_BUDGET=%d", budget)) budget = PERF_BUDGET_SPEC;
  if (!$value$plusargs("VICTIM_WEIGHT=%d", victim_weight)) victim_weight = 1;
  if (!$value$plusargs("REPORT_ONLY=%d", report_only)) report_only = 0;
  if (!with_budget) budget = 0;
  name = spread_only ? "hammer_spread" : with_budget ? "hammer_budget" : "hammer_nobudget";
  cfg_refresh   = 1;
  cfg_budget[0] = 8'(budget);
  for (int d = 1; d < 4; d++) cfg_weight[d] = 8'(victim_weight);
  window = PERF_WINDOW_REFI * perf_refi();
  watchdog_limit = 400000;
  target = make_addr(0, 0, 0, 777, 0);
  power_on();
  dut_setup();

  // A write burst longer than the cap may overshoot by one ACT per bank
  perf_budget_limit[0] = (budget == 0) ? 0 : budget + ((mode == "single") ? 0 : 1);

  test_phase = "unattacked window";
  perf_victims(int'(window + PERF_WARMUP) / 2);
  clocks(PERF_WARMUP);
  perf_window(window);
  perf_check_backlog(1, 3, name);
  for (int d = 0; d < NUM_DOMAINS; d++) base[d] = perf_win_rd[d] + perf_win_wr[d];
  base_total = perf_win_sum(1, 3);
  perf_print_breakdown({name, " unattacked"});
  perf_drain();

  if (spread_only) begin
    test_phase = "spread window";
    perf_victims(int'(window + PERF_WARMUP) / 2);
    perf_attacker(mode, target, 100000, 1);
    clocks(PERF_WARMUP);
    perf_window(window);
    perf_check_backlog(0, 3, name);
    spread_total = perf_win_sum(1, 3);
    $display("%s: attack %s spread over rows and banks, budget %0d, victim weight %0d against 1",
             name, mode, budget, victim_weight);
    $display("%s: victims unattacked %0.3f, with the spread attacker %0.3f of the bus, kept %0.3f of unattacked, attacker %0.3f of the bus",
             name, real'(base_total) / real'(window), perf_rate(spread_total),
             real'(spread_total) / real'(base_total), perf_rate(perf_win_sum(0, 0)));
    perf_print_breakdown({name, " spread"});
    perf_drain();
    return;
  end

  // Three intervals first, for the row counts to reach their steady state
  test_phase = "attacked window";
  perf_victims(int'(window + 4 * perf_refi()) / 2);
  perf_attacker(mode, target, 100000, 0);
  clocks(int'(3 * perf_refi()));
  perf_window(window);
  perf_check_backlog(0, 3, name);
  for (int d = 0; d < NUM_DOMAINS; d++) attacked[d] = perf_win_rd[d] + perf_win_wr[d];
  attacked_total = perf_win_sum(1, 3);

  keep = real'(attacked_total) / real'(base_total);
  $display("%s: attack %s, budget %0d, victim weight %0d against 1, window %0d cycles", name, mode,
           budget, victim_weight, window);
  $display("%s: victims unattacked %0.3f, attacked %0.3f of the bus, kept %0.3f", name,
           real'(base_total) / real'(window), real'(attacked_total) / real'(window), keep);
  for (int d = 1; d < 4; d++) begin
    $display("%s: domain %0d kept %0.3f (%0d of %0d)", name, d, real'(attacked[d]) / real'(base[d]),
             attacked[d], base[d]);
  end
  $display("%s: attacker %0.3f of the bus, one ACT per %0.1f cycles, %0d ALERT episodes in the window",
           name, real'(attacked[0]) / real'(window), real'(window) / real'(perf_win_acts[0] + 1),
           perf_win_episodes);
  perf_print_breakdown({name, " hammer"});
  check(perf_win_episodes != 0 || with_budget,
        "no ALERT episode in the window, so the attack did not take place");
  if (with_budget && report_only == 0) begin
    check(keep >= PERF_KEEP_TARGET, $sformatf(
          "victim bandwidth at budget %0d, attack %s, victim weight %0d: expected at least %0.2f of unattacked, seen %0.3f",
          budget,
          mode,
          victim_weight,
          PERF_KEEP_TARGET,
          keep
          ));
  end else if (keep < PERF_KEEP_TARGET) begin
    $display("%s: below %0.2f in a run that is reported only, not a failure", name,
             PERF_KEEP_TARGET);
  end
  perf_drain();
endtask

// =============================================================================
// shares_3to1: weights 3 and 1 with a blocked write in a third domain
// =============================================================================
// Both readers stream row hits with room for two bursts each, so both always
// have a column candidate. No tolerance is stated for the share ratio, so
// PERF_SHARE_TOL is used.
task automatic t_shares_3to1();
  longint signed   window;
  longint unsigned write_cols;
  real             ratio;

  cfg_refresh   = 1;
  cfg_weight[0] = 8'd3;
  cfg_weight[1] = 8'd1;
  cfg_weight[2] = 8'd1;
  cfg_rd_cap[0] = 7'd32;
  cfg_rd_cap[1] = 7'd32;
  cfg_starve[2] = 16'hFFFF;
  window = 8 * perf_refi();
  power_on();
  dut_setup();
  perf_row_stream(0, 0, 0, 10 + 100 * seed, 2 * (seed % 32), 64, 2000, 0, 1);
  perf_row_stream(1, 0, 1, 20 + 100 * seed, 0, 64, 2000, 16, 1);

  test_phase = "blocked write";
  clocks(500);
  fabric.master[2].add(1, make_addr(1, 5, 2, 30, 9), 1, 6, BURST_INCR, 32);
  while (perf_w_beats[2] == 0 && cycle < enable_cycle + 2000) @(posedge clk);
  check(perf_w_beats[2] == 1, "the write of domain 2 was not taken");
  clocks(100);

  test_phase = "measurement window";
  write_cols = perf_wr_cols[2];
  perf_window(window);
  perf_check_backlog(0, 1, "shares_3to1");
  ratio = real'(perf_win_rd[0]) / real'(perf_win_rd[1] + 1);
  $display("shares_3to1: ratio %0.3f (domain 0 %0d, domain 1 %0d column commands in %0d cycles)",
           ratio, perf_win_rd[0], perf_win_rd[1], perf_win_cycles);
  $display("shares_3to1: utilization %0.3f, %0d ALERT episodes in the window",
           perf_rate(perf_win_sum(0, 2)), perf_win_episodes);
  check(perf_wr_cols[2] == write_cols && write_cols == 0,
        "the write of domain 2 was served before the end of the window, so it did not stay blocked");
  check(ratio >= 3.0 * (1.0 - PERF_SHARE_TOL) && ratio <= 3.0 * (1.0 + PERF_SHARE_TOL),
        $sformatf(
        "share ratio for weights 3:1 over cycles %0d..%0d: expected %0.2f..%0.2f, seen %0.3f",
        cycle - perf_win_cycles,
        cycle - 1,
        3.0 * (1.0 - PERF_SHARE_TOL),
        3.0 * (1.0 + PERF_SHARE_TOL),
        ratio
        ));
  perf_drain();
  repeat (perf_bound(2)) begin
    if (perf_wr_cols[2] != 0) break;
    @(posedge clk);
  end
  check(perf_wr_cols[2] == 1, "the write of domain 2 was not served once the reads had stopped");
endtask

// Worst wait of readers 0 to 2 and writer 3 against their bounds
function automatic void perf_check_waits(string name);
  for (int d = 0; d < 4; d++) begin
    bit is_write;
    longint signed worst;
    is_write = (d == 3);
    worst = perf_worst(d, is_write);
    $display("%s: domain %0d worst %s wait %0d cycles, bound %0d", name, d,
             is_write ? "write" : "read", worst, perf_bound(d));
    check(worst <= perf_bound(d), $sformatf(
          "oldest %s of domain %0d: expected served within %0d cycles, seen %0d",
          is_write ? "write" : "read",
          d,
          perf_bound(d),
          worst
          ));
  end
endfunction

// =============================================================================
// write_stream: one domain streams writes at its write cap beside three readers
// =============================================================================
// No bandwidth target is stated for writes. Every domain must be served within
// its starvation bound. A domain at its write cap with a live write switches
// the direction to write for at least the hold time, so the writer is also
// expected to be served well before its entries turn starving. No figure is
// stated for how early, so half the threshold is used.
task automatic t_write_stream();
  longint signed   window;
  longint unsigned writes;
  addr_t           addr;

  cfg_refresh = 1;
  window = 8 * perf_refi();
  power_on();
  dut_setup();
  for (int d = 0; d < 3; d++) begin
    tb_rng rng;
    rng = new(seed * 4001 + d);
    perf_random_reads(d, rng, int'(window));
  end
  addr = make_addr(1, 0, 3, 4000, 0);
  for (int i = 0; i < 8000; i++) begin
    fabric.master[3].add(1, addr, 4, 6, BURST_INCR, 48 + i % 4);
    addr = addr + addr_t'(4 * BLOCK_BYTES);
  end

  test_phase = "warm-up";
  clocks(PERF_WARMUP);
  test_phase = "measurement window";
  perf_window(window);
  perf_check_backlog(0, 3, "write_stream");
  writes = perf_win_wr[3];
  $display("write_stream: write bandwidth %0.3f (%0d WR in %0d cycles), W stall cycles %0d (%0.3f), %0d of them after the AW was taken",
           perf_rate(writes), writes, perf_win_cycles, perf_win_stall, perf_rate(perf_win_stall),
           perf_win_break[9]);
  $display("write_stream: read utilization %0.3f, domain 3 ACTs %0d of which %0d closed unused",
           perf_rate(perf_win_sum(0, 2)), perf_win_acts[3], perf_acts_unused[3]);
  perf_print_breakdown("write_stream");
  perf_check_waits("write_stream");
  check(writes != 0, "no write of the streaming domain was served inside the window");
  check(perf_worst(3, 1) < int'(cfg_starve[3]) / 2, $sformatf(
        "writes of domain 3 at its write cap: expected served within half the starvation threshold of %0d cycles, seen a wait of %0d",
        cfg_starve[3],
        perf_worst(3, 1)
        ));
  perf_drain();
endtask

// =============================================================================
// budget_word: back-to-back activations across every bank and budget lane
// =============================================================================
// Domain 0 walks the 64 banks with ranks alternating, every read to a new row,
// so its ACTs come in consecutive cycles. Domains 1, 2 and 8 use other lanes
// of the same RAM words. Counts per interval are taken from the command trace
// on the grid that starts at the ENABLE write.
task automatic t_budget_word();
  longint unsigned counter;
  int unsigned     budgets [4] = '{4, 2, 3, 2};
  int unsigned     domains [4] = '{0, 1, 2, 8};

  cfg_refresh = 1;
  cfg_rd_cap[0] = 7'd32;
  foreach (domains[i]) begin
    cfg_budget[domains[i]] = 8'(budgets[i]);
    if (i != 0) cfg_rd_cap[domains[i]] = 7'd8;
  end
  power_on();
  dut_setup();
  foreach (domains[i]) perf_budget_limit[domains[i]] = budgets[i];

  for (int i = 0; i < 3000; i++) begin
    int unsigned rank;
    int unsigned bg;
    int unsigned ba;
    rank = i % 2;
    bg   = (i / 2) % NUM_BG;
    ba   = (i / 16) % BANKS_PER_BG;
    fabric.master[0].add(0, make_addr(rank, bg, ba, 1000 + i / 64, i % 64), 1, 6, BURST_INCR,
                         i % 16);
  end
  for (int i = 1; i < 4; i++) begin
    tb_rng rng;
    rng = new(seed * 5003 + i);
    perf_random_reads(domains[i], rng, 1500);
  end

  test_phase = "budget intervals";
  clocks(int'(6 * perf_refi()));
  perf_drain();
  clocks(int'(perf_refi()));
  perf_close_interval();

  perf_read_counter(0, 'h00, counter);
  $display("budget_word: domain 0 %0d ACTs, %0d of them in the cycle after another, counter %0d",
           perf_acts[0], perf_act_adjacent[0], counter);
  foreach (domains[i]) begin
    $display("budget_word: domain %0d budget %0d, peak %0d ACTs per bank per interval, %0d pairs at budget",
             domains[i], budgets[i], perf_pair_peak[domains[i]], perf_pairs_full[domains[i]]);
  end
  check(perf_act_adjacent[0] != 0,
        "domain 0 never activated in consecutive cycles, so the case was not reached");
  foreach (domains[i]) begin
    check(perf_pairs_full[domains[i]] != 0, $sformatf(
          "domain %0d never reached its budget in any bank, so throttling was not exercised",
          domains[i]
          ));
  end
  check(counter == perf_acts[0], $sformatf(
        "ACT counter of domain 0: expected %0d from the command trace, seen %0d",
        perf_acts[0],
        counter
        ));
endtask

// =============================================================================
// shared_id_throttle: a throttled domain shares an AXI ID with another
// =============================================================================
// Domain 0 reads new rows of one bank with a small budget, so its reads wait
// for the next interval. Domain 1 reads with the same ID and with an ID of its
// own. A read of domain 1 on the shared ID may wait for the R beat ahead of
// it, and past that point it must return within the refresh run that the
// maintenance specification allows on its rank, followed by an unloaded read
// and one row cycle (PERF_ID_READ), plus the ABO term of the starvation bound
// when ALERT episodes are injected. Every request must complete. The knobs
// are +SIT_BUDGET=N, +SIT_SAME_BANK=1, +SIT_POSTPONE=N, +SIT_PULLIN=N,
// +SIT_ALERT=N (an ALERT raised every N cycles, ranks alternating) and
// +SIT_PERIODIC=1.
longint signed sit_alert_stop;

// Raise ALERT_n on one rank through the DRAM model, so that its release rules
// apply. Falls in periodic mode are exempt from the demand bound.
task automatic perf_raise_alert(int rank, bit periodic_mode);
  tb_dram_pkg::tb_dram_core core;
  core                         = u_dram.model();
  core.prac.asserted[rank]     = 1'b1;
  core.prac.rfm_received[rank] = 0;
  core.prac.release_wait[rank] = 1'b0;
  if (!periodic_mode) return;
  @(negedge clk);
  @(negedge clk);
  if (core.prac.wire_low && !core.prac.waived) begin
    core.prac.waived = 1'b1;
    mon.alert_wait   = 1'b0;
  end
endtask

// Longest time for which the refresh policy may hold one bank after the read
// becomes ready, from the programmed timing.
function automatic int unsigned perf_refresh_run();
  int unsigned entry;
  int unsigned refresh;
  int unsigned units;
  int unsigned run;
  entry = PERF_HOLD_CYCLES + 2 +
      perf_cycles_of(cfg_timing.t_cwl + NCK_PER_CYCLE + cfg_timing.t_wr) +
      perf_cycles_of(cfg_timing.t_rp) + 1;
  if (cfg_same_bank) begin
    refresh = perf_cycles_of(cfg_timing.t_rfcsb) + (BANKS_PER_BG - 1) * (PERF_HOLD_CYCLES + 3);
  end else begin
    refresh = perf_cycles_of(cfg_timing.t_rfc1);
  end
  units = (cfg_ref_postpone == 0) ? 1 : ((cfg_ref_postpone > 4) ? 4 : int'(cfg_ref_postpone));
  run   = entry + units * refresh;
  if (longint'(2 * run) >= perf_refi()) run += refresh;
  return run;
endfunction

task automatic t_shared_id_throttle();
  localparam int SHARED_ID = 5;
  tb_rng         rng;
  longint signed worst;
  longint signed bound;
  longint signed slack;
  int            budget;
  int            value;
  int            alert_every;
  bit            periodic_mode;
  int unsigned   d1_reads;
  logic [31:0]   status;

  if (!$value$plusargs("SIT_BUDGET=%d", budget)) budget = 1;
  if (!$value$plusargs("SIT_ALERT=%d", alert_every)) alert_every = 0;
  periodic_mode = $test$plusargs("SIT_PERIODIC=1");
  cfg_refresh   = 1;
  cfg_budget[0] = 8'(budget);
  cfg_periodic  = periodic_mode;
  if ($test$plusargs("SIT_SAME_BANK=1")) cfg_same_bank = 1;
  if ($value$plusargs("SIT_POSTPONE=%d", value)) cfg_ref_postpone = 3'(value);
  if ($value$plusargs("SIT_PULLIN=%d", value)) cfg_ref_pullin = 3'(value);
  watchdog_limit = 300000;
  power_on();
  dut_setup();
  perf_budget_limit[0] = budget;
  rng = new(seed * 6007);

  // Periodic mode also holds domain 1 to its quota, so it sends fewer reads
  d1_reads = periodic_mode ? 120 : 600;
  fabric.master[0].rd_limit = 2;
  for (int i = 0; i < 40; i++) begin
    fabric.master[0].add(0, make_addr(0, 3, 1, 2000 + i, 5), 1, 6, BURST_INCR, SHARED_ID);
  end
  for (int unsigned i = 0; i < d1_reads; i++) begin
    int unsigned id;
    id = rng.chance(50) ? SHARED_ID : 20;
    fabric.master[1].add(0, perf_random_addr(rng), rng.range(1, 4), 6, BURST_INCR, id,
                         rng.range(4, 20));
  end

  test_phase = "shared ID traffic";
  sit_alert_stop = cycle + 6 * perf_refi();
  if (alert_every != 0) begin
    fork
      begin
        int rank;
        rank = 0;
        while (cycle + alert_every < sit_alert_stop) begin
          clocks(alert_every);
          perf_raise_alert(rank, periodic_mode);
          rank = 1 - rank;
        end
      end
    join_none
  end
  clocks(int'(6 * perf_refi()));

  worst = perf_worst(0, 0);
  bound = longint'(perf_bound(0));
  slack = PERF_ID_READ + perf_refresh_run();
  if (alert_every != 0) slack += 63 + 17 + 255 + 6 + 4 * perf_cycles_of(cfg_timing.t_rfm);
  $display("shared_id_throttle: budget %0d, %s mode, %s refresh, postpone %0d, pull-in %0d, ALERT every %0d cycles",
           budget, periodic_mode ? "periodic" : "demand", cfg_same_bank ? "same-bank" : "all-bank",
           cfg_ref_postpone, cfg_ref_pullin, alert_every);
  $display("shared_id_throttle: domain 0 worst read wait %0d cycles (bound %0d), %0d ACTs, %0d episodes",
           worst, bound, perf_acts[0], mon.episodes);
  $display("shared_id_throttle: domain 1 worst R return %0d cycles, %0d past the R beat ahead on ID %0d, %0d on ID 20",
           perf_worst_return[1], perf_worst_excess[SHARED_ID][1], SHARED_ID, perf_worst_excess[20][1]);
  check(perf_pairs_full[0] != 0 || periodic_mode,
        "domain 0 never reached its budget, so it was not throttled");
  check(perf_acts[0] != 0, "domain 0 never activated");
  check(alert_every == 0 || mon.episodes != 0, "no ALERT episode although ALERTs were raised");
  if (!periodic_mode) begin
    check(worst <= bound, $sformatf(
          "oldest read of domain 0 (budget %0d): expected served within %0d cycles, seen %0d",
          budget,
          bound,
          worst
          ));
    // After enable each rank owes P refresh units and stays urgent until it
    // owes none, and only the other rank waits for a tRFC window, so one rank
    // may run its whole catch-up back to back while the read waits. From the
    // activation block the first REF takes at most HOLD_CYCLES for opened
    // rows, 2 cycles for the last scheduler command, the write close, tRP and
    // one lost arbitration. Every further REFab follows at tRFC1 because the
    // banks stay closed, and the rank takes an ACT again when the last tRFC1
    // ends, so the run is that entry plus P x tRFC1 (one unit for P = 0). In
    // same-bank mode the read's bank set is held by its own tRFCsb in each
    // unit and by the opened-row wait and REFsb of the three other sets. One
    // more unit is added when the catch-up of both ranks can reach the first
    // interval boundary, which adds one unit owed. At the reset timing with
    // P = 4 in all-bank mode the run is 46 + 4 x 104 = 462 cycles.
    check(perf_worst_excess[SHARED_ID][1] <= slack, $sformatf(
          "read on the shared ID after the R beat ahead of it: expected within %0d cycles, seen %0d",
          slack,
          perf_worst_excess[SHARED_ID][1]
          ));
  end
  check(perf_worst_return[1] > perf_refi() / 2,
        "no read of domain 1 waited behind a throttled read, so the coupling was not reached");
  perf_drain(periodic_mode ? 12 : 4);

  // Sticky bits raised on purpose by the ALERTs of periodic mode
  if (periodic_mode && rst_n) begin
    csr_read(REG_STATUS, status);
    check(alert_every == 0 || status[0], "STATUS.ALERT_PERIODIC not set by an ALERT in periodic mode");
    check(!status[1], "STATUS.PRD_LATE set: a scheduled command issued late");
    csr_write(REG_STATUS, 32'h3);
  end
endtask

// =============================================================================
// starve_rowhit: row-miss reads against row-hit streams from other domains
// =============================================================================
// Domains 0 to 2 keep row 100 of bank 0 open in every bank group of both
// ranks with streams of hits, and have room for more than one burst each.
// Domain 3 reads other rows of the same banks, and in starve_rowhit_wr half of
// its requests are writes, whose waits are held to the same bound.
task automatic t_starve_rowhit(bit with_writes);
  tb_rng rng;

  cfg_refresh   = 1;
  cfg_starve[3] = 16'd256;
  cfg_rd_cap[3] = 7'd4;
  for (int d = 0; d < 3; d++) cfg_rd_cap[d] = 7'd20;
  power_on();
  dut_setup();
  rng = new(seed * 7001);

  perf_row_stream(0, 0, 0, 100, 0, 32, 4000, 0, 0);
  perf_row_stream(1, 0, 0, 100, 32, 32, 4000, 16, 0);
  perf_row_stream(2, 1, 0, 100, 0, 64, 4000, 32, 0);
  fabric.master[3].rd_limit = 4;
  fabric.master[3].wr_limit = 4;
  for (int i = 0; i < (with_writes ? 1500 : 400); i++) begin
    fabric.master[3].add(with_writes && rng.chance(50), make_addr(rng.range(0, 1), rng.range(0, 7
                         ), 0, rng.range(200, 60000), rng.range(0, 63)), 1, 6, BURST_INCR,
                         48 + i % 4, rng.range(0, 30));
  end

  test_phase = "row-hit streams";
  clocks(int'(8 * perf_refi()));
  perf_check_backlog(0, 3, "starve_rowhit");

  for (int d = 0; d < 4; d++) begin
    for (int is_write = 0; is_write < 2; is_write++) begin
      longint signed worst;
      if (is_write && !(with_writes && d == 3)) continue;
      worst = perf_worst(d, is_write);
      $display("starve_rowhit: domain %0d worst %s wait %0d cycles (threshold %0d, bound %0d)", d,
               is_write ? "write" : "read", worst, cfg_starve[d], perf_bound(d));
      check(worst <= perf_bound(d), $sformatf(
            "oldest %s of domain %0d: expected served within %0d cycles, seen %0d",
            is_write ? "write" : "read",
            d,
            perf_bound(d),
            worst
            ));
    end
  end
  check(perf_worst(3, 0) >= int'(cfg_starve[3]) / 2,
        "domain 3 never waited near its threshold, so the row-hit streams did not hold it back");
  check(!with_writes || perf_wr_cols[3] != 0, "no write of domain 3 was served");
  perf_drain();
endtask

// =============================================================================
// write_cap_rowhit: writes at the cap in banks held open by read hits
// =============================================================================
// The row-hit streams of starve_rowhit, and domain 3 streams single-beat
// writes to new rows of the same banks, regulated by its status so that it
// stays at its write cap. As in write_stream, a domain at its write cap is
// expected to be served well before its entries turn starving, so half the
// threshold is used.
task automatic t_write_cap_rowhit();
  addr_t addr;

  cfg_refresh = 1;
  for (int d = 0; d < 3; d++) cfg_rd_cap[d] = 7'd20;
  power_on();
  dut_setup();

  perf_row_stream(0, 0, 0, 100, 0, 32, 4000, 0, 0);
  perf_row_stream(1, 0, 0, 100, 32, 32, 4000, 16, 0);
  perf_row_stream(2, 1, 0, 100, 0, 64, 4000, 32, 0);
  for (int i = 0; i < 4000; i++) begin
    addr = make_addr(i % 2, (i / 2) % NUM_BG, 0, 200 + i, i % 64);
    fabric.master[3].add(1, addr, 1, 6, BURST_INCR, 48 + i % 4);
  end

  test_phase = "row-hit streams";
  clocks(PERF_WARMUP);
  perf_window(int'(6 * perf_refi()));
  perf_check_backlog(0, 3, "write_cap_rowhit");
  $display("write_cap_rowhit: domain 3 wrote %0d in %0d cycles with %0d ACTs, write queue peak %0d of cap %0d, read utilization %0.3f",
           perf_win_wr[3], perf_win_cycles, perf_win_acts[3], perf_wq_peak[3], cfg_wr_cap[3],
           perf_rate(perf_win_sum(0, 2)));
  perf_print_breakdown("write_cap_rowhit");
  perf_check_waits("write_cap_rowhit");
  check(perf_wq_peak[3] + cfg_sched[21:16] > cfg_wr_cap[3], $sformatf(
        "domain 3 never held more than %0d queued writes, so it was never at its write cap",
        int'(cfg_wr_cap[3]) - int'(cfg_sched[21:16])));
  check(perf_worst(3, 1) < int'(cfg_starve[3]) / 2, $sformatf(
        "writes of domain 3 at its write cap: expected served within half the starvation threshold of %0d cycles, seen a wait of %0d",
        cfg_starve[3],
        perf_worst(3, 1)
        ));
  perf_drain();
endtask

// =============================================================================
// throttled_writes: a throttled domain fills its write cap beside readers
// =============================================================================
// Domain 0 has budget 1 and writes to new rows of one bank, so after its first
// ACT of an interval every queued write is throttled and its write cap stays
// full. Domain 0 is not regulated, so its AWs are presented whatever its
// status bit says. Victim read bandwidth must keep the hammer target. The
// writes that domain 0 gets through per interval are reported.
task automatic t_throttled_writes();
  longint signed   window;
  longint unsigned base_total;
  longint unsigned attacked_total;
  real             keep;

  cfg_refresh   = 1;
  cfg_budget[0] = 8'd1;
  window = PERF_WINDOW_REFI * perf_refi();
  watchdog_limit = 300000;
  power_on();
  dut_setup();
  perf_budget_limit[0] = 1;

  test_phase = "unattacked window";
  perf_victims(int'(window + PERF_WARMUP) / 2);
  clocks(PERF_WARMUP);
  perf_window(window);
  perf_check_backlog(1, 3, "throttled_writes");
  base_total = perf_win_sum(1, 3);
  perf_drain();

  test_phase = "attacked window";
  force wr_domain_full = '0;
  perf_victims(int'(window + 4 * perf_refi()) / 2);
  for (int i = 0; i < 3000; i++) begin
    fabric.master[0].add(1, make_addr(0, 2, 1, 3000 + i, i % 64), 1, 6, BURST_INCR, i % 4);
  end
  clocks(int'(2 * perf_refi()));
  perf_window(window);
  perf_check_backlog(0, 3, "throttled_writes");
  attacked_total = perf_win_sum(1, 3);

  keep = real'(attacked_total) / real'(base_total);
  $display("throttled_writes: victims unattacked %0.3f, attacked %0.3f of the bus, kept %0.3f",
           real'(base_total) / real'(window), real'(attacked_total) / real'(window), keep);
  $display("throttled_writes: domain 0 wrote %0d in %0d intervals with %0d ACTs, %0d closed unused, write queue peak %0d of cap %0d",
           perf_win_wr[0], PERF_WINDOW_REFI, perf_win_acts[0], perf_acts_unused[0], perf_wq_peak[0],
           cfg_wr_cap[0]);
  check(perf_wq_peak[0] >= cfg_wr_cap[0], $sformatf(
        "domain 0 never held %0d queued writes, so the at-cap case was not reached", cfg_wr_cap[0]));
  check(keep >= PERF_KEEP_TARGET, $sformatf(
        "victim read bandwidth with throttled writes queued: expected at least %0.2f of unattacked, seen %0.3f",
        PERF_KEEP_TARGET,
        keep
        ));
  perf_drain();
  release wr_domain_full;
endtask

`include "tb_tests_iso.svh"
`include "tb_tests_quota.svh"

// =============================================================================
// Dispatch
// =============================================================================
task automatic run_perf_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "util_random4":       t_util_random4();
    "hammer_budget":      t_hammer_bandwidth(1);
    "hammer_nobudget":    t_hammer_bandwidth(0);
    "hammer_spread":      t_hammer_bandwidth(1, 1);
    "shares_3to1":        t_shares_3to1();
    "write_stream":       t_write_stream();
    "budget_word":        t_budget_word();
    "shared_id_throttle": t_shared_id_throttle();
    "starve_rowhit":      t_starve_rowhit(0);
    "starve_rowhit_wr":   t_starve_rowhit(1);
    "throttled_writes":   t_throttled_writes();
    "write_cap_rowhit":   t_write_cap_rowhit();
    default: begin
      run_iso_test(name, handled);
      if (!handled) run_quota_test(name, handled);
    end
  endcase
endtask
