// =============================================================================
// tb_tests_maint.svh : maintenance, PRAC and register tests
// =============================================================================

// =============================================================================
// Constants
// =============================================================================
localparam int MAINT_ALERT_BOUND = 63;  // ALERT_n fall to first RFMab, cycles
localparam int MAINT_DETECT = 3;  // synchronizer and detection register
localparam int MAINT_DRAIN = 29;  // per-rank figure without the stop term, default timing
localparam int MAINT_DRAIN_MIN_B = 2;  // stop term below which the drain request comes at f + 4
localparam int MAINT_LARGEST_B = 34;
localparam int MAINT_QUIET = 256;  // post-reset quiet time
localparam int MAINT_FOLLOW_SLACK = 12;  // episode end to follow-on RFM
localparam int MAINT_ENABLE_OFFSET = 1;  // ENABLE access phase to the grid origin

// Write drain CWL + 8 + tWR and tRP in cycles, each at least 4
function automatic int maint_drain_cycles();
  int drain;
  drain = (int'(cfg_timing.t_cwl) + 8 + int'(cfg_timing.t_wr) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  return (drain < 4) ? 4 : drain;
endfunction

function automatic int maint_rp_cycles();
  int precharge;
  precharge = (int'(cfg_timing.t_rp) + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  return (precharge < 4) ? 4 : precharge;
endfunction

// Per-rank ALERT-to-RFM figure at the live settings, 6 + S + D + R, with S
// the stop term of the refresh mode. It is 29 + max(B, 2) at the default
// timing set in all-bank mode.
function automatic int maint_rank_bound(int b);
  int least;
  least = cfg_same_bank ? 4 : MAINT_DRAIN_MIN_B;
  return 6 + ((b < least) ? least : b) + maint_drain_cycles() + maint_rp_cycles();
endfunction

localparam logic [APB_ADDR_W-1:0] MAINT_CNT_EPISODE = REG_GCNT_BASE + 12'h010;
localparam logic [APB_ADDR_W-1:0] MAINT_CNT_PRD_RFM = REG_GCNT_BASE + 12'h000;

localparam int STATUS_ALERT_PERIODIC = 0;
localparam int STATUS_PRD_LATE = 1;
localparam int STATUS_EPISODE = 8;
localparam int STATUS_PERIODIC_LIVE = 10;
localparam int STATUS_APPLY_PENDING = 11;

// =============================================================================
// Knobs
// =============================================================================
int maint_stop_bound;
int maint_rfms;
int maint_settle;
bit maint_same_bank;
int maint_postpone;
int maint_pullin;
bit maint_refresh;
bit maint_periodic;
int maint_prd_period;
int maint_prd_quiet;
int maint_prd_cap;
int maint_prd_quota[NUM_DOMAINS];  // 0 parks the domain in phase 7
bit maint_quota_set;
int maint_alert_limit;  // per-rank bound of a new episode, cycles from the fall

// =============================================================================
// Bus and ALERT recorder
// =============================================================================
typedef struct {
  longint cycle;
  cmd_e   cmd;
  int     rank;
  int     bg;
  int     ba;
  bit     traced;
  int     domain;
} maint_cmd_t;

maint_cmd_t maint_cmds               [$];
longint     maint_falls              [$];
longint     maint_rises              [$];
longint     maint_resets             [$];
longint     maint_releases           [$];
longint     maint_enables            [$];
bit         maint_alert_prev = 1'b1;
bit         maint_rst_prev = 1'b0;
bit         maint_enable_prev = 1'b0;
cmd_e       maint_last_col = CMD_NOP;
bit         maint_waive_all = 1'b0;
int         maint_waived = 0;

always @(posedge clk) begin
  if (rst_n && cmd1_valid === 1'b1) begin
    maint_cmd_t c;
    c.cycle  = cycle;
    c.cmd    = cmd_e'(cmd1_type);
    c.rank   = int'(cmd1_rank);
    c.bg     = int'(cmd1_bg);
    c.ba     = int'(cmd1_ba);
    c.traced = cmd1_trace_valid;
    c.domain = int'(cmd1_trace_domain);
    maint_cmds.push_back(c);
  end
  if (rst_n && cmd0_valid === 1'b1) maint_last_col = cmd_e'(cmd0_type);

  if (!rst_n && maint_rst_prev) maint_resets.push_back(cycle);
  if (rst_n && !maint_rst_prev) maint_releases.push_back(cycle);
  if (!rst_n) maint_enable_prev = 1'b0;
  maint_rst_prev = rst_n;

  if (alert_n !== maint_alert_prev) begin
    if (alert_n === 1'b0) maint_falls.push_back(cycle);
    else maint_rises.push_back(cycle);
  end
  maint_alert_prev = (alert_n !== 1'b0);

  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL) begin
    if (apb_pwdata[0] && !maint_enable_prev) maint_enables.push_back(cycle);
    maint_enable_prev = apb_pwdata[0];
  end
end

// The DRAM model bounds the first RFMab after every fall of ALERT_n. Falls
// that the specification exempts (periodic mode, or raised by the test inside
// an episode) are waived in the model and checked here instead.
always @(negedge clk) begin
  if (maint_waive_all && u_dram.core != null && u_dram.core.prac.wire_low &&
      !u_dram.core.prac.waived) begin
    u_dram.core.prac.waived = 1'b1;
    maint_waived++;
  end
end

int unsigned maint_fresh;
int unsigned maint_follow;
int          maint_worst_rank;
int          maint_worst_first;
int          maint_worst_follow;
int          maint_worst_exempt;
int          maint_rank_checks;
int          maint_forced_refs;

// =============================================================================
// Tests
// =============================================================================
// Every test and helper is a method, so that the generated C++ keeps them
// apart instead of inlining them all into the one initial process.
class maint_tests;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  function void maint_knobs();
    int value;
    maint_stop_bound = 16;
    maint_rfms       = 1;
    maint_settle     = 8;
    maint_same_bank  = 0;
    maint_postpone   = 4;
    maint_pullin     = 4;
    maint_refresh    = 1;
    maint_periodic   = 0;
    maint_prd_period = 682;
    maint_prd_quiet  = 32;
    maint_prd_cap    = 5;
    maint_quota_set  = 0;
    maint_alert_limit = MAINT_ALERT_BOUND;
    for (int d = 0; d < NUM_DOMAINS; d++) maint_prd_quota[d] = 0;
    if ($value$plusargs("MAINT_STOP_BOUND=%d", value)) maint_stop_bound = value;
    if ($value$plusargs("MAINT_RFMS=%d", value)) maint_rfms = value;
    if ($value$plusargs("MAINT_SETTLE=%d", value)) maint_settle = value;
    if ($value$plusargs("MAINT_SAME_BANK=%d", value)) maint_same_bank = (value != 0);
    if ($value$plusargs("MAINT_POSTPONE=%d", value)) maint_postpone = value;
    if ($value$plusargs("MAINT_PULLIN=%d", value)) maint_pullin = value;
    if ($value$plusargs("MAINT_PRD_PERIOD=%d", value)) maint_prd_period = value;
    if ($value$plusargs("MAINT_PRD_QUIET=%d", value)) maint_prd_quiet = value;
    if ($value$plusargs("MAINT_PRD_CAP=%d", value)) maint_prd_cap = value;
  endfunction

  function logic [1:0] maint_rfm_code();
    case (maint_rfms)
      1:       return 2'd0;
      2:       return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function int maint_cycles(int nck);
    return (nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  endfunction

  function int maint_t_rfm();
    return maint_cycles(int'(cfg_timing.t_rfm));
  endfunction

  function int maint_t_rfc();
    return maint_cycles(int'(cfg_timing.t_rfc1));
  endfunction

  function int maint_t_rfcsb();
    return maint_cycles(int'(cfg_timing.t_rfcsb));
  endfunction

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  task maint_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    csr_write(addr, data);
  endtask

  task maint_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    csr_read(addr, data);
  endtask

  task maint_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    csr_expect(addr, expected, mask);
  endtask

  task maint_quiet();
    wait_quiet();
  endtask

  task maint_clocks(int unsigned count);
    clocks(count);
  endtask

  // ---------------------------------------------------------------------------
  // ALERT injection
  // ---------------------------------------------------------------------------
  // Sets the DRAM model's own ALERT state of one rank, so its release rules
  // (RECEIPT or END) and its checks apply as for a row at threshold. Called at
  // a falling edge, ALERT_n is low from the second rising edge on.
  function void maint_raise(int rank);
    tb_dram_pkg::tb_dram_core core;
    core                         = u_dram.model();
    core.prac.asserted[rank]     = 1'b1;
    core.prac.rfm_received[rank] = 0;
    core.prac.release_wait[rank] = 1'b0;
  endfunction

  // Raise on one rank; a fall that finds an episode in progress is waived in
  // the model and judged by the follow-on rule below.
  task maint_raise_at_negedge(int rank, bit waive);
    int unsigned falls;
    falls = maint_falls.size();
    maint_raise(rank);
    @(negedge clk);
    @(negedge clk);
    if (waive && maint_falls.size() != falls && !u_dram.core.prac.waived) begin
      u_dram.core.prac.waived = 1'b1;
      mon.alert_wait = 1'b0;
      maint_waived++;
    end
  endtask

  // Returns at the falling edge before the bus cycle of the command
  task maint_wait_bus(cmd_e kind, int rank, int ba, longint signed limit, output bit found,
                      output int seen_rank);
    longint signed start;
    start     = cycle;
    found     = 1'b0;
    seen_rank = -1;
    while (!found && cycle - start < limit) begin
      @(negedge clk);
      if (rst_n && cmd1_valid === 1'b1 && cmd_e'(cmd1_type) == kind &&
          (rank < 0 || int'(cmd1_rank) == rank) && (ba < 0 || int'(cmd1_ba) == ba)) begin
        found     = 1'b1;
        seen_rank = int'(cmd1_rank);
      end
    end
  endtask

  task maint_wait_calm(int unsigned calm, longint signed limit = 20000);
    int unsigned   high;
    longint signed start;
    high  = 0;
    start = cycle;
    while (high < calm && cycle - start < limit) begin
      @(posedge clk);
      high = (alert_n === 1'b1) ? high + 1 : 0;
    end
    check(high >= calm, $sformatf("ALERT_n still low %0d cycles after the wait began", limit));
  endtask

  task maint_wait_until(longint signed target);
    while (cycle < target) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  // The common setup, with the maintenance registers taken from the knobs
  task maint_setup();
    cfg_refresh      = maint_refresh;
    cfg_same_bank    = maint_same_bank;
    cfg_ref_postpone = 3'(maint_postpone);
    cfg_ref_pullin   = 3'(maint_pullin);
    cfg_periodic     = maint_periodic;
    cfg_abo          = {8'd0, 8'(maint_settle), 6'd0, maint_rfm_code(), 2'd0, 6'(maint_stop_bound)};
    cfg_prd_period   = {16'd0, 16'(maint_prd_period)};
    cfg_prd_cfg      = {16'd0, 8'(maint_prd_cap), 8'(maint_prd_quiet)};
    if (maint_quota_set) maint_write_quotas();
    dut_setup();
  endtask

  // ---------------------------------------------------------------------------
  // Periodic quotas
  // ---------------------------------------------------------------------------
  // Every listed domain in phase 0 of a rotation of one period, so it may
  // activate in every period. The rest stay in phase 7, which a rotation of
  // one never reaches, so they add nothing to the QUOTA_OVER sum.
  function void maint_use_quota(int domain, int quota);
    maint_prd_quota[domain] = quota;
    maint_quota_set = 1'b1;
  endfunction

  task maint_write_quotas();
    int sum;
    sum = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) if (cfg_dom_enable[d]) sum += maint_prd_quota[d];
    check(maint_prd_cap == 0 || sum <= maint_prd_cap, $sformatf(
          "quotas of phase 0 sum to %0d, over ACT_CAP %0d", sum, maint_prd_cap));
    maint_write(REG_PRD_ROT, 32'd1);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (maint_prd_quota[d] == 0) maint_write(dom_reg(d, 'h10), {13'd0, 3'd7, 8'd0, 8'd1});
      else maint_write(dom_reg(d, 'h10), {13'd0, 3'd0, 8'd0, 8'(maint_prd_quota[d])});
    end
  endtask

  // First cycle of the refresh-interval grid of the last ENABLE
  function longint signed maint_origin();
    if (maint_enables.size() == 0) return -1;
    return maint_enables[$] + MAINT_ENABLE_OFFSET;
  endfunction

  function longint signed maint_boundary(int k);
    return maint_origin() + longint'(k) * longint'(cfg_timing.t_refi);
  endfunction

  // Register read whose value reflects the state in the cycle returned
  task maint_read_at(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                     output longint signed state_cycle);
    state_cycle = cycle + 1;
    maint_read(addr, data);
  endtask

  task maint_read64(logic [APB_ADDR_W-1:0] addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    maint_read(addr, low);
    maint_read(addr + 12'h4, high);
    value = {high, low};
  endtask

  // Polls a STATUS bit until it reads want; returns the state cycles of the
  // last read before the change and the first read after it
  task maint_poll_status(int bit_index, bit want, longint signed limit,
                         output longint signed state_before, output longint signed state_after);
    logic [31:0] data;
    longint signed state;
    longint signed start;
    state_before = -1;
    state_after = -1;
    start = cycle;
    while (cycle - start < limit) begin
      maint_read_at(REG_STATUS, data, state);
      if (data[bit_index] == want) begin
        state_after = state;
        break;
      end
      state_before = state;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Record queries
  // ---------------------------------------------------------------------------
  function longint signed maint_first(cmd_e kind, int rank, longint signed from,
                                      longint signed last_cycle = 64'h7FFF_FFFF_FFFF_FFFF);
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle > last_cycle) break;
      if (maint_cmds[i].cycle >= from && maint_cmds[i].cmd == kind &&
          (rank < 0 || maint_cmds[i].rank == rank))
        return maint_cmds[i].cycle;
    end
    return -1;
  endfunction

  function longint signed maint_last(cmd_e kind, int rank, longint signed from,
                                     longint signed last_cycle);
    longint signed found;
    found = -1;
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle > last_cycle) break;
      if (maint_cmds[i].cycle >= from && maint_cmds[i].cmd == kind &&
          (rank < 0 || maint_cmds[i].rank == rank))
        found = maint_cmds[i].cycle;
    end
    return found;
  endfunction

  function bit maint_is_ref(cmd_e kind);
    return (kind == CMD_REFAB) || (kind == CMD_REFSB);
  endfunction

  function longint signed maint_first_ref(int rank, longint signed from, longint signed last_cycle);
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle > last_cycle) break;
      if (maint_cmds[i].cycle >= from && maint_is_ref(
              maint_cmds[i].cmd
          ) && (rank < 0 || maint_cmds[i].rank == rank))
        return maint_cmds[i].cycle;
    end
    return -1;
  endfunction

  // A refresh of the rank in cycle at may belong to a forced claim (Refresh,
  // RFM and ALERT Back-Off, section 2.2). The debt in whole units is counted
  // on the interval grid from the last enable. Only the claim conditions on the
  // debt and the window W are tested, so the result is an upper bound.
  function bit maint_may_be_forced(int rank, longint signed at);
    longint signed origin;
    longint signed refi;
    longint signed window;
    longint signed next;
    longint signed passed;
    int            postpone;
    int            units;
    int            subunits;
    int            debt;

    origin = maint_origin();
    if (origin < 0 || at < origin) return 0;
    refi     = longint'(cfg_timing.t_refi);
    postpone = (maint_postpone > 4) ? 4 : maint_postpone;
    window   = 2 * (maint_rfms * maint_t_rfm() + maint_stop_bound + 64 +
                    (maint_same_bank ? 4 * maint_t_rfcsb() : maint_t_rfc()));
    units    = 0;
    subunits = 0;
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle >= at) break;
      if (maint_cmds[i].cycle < origin || maint_cmds[i].rank != rank) continue;
      if (maint_cmds[i].cmd == CMD_REFAB) units++;
      if (maint_cmds[i].cmd == CMD_REFSB) subunits++;
    end
    passed = (at - origin) / refi;
    next   = origin + (passed + 1) * refi;
    debt   = postpone + int'(passed) - units - subunits / BANKS_PER_BG;

    if (debt > postpone && next - at < window) return 1;
    if (postpone >= 1 && window > refi && debt == postpone && next + refi - at < window) return 1;
    return 0;
  endfunction

  // First refresh in [from, last_cycle] that cannot belong to a forced claim
  function longint signed maint_first_unforced_ref(longint signed from, longint signed last_cycle);
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle > last_cycle) break;
      if (maint_cmds[i].cycle < from || !maint_is_ref(maint_cmds[i].cmd)) continue;
      if (!maint_may_be_forced(maint_cmds[i].rank, maint_cmds[i].cycle)) return maint_cmds[i].cycle;
      maint_forced_refs++;
    end
    return -1;
  endfunction

  function longint signed maint_next_rise(longint signed from);
    foreach (maint_rises[i]) if (maint_rises[i] > from) return maint_rises[i];
    return -1;
  endfunction

  function int unsigned maint_count_acts(int domain, int bank, longint signed from,
                                         longint signed last_cycle);
    int unsigned count;
    count = 0;
    foreach (maint_cmds[i]) begin
      maint_cmd_t c;
      c = maint_cmds[i];
      if (c.cycle > last_cycle) break;
      if (c.cycle < from || c.cmd != CMD_ACT) continue;
      if (domain >= 0 && !(c.traced && c.domain == domain)) continue;
      if (bank >= 0 && ((c.rank << 5) | (c.bg << 2) | c.ba) != bank) continue;
      count++;
    end
    return count;
  endfunction

  function void maint_rfm_list(longint signed from, longint signed last_cycle, output longint q[$],
                               output int ranks[$]);
    q.delete();
    ranks.delete();
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle > last_cycle) break;
      if (maint_cmds[i].cycle >= from && maint_cmds[i].cmd == CMD_RFMAB) begin
        q.push_back(maint_cmds[i].cycle);
        ranks.push_back(maint_cmds[i].rank);
      end
    end
  endfunction

  // An episode that overlaps a reset or its quiet time
  function bit maint_near_reset(longint signed at);
    foreach (maint_resets[i]) begin
      longint signed release_cycle;
      release_cycle = (i + 1 < maint_releases.size()) ? maint_releases[i+1] : -1;
      if (at >= maint_resets[i] - 200 && (release_cycle < 0 || at <= release_cycle + MAINT_QUIET + 40))
        return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // ALERT checks
  // ---------------------------------------------------------------------------
  // Every demand-mode fall of ALERT_n in [from, until]
  function void maint_check_alerts(longint signed from, longint signed last_cycle);
    int t_rfm;
    int t_rfc;
    int t_rfcsb;
    int t_rp;
    int budget_b;

    t_rfm              = maint_t_rfm();
    t_rfc              = maint_t_rfc();
    t_rfcsb            = maint_t_rfcsb();
    t_rp               = maint_rp_cycles();
    budget_b           = maint_stop_bound;
    maint_fresh        = 0;
    maint_follow       = 0;
    maint_worst_rank   = -1;
    maint_worst_first  = -1;
    maint_worst_follow = -1;
    maint_worst_exempt = -1;
    maint_rank_checks  = 0;
    maint_forced_refs  = 0;

    foreach (maint_falls[i]) begin
      longint signed f;
      longint signed rise;
      longint signed previous;
      longint signed first_any;
      longint signed last_rfm;
      longint signed act_from;
      longint signed chain_end;
      bit            fresh;
      bit            cleared;

      f = maint_falls[i];
      if (f < 2 || f < from || f > last_cycle || maint_near_reset(f)) continue;
      rise     = maint_next_rise(f);
      previous = maint_last(CMD_RFMAB, -1, 0, f - 1);
      fresh    = (previous < 0) || (f >= previous + t_rfm + maint_settle + 4);
      if (fresh) maint_fresh++;
      else maint_follow++;
      first_any = -1;
      last_rfm  = -1;

      // Inside an episode: the burst in progress, and the end it sets
      chain_end = previous;
      if (!fresh) begin
        longint signed next;
        next = maint_first(CMD_RFMAB, -1, chain_end + 1, chain_end + t_rfm + 2);
        while (next >= 0) begin
          chain_end = next;
          next = maint_first(CMD_RFMAB, -1, chain_end + 1, chain_end + t_rfm + 2);
        end
        chain_end += t_rfm;
      end
      cleared = !fresh && rise >= 0 && rise + 3 < chain_end + maint_settle;

      for (int r = 0; r < NUM_RANKS; r++) begin
        longint signed rfm;
        longint signed bound;
        longint signed refab;
        longint signed any_ref;
        string         rule;

        rfm   = maint_first(CMD_RFMAB, r, f);
        bound = chain_end + maint_settle + MAINT_FOLLOW_SLACK;
        if (bound < f + maint_alert_limit) bound = f + maint_alert_limit;
        // A forced REFab may start once the rank owes no RFM, so one still in
        // tRFC1 when the follow-on starts holds its RFM until E + 1 (section 3.2)
        if (!fresh && !maint_same_bank) begin
          refab = maint_last(CMD_REFAB, r, f - t_rfc + 1, chain_end + maint_settle + 4);
          if (refab >= 0 && refab + t_rfc + 1 > bound) bound = refab + t_rfc + 1;
        end
        // Cleared by the burst in progress: no follow-on is owed
        if (cleared && (rfm < 0 || rfm > bound)) continue;
        if (rfm < 0) begin
          test_error($sformatf(
                     "ALERT_n fell in cycle %0d: expected an RFMab to rank %0d, seen none", f, r));
          continue;
        end
        if (first_any < 0 || rfm < first_any) first_any = rfm;
        maint_rank_checks++;

        if (fresh) begin
          longint signed refsb;
          longint signed forced;
          longint signed forced_end;
          bound = f + maint_alert_limit;
          rule  = $sformatf("%0d-cycle bound per rank", maint_alert_limit);
          refab = maint_last(CMD_REFAB, r, f - t_rfc + 1, f + 5);
          refsb = maint_last(CMD_REFSB, r, f - t_rfcsb + 1, f + 5);
          // A refresh after a + 2 and before the RFM can only be the unit of a
          // forced claim held at a (section 3.2)
          forced = maint_last(maint_same_bank ? CMD_REFSB : CMD_REFAB, r, f + 6, rfm - 1);
          if (forced >= 0 && !maint_may_be_forced(r, forced)) forced = -1;
          if (!maint_same_bank && refab >= 0 && refab + t_rfc + 1 > bound) begin
            bound = refab + t_rfc + 1;
            rule  = $sformatf("end of the REFab of cycle %0d plus one", refab);
          end
          if (maint_same_bank && refsb >= 0 && refsb + t_rfcsb + t_rp + 2 > bound) begin
            bound = refsb + t_rfcsb + t_rp + 2;
            rule  = $sformatf("end of the REFsb of cycle %0d, tRP and two", refsb);
          end
          if (forced >= 0) begin
            forced_end = forced + (maint_same_bank ? t_rfcsb : t_rfc) + t_rp + 2;
            if (forced_end > bound) begin
              bound = forced_end;
              rule  = $sformatf("end of the forced refresh of cycle %0d, tRP and two", forced);
            end
          end
          if (bound > f + maint_alert_limit) begin
            if (int'(rfm - f) > maint_worst_exempt) maint_worst_exempt = int'(rfm - f);
          end else begin
            if (int'(rfm - f) > maint_worst_rank) maint_worst_rank = int'(rfm - f);
          end
          check(rfm <= bound, $sformatf(
                "ALERT_n fell in cycle %0d: expected rank %0d RFMab by cycle %0d (%s), seen %0d",
                f,
                r,
                bound,
                rule,
                rfm
                ));

          any_ref = maint_first_ref(r, f - t_rfc, f + 5);
          if (any_ref < 0 && forced < 0 && budget_b <= MAINT_LARGEST_B) begin
            check(rfm <= f + maint_rank_bound(budget_b), $sformatf(
                  "ALERT_n fell in cycle %0d, no refresh on rank %0d: expected RFMab within the per-rank sum of %0d cycles, seen %0d",
                  f,
                  r,
                  maint_rank_bound(budget_b),
                  rfm - f
                  ));
          end

          // Rest of the burst, tRFM apart
          begin
            longint signed prev;
            prev = rfm;
            for (int k = 1; k < maint_rfms; k++) begin
              longint signed next;
              next = maint_first(CMD_RFMAB, r, prev + 1);
              check(next >= 0 && next <= prev + t_rfm + 1, $sformatf(
                    "episode of cycle %0d: expected RFMab %0d of rank %0d by cycle %0d, seen %0d",
                    f,
                    k + 1,
                    r,
                    prev + t_rfm + 1,
                    next
                    ));
              if (next < 0) break;
              prev = next;
            end
            if (prev > last_rfm) last_rfm = prev;
          end
        end else begin
          if (!cleared && int'(rfm - (chain_end + maint_settle)) > maint_worst_follow) begin
            maint_worst_follow = int'(rfm - (chain_end + maint_settle));
          end
          check(rfm <= bound, $sformatf(
                "ALERT_n fell in cycle %0d inside the episode of RFMab %0d: expected rank %0d RFMab by cycle %0d, seen %0d",
                f,
                previous,
                r,
                bound,
                rfm
                ));
          if (rfm > last_rfm) last_rfm = rfm;
        end
      end

      if (fresh && first_any >= 0 && int'(first_any - f) > maint_worst_first) begin
        maint_worst_first = int'(first_any - f);
      end

      // Activations stop after the stop bound and stay stopped while ALERT_n is low
      act_from = f + MAINT_DETECT + budget_b + 3;
      if (!fresh && f + 2 < chain_end + maint_settle) act_from = f;
      foreach (maint_cmds[j]) begin
        maint_cmd_t c;
        c = maint_cmds[j];
        if (c.cycle < act_from) continue;
        if (rise >= 0 && c.cycle >= rise) break;
        if (c.cycle > last_cycle) break;
        if (c.cmd == CMD_ACT) begin
          test_error($sformatf(
                     "ALERT_n fell in cycle %0d (%s): expected no ACT from cycle %0d until it rises in %0d, seen ACT rank %0d in %0d",
                     f,
                     fresh ? "new episode" : "inside an episode",
                     act_from,
                     rise,
                     c.rank,
                     c.cycle
                     ));
          break;
        end
      end

      // No refresh starts from detection until the RFMs and the settle time
      // are over, except one of a forced claim, which a rank that owes no RFM
      // may make
      if (fresh && last_rfm >= 0) begin
        longint signed refresh;
        refresh = maint_first_unforced_ref(f + MAINT_DETECT + 3,
                                           last_rfm + t_rfm + maint_settle + 2);
        check(refresh < 0, $sformatf(
              "ALERT_n fell in cycle %0d: expected no refresh from cycle %0d to %0d, seen one in %0d",
              f,
              f + MAINT_DETECT + 3,
              last_rfm + t_rfm + maint_settle + 2,
              refresh
              ));
      end
    end
  endfunction

  function void maint_alert_summary(string name);
    $display(
        "%s: %0d new episodes, %0d falls inside an episode, %0d rank checks, worst per rank %0d, worst first RFM %0d, worst after tRFC1 %0d, worst follow-on past settle %0d, waived in the model %0d, refreshes after detection taken as forced %0d",
        name, maint_fresh, maint_follow, maint_rank_checks, maint_worst_rank, maint_worst_first,
        maint_worst_exempt, maint_worst_follow, maint_waived, maint_forced_refs);
  endfunction

  // ---------------------------------------------------------------------------
  // Refresh checks
  // ---------------------------------------------------------------------------
  // Refresh windows of the two ranks never overlap, REFsb sets go 0 to 3 in
  // order, and the debt counted on the interval grid stays in [-U, P + 1].
  function void maint_check_refresh(longint signed from, longint signed last_cycle, bit check_debt);
    longint signed busy_end  [NUM_RANKS];
    int            next_set  [NUM_RANKS];
    int            quarters  [NUM_RANKS];
    int            worst_high[NUM_RANKS];
    int            worst_low [NUM_RANKS];
    int            boundary;
    int            postpone;
    int            pullin;
    longint signed origin;

    postpone = (maint_postpone > 4) ? 4 : maint_postpone;
    pullin   = (maint_pullin > 4) ? 4 : maint_pullin;
    origin   = maint_origin();
    boundary = 1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      busy_end[r]   = -1;
      next_set[r]   = 0;
      quarters[r]   = 4 * postpone;
      worst_high[r] = quarters[r];
      worst_low[r]  = quarters[r];
    end

    foreach (maint_cmds[i]) begin
      maint_cmd_t    c;
      longint signed start_nck;
      int            other;
      c = maint_cmds[i];
      if (c.cycle < from) continue;
      if (c.cycle > last_cycle) break;

      while (check_debt && origin >= 0 && c.cycle >= origin + longint'(boundary) * longint'(
          cfg_timing.t_refi)) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          quarters[r] += 4;
          if (quarters[r] > worst_high[r]) worst_high[r] = quarters[r];
        end
        boundary++;
      end
      if (!maint_is_ref(c.cmd)) continue;

      start_nck = c.cycle * NCK_PER_CYCLE + ROW_PHASE;
      other = 1 - c.rank;
      check(start_nck >= busy_end[other], $sformatf(
            "%s rank %0d in cycle %0d: expected the other rank out of its refresh (until nCK %0d), seen nCK %0d",
            c.cmd.name(),
            c.rank,
            c.cycle,
            busy_end[other],
            start_nck
            ));
      busy_end[c.rank] = start_nck + ((c.cmd == CMD_REFAB) ? cfg_timing.t_rfc1 : cfg_timing.t_rfcsb);

      if (c.cmd == CMD_REFSB) begin
        check(c.ba == next_set[c.rank], $sformatf(
              "REFsb rank %0d in cycle %0d: expected bank set %0d, seen %0d",
              c.rank,
              c.cycle,
              next_set[c.rank],
              c.ba
              ));
        next_set[c.rank] = (c.ba + 1) % BANKS_PER_BG;
        quarters[c.rank] -= 1;
      end else begin
        quarters[c.rank] -= 4;
      end
      if (quarters[c.rank] < worst_low[c.rank]) worst_low[c.rank] = quarters[c.rank];
    end

    if (!check_debt) return;
    for (int r = 0; r < NUM_RANKS; r++) begin
      $display(
          "refresh: rank %0d debt between %0.2f and %0.2f units (P %0d, U %0d), %0.2f at the end",
          r, worst_low[r] / 4.0, worst_high[r] / 4.0, postpone, pullin, quarters[r] / 4.0);
      check(worst_high[r] <= 4 * (postpone + 1), $sformatf(
            "rank %0d refresh debt: expected at most P + 1 = %0d, seen %0.2f",
            r,
            postpone + 1,
            worst_high[r] / 4.0
            ));
      check(worst_low[r] >= -4 * pullin, $sformatf(
            "rank %0d refresh debt: expected at least -U = %0d, seen %0.2f",
            r,
            -pullin,
            worst_low[r] / 4.0
            ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Periodic grid
  // ---------------------------------------------------------------------------
  // Expected maintenance commands of one rank: RFMab slots every P, REFab slots
  // every tREFI, each issued at its slot or at the end of the rank's previous
  // scheduled command. Slots whose quiet window starts before from are not in
  // periodic mode and are left out.
  function void maint_grid_rank(int rank, longint signed origin, longint signed from,
                                longint signed last_cycle, bit with_ref, output longint q[$],
                                output bit is_ref[$]);
    longint signed rfm_slot;
    longint signed ref_slot;
    longint signed busy;
    longint signed period;
    longint signed refi;

    period   = longint'(maint_prd_period);
    refi     = longint'(cfg_timing.t_refi);
    rfm_slot = origin + ((rank == 0) ? period : period / 2) + 3;
    ref_slot = origin + refi / 8 + ((rank == 0) ? 0 : refi / 2) + 4;
    busy     = -1;
    q.delete();
    is_ref.delete();
    while (rfm_slot - maint_prd_quiet < from) rfm_slot += period;
    while (ref_slot - maint_prd_quiet < from) ref_slot += refi;

    while (1) begin
      bit            take_ref;
      longint signed slot;
      longint signed at;
      take_ref = with_ref && (ref_slot < rfm_slot);
      slot = take_ref ? ref_slot : rfm_slot;
      if (slot > last_cycle) break;
      at = (slot > busy) ? slot : busy;
      if (take_ref) begin
        q.push_back(at);
        is_ref.push_back(1'b1);
        busy = at + maint_t_rfc();
        ref_slot += refi;
      end else begin
        for (int n = 0; n < maint_rfms; n++) begin
          q.push_back(at);
          is_ref.push_back(1'b0);
          at += maint_t_rfm();
        end
        busy = at;
        rfm_slot += period;
      end
    end
  endfunction

  // Compares the RFMab (and REFab) commands seen in [from, until] with the grid
  function int maint_check_grid(longint signed origin, longint signed from,
                                longint signed last_cycle, bit with_ref, string what);
    int checked;
    checked = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint expected[$];
      bit     is_ref  [$];
      longint seen_rfm[$];
      longint seen_ref[$];
      longint want_rfm[$];
      longint want_ref[$];
      maint_grid_rank(r, origin, from, last_cycle - 130, with_ref, expected, is_ref);
      foreach (expected[i]) begin
        longint at;
        at = expected[i];
        // Both ranks in one cycle: rank 1 follows one cycle later
        if (r == 1) begin
          longint other    [$];
          bit     other_ref[$];
          maint_grid_rank(0, origin, from, last_cycle, with_ref, other, other_ref);
          foreach (other[j]) if (other[j] == at) at++;
        end
        if (is_ref[i]) want_ref.push_back(at);
        else want_rfm.push_back(at);
      end
      foreach (maint_cmds[i]) begin
        if (maint_cmds[i].cycle < from || maint_cmds[i].cycle > last_cycle - 130) continue;
        if (maint_cmds[i].rank != r) continue;
        if (maint_cmds[i].cmd == CMD_RFMAB) seen_rfm.push_back(maint_cmds[i].cycle);
        if (maint_is_ref(maint_cmds[i].cmd)) seen_ref.push_back(maint_cmds[i].cycle);
      end
      for (int i = 0; i < want_rfm.size() || i < seen_rfm.size(); i++) begin
        if (i >= want_rfm.size() || i >= seen_rfm.size() || want_rfm[i] != seen_rfm[i]) begin
          test_error($sformatf(
                     "%s: rank %0d RFMab %0d after cycle %0d: expected cycle %0d (origin + %0d), seen %0d",
                     what,
                     r,
                     i,
                     from,
                     (i < want_rfm.size()) ? want_rfm[i] : -1,
                     (i < want_rfm.size()) ? want_rfm[i] - origin : -1,
                     (i < seen_rfm.size()) ? seen_rfm[i] : -1
                     ));
          break;
        end
        checked++;
      end
      if (!with_ref) continue;
      for (int i = 0; i < want_ref.size() || i < seen_ref.size(); i++) begin
        if (i >= want_ref.size() || i >= seen_ref.size() || want_ref[i] != seen_ref[i]) begin
          test_error($sformatf(
                     "%s: rank %0d REFab %0d after cycle %0d: expected cycle %0d (origin + %0d), seen %0d",
                     what,
                     r,
                     i,
                     from,
                     (i < want_ref.size()) ? want_ref[i] : -1,
                     (i < want_ref.size()) ? want_ref[i] - origin : -1,
                     (i < seen_ref.size()) ? seen_ref[i] : -1
                     ));
          break;
        end
        checked++;
      end
    end
    return checked;
  endfunction

  // ---------------------------------------------------------------------------
  // Refresh on the periodic grid
  // ---------------------------------------------------------------------------
  // Least RFM period and tREFI of the periodic grid (section 6.1)
  function int maint_least_period();
    return maint_rfms * maint_t_rfm() + 2 * maint_t_rfc() + maint_prd_quiet;
  endfunction

  // Slot cycles of one rank on the REFab or RFMab grid of origin
  function void maint_slots(bit is_ref, int rank, longint signed origin, longint signed last_cycle,
                            output longint q[$]);
    longint signed step;
    longint signed slot;
    step = is_ref ? longint'(cfg_timing.t_refi) : longint'(maint_prd_period);
    if (is_ref) slot = origin + step / 8 + ((rank == 0) ? 0 : step / 2) + 4;
    else slot = origin + ((rank == 0) ? step : step / 2) + 3;
    q.delete();
    while (slot <= last_cycle) begin
      q.push_back(slot);
      slot += step;
    end
  endfunction

  // Every slot of the grid is served and no command comes before its slot. A
  // slot within P + tREFI of last_cycle may still be owed.
  function void maint_check_slots(longint signed origin, longint signed last_cycle, string what);
    longint signed owed_from;
    owed_from = last_cycle - longint'(maint_prd_period) - longint'(cfg_timing.t_refi);
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int kind = 0; kind < 2; kind++) begin
        longint slots[$];
        longint seen [$];
        int     per_slot;
        int     due;
        string  name;
        per_slot = (kind == 1) ? 1 : maint_rfms;
        name     = (kind == 1) ? "REFab" : "RFMab";
        maint_slots(kind == 1, r, origin, last_cycle, slots);
        due = 0;
        foreach (slots[i]) if (slots[i] <= owed_from) due++;
        foreach (maint_cmds[i]) begin
          maint_cmd_t c;
          c = maint_cmds[i];
          if (c.cycle < origin || c.cycle > last_cycle || c.rank != r) continue;
          if ((kind == 1) ? maint_is_ref(c.cmd) : (c.cmd == CMD_RFMAB)) seen.push_back(c.cycle);
        end
        check(seen.size() >= due * per_slot && seen.size() <= slots.size() * per_slot, $sformatf(
              "%s: rank %0d: expected %0d to %0d %s commands for %0d slots by cycle %0d, seen %0d",
              what, r, due * per_slot, slots.size() * per_slot, name, slots.size(), last_cycle,
              seen.size()));
        foreach (seen[i]) begin
          if (i / per_slot >= slots.size()) break;
          if (seen[i] < slots[i/per_slot]) begin
            test_error($sformatf(
                       "%s: rank %0d %s %0d in cycle %0d (origin + %0d), before its slot origin + %0d",
                       what, r, name, i, seen[i], seen[i] - origin, slots[i/per_slot] - origin));
            break;
          end
        end
      end
    end
  endfunction

  // Closest pair of refreshes of different ranks, the later one first in
  // its window
  function void maint_closest_refs(longint signed from, longint signed last_cycle,
                                   output longint signed earlier, output longint signed later);
    longint signed previous[NUM_RANKS];
    earlier = -1;
    later   = -1;
    for (int r = 0; r < NUM_RANKS; r++) previous[r] = -1;
    foreach (maint_cmds[i]) begin
      maint_cmd_t c;
      c = maint_cmds[i];
      if (c.cycle < from || c.cycle > last_cycle || !maint_is_ref(c.cmd)) continue;
      if (previous[1-c.rank] >= 0 &&
          (later < 0 || c.cycle - previous[1-c.rank] < later - earlier)) begin
        earlier = previous[1-c.rank];
        later   = c.cycle;
      end
      previous[c.rank] = c.cycle;
    end
  endfunction

  // Refresh windows of the two ranks on the bus from cycle from, the slots of
  // the grid of origin, and the closest pair of refreshes for the log
  function void maint_prd_ref_checks(string name, longint signed origin, longint signed from,
                                     longint signed last_cycle);
    longint signed earlier;
    longint signed later;
    maint_check_refresh(from, last_cycle, 0);
    maint_check_slots(origin, last_cycle, name);
    maint_closest_refs(from, last_cycle, earlier, later);
    $display(
        "%s: P %0d, tREFI %0d, %0d RFMs, quiet %0d, least period %0d, REFab r0 %0d r1 %0d, RFMab r0 %0d r1 %0d to origin + %0d",
        name, maint_prd_period, cfg_timing.t_refi, maint_rfms, maint_prd_quiet,
        maint_least_period(), mon.ref_count[0], mon.ref_count[1], mon.rfm_count[0],
        mon.rfm_count[1], last_cycle - origin);
    if (later >= 0) begin
      $display(
          "%s: closest refreshes of the two ranks in cycles %0d and %0d (origin %0d), %0d cycles apart, tRFC1 window %0d cycles",
          name, earlier, later, origin, later - earlier, maint_t_rfc());
    end
  endfunction

  // Periodic grid of the knobs with every other register at reset but
  // PRD_ROT 1. ENABLE follows the post-reset PREA of both ranks, so that no
  // slot falls in the post-reset quiet time (section 5).
  task maint_prd_ref_start(string name, output longint signed origin);
    // The grids of the fixed cases may be shorter than the least period, which
    // bounds the wait of every command but is not needed for exclusivity
    if (maint_prd_period < maint_least_period() || int'(cfg_timing.t_refi) < maint_least_period())
      $display("%s: P %0d and tREFI %0d, least period %0d", name, maint_prd_period,
               cfg_timing.t_refi, maint_least_period());
    power_on();
    test_phase = "post-reset PREA";
    while ((maint_first(CMD_PREA, 0, 0) < 0 || maint_first(CMD_PREA, 1, 0) < 0) &&
           cycle < 2 * MAINT_QUIET)
      @(posedge clk);
    maint_write(REG_PRD_ROT, 32'd1);
    maint_setup();
    origin = maint_origin();
  endtask

  // The grid run with no traffic for length cycles from its origin
  task maint_prd_ref_run(string name, longint signed length);
    longint signed origin;
    watchdog_limit = length + 20000;
    maint_prd_ref_start(name, origin);
    test_phase = "periodic grid";
    maint_wait_until(origin + length);
    maint_prd_ref_checks(name, origin, origin, origin + length);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  task maint_traffic(int first, int count, int unsigned bursts, int write_pct, int max_gap,
                     int row_base = 0);
    for (int d = first; d < first + count; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.base = make_addr(0, 0, 0, row_base + 64 * d, 0);
      t.write_pct = write_pct;
      t.max_gap = max_gap;
      t.long_pct = 2;
      fabric.master[d].gen_random(bursts, t);
    end
  endtask

  function bit maint_traffic_left();
    return !fabric.idle();
  endfunction

  // Reads and writes both still queued in the masters of domains first to
  // first + count - 1
  function bit maint_both_queued(int first, int count);
    bit reads;
    bit writes;
    reads  = 0;
    writes = 0;
    for (int d = first; d < first + count; d++) begin
      if (fabric.master[d].rd_q.size() != 0) reads = 1;
      if (fabric.master[d].wr_q.size() != 0) writes = 1;
    end
    return reads && writes;
  endfunction

  // ---------------------------------------------------------------------------
  // maint_alert_ref: ALERT during and right after a refresh
  // ---------------------------------------------------------------------------
  task t_maint_alert_ref();
    int offsets[$];
    int done;

    offsets = '{0, 1, 0, 2, 3, 5, 10, 30, 44, 60, 90, 102, 0, 4};
    maint_knobs();
    power_on();
    maint_setup();
    fabric.set_backpressure(10, 90);
    maint_traffic(0, 4, 500, 40, 6);

    done = 0;
    foreach (offsets[i]) begin
      bit found;
      int rank;
      test_phase = $sformatf("ALERT %0d cycles after a refresh", offsets[i] + 1);
      maint_wait_bus(maint_same_bank ? CMD_REFSB : CMD_REFAB, -1, -1, 6000, found, rank);
      if (!found) begin
        test_error($sformatf(
                   "no refresh on the bus for the ALERT %0d cycles after it", offsets[i] + 1));
        break;
      end
      repeat (offsets[i]) @(negedge clk);
      maint_raise_at_negedge((i % 3 == 2) ? 1 - rank : rank, 0);
      maint_wait_calm(maint_t_rfm() * maint_rfms + 150);
      done++;
    end
    maint_quiet();
    maint_check_alerts(0, cycle);
    maint_check_refresh(0, cycle, 0);
    maint_alert_summary("maint_alert_ref");
    check(maint_fresh >= done, $sformatf("expected %0d episodes, seen %0d", done, maint_fresh));
  endtask

  // ---------------------------------------------------------------------------
  // maint_sb_bound: same-bank mode, ALERT when the next REFsb of a unit is due
  // ---------------------------------------------------------------------------
  task t_maint_sb_bound();
    int offsets[$];
    int done;

    offsets = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 0, 1, 2};
    maint_knobs();
    maint_same_bank = 1;
    power_on();
    maint_setup();
    fabric.set_backpressure(5, 95);
    maint_traffic(0, 4, 600, 50, 2);

    done = 0;
    foreach (offsets[i]) begin
      bit found;
      int rank;
      test_phase = $sformatf("ALERT %0d cycles after REFsb of set 0", offsets[i] + 1);
      maint_wait_bus(CMD_REFSB, -1, 0, 8000, found, rank);
      if (!found) begin
        test_error("no REFsb of bank set 0 on the bus");
        break;
      end
      repeat (offsets[i]) @(negedge clk);
      maint_raise_at_negedge(rank, 0);
      maint_wait_calm(maint_t_rfm() * maint_rfms + 150);
      done++;
    end
    maint_quiet();
    maint_check_alerts(0, cycle);
    maint_check_refresh(0, cycle, 0);
    maint_alert_summary("maint_sb_bound");
    check(maint_fresh >= done, $sformatf("expected %0d episodes, seen %0d", done, maint_fresh));
  endtask

  // ---------------------------------------------------------------------------
  // maint_alert_burst: a second ALERT before the first RFM burst ends
  // ---------------------------------------------------------------------------
  // Each case raises ALERT on one rank, then raises it again on a rank a given
  // number of cycles after the n-th RFMab of the burst (n < 0 counts from the
  // last one).
  task t_maint_alert_burst();
    int              after_rfm[$];
    int              delay    [$];
    longint unsigned episodes;
    int              raised;

    after_rfm = '{0, 1, 0, -1, -1, -1, -1, 1, 2};
    delay     = '{0, 0, 50, 0, 60, 120, 128, 5, 3};
    maint_knobs();
    if (maint_rfms < 2) maint_rfms = 2;
    power_on();
    maint_setup();
    fabric.set_backpressure(10, 90);
    maint_traffic(0, 4, 500, 40, 5);

    raised = 0;
    foreach (after_rfm[i]) begin
      int index;
      bit found;
      int rank;

      test_phase = $sformatf("second ALERT %0d cycles after RFMab %0d", delay[i], after_rfm[i]);
      maint_clocks(200 + 37 * i);
      @(negedge clk);
      maint_raise_at_negedge(i % 2, 0);
      raised++;

      // Follow the burst on the bus, then raise the second ALERT
      index = (after_rfm[i] < 0) ? 2 * maint_rfms + after_rfm[i] : after_rfm[i];
      found = 1;
      for (int n = 0; n <= index && found; n++) begin
        maint_wait_bus(CMD_RFMAB, -1, -1, 400, found, rank);
      end
      if (!found) begin
        test_error($sformatf(
                   "episode %0d: expected %0d RFMab in its burst, seen fewer", i, index + 1));
        maint_wait_calm(600);
        continue;
      end
      repeat (delay[i]) @(negedge clk);
      maint_raise_at_negedge((i + 1) % 2, 1);
      raised++;
      maint_wait_calm(maint_t_rfm() * maint_rfms + 200);
    end
    maint_quiet();
    maint_check_alerts(0, cycle);
    maint_alert_summary("maint_alert_burst");
    maint_read64(MAINT_CNT_EPISODE, episodes);
    $display("maint_alert_burst: EPISODE counter %0d, %0d new episodes, %0d falls inside one",
             episodes, maint_fresh, maint_follow);
    check(episodes >= maint_fresh && episodes <= maint_fresh + maint_follow, $sformatf(
          "EPISODE counter: expected %0d to %0d, seen %0d",
          maint_fresh,
          maint_fresh + maint_follow,
          episodes
          ));
  endtask

  // ---------------------------------------------------------------------------
  // maint_alert_turnaround: ALERT at a read-to-write turnaround
  // ---------------------------------------------------------------------------
  task t_maint_alert_turnaround();
    int offsets[$];
    int done;

    offsets = '{0, 1, 2, 3, 4, 6, 0, 1, 2, 3, 5, 8};
    maint_knobs();
    maint_refresh = 0;
    if ($test$plusargs("MAINT_REFRESH")) maint_refresh = 1;
    for (int d = 0; d < 4; d++) cfg_wr_cap[d] = 6'd12;
    power_on();
    maint_setup();
    fabric.set_backpressure(0, 100);
    maint_traffic(0, 4, 700, 55, 1);

    done = 0;
    foreach (offsets[i]) begin
      bit found;
      longint signed start;
      test_phase = $sformatf("ALERT %0d cycles after a turnaround", offsets[i] + 1);
      found = 0;
      start = cycle;
      while (!found && cycle - start < 8000) begin
        @(negedge clk);
        // Writes drain far slower than reads, so on some seeds the reads run
        // out before the last turnaround. A further batch keeps both coming.
        if (!maint_both_queued(0, 4)) maint_traffic(0, 4, 100, 55, 1);
        found = rst_n && cmd0_valid === 1'b1 && is_write_cmd(cmd_e'(cmd0_type)) &&
            is_read_cmd(maint_last_col);
      end
      if (!found) begin
        test_error("no read-to-write turnaround on the bus");
        break;
      end
      repeat (offsets[i]) @(negedge clk);
      maint_raise_at_negedge(i % 2, 0);
      maint_wait_calm(maint_t_rfm() * maint_rfms + 120);
      done++;
    end
    maint_quiet();
    maint_check_alerts(0, cycle);
    maint_alert_summary("maint_alert_turnaround");
    check(maint_fresh >= done, $sformatf("expected %0d episodes, seen %0d", done, maint_fresh));
  endtask

  // ---------------------------------------------------------------------------
  // maint_reset_alert: reset with banks open and ALERT_n low
  // ---------------------------------------------------------------------------
  task t_maint_reset_alert();
    maint_knobs();
    power_on();
    maint_setup();

    for (int round = 0; round < 3; round++) begin
      longint signed release_cycle;
      bit            low_at_release;
      longint signed rise;
      longint signed start;
      bit            found;
      int            rank;

      test_phase = $sformatf("reset round %0d", round);
      for (int d = 0; d < 4; d++) begin
        fabric.master[d].gen_sequential(make_addr(d % 2, d, d, 300 + 8 * round + d, 0), 512, 8,
                                        d % 2, d * 4);
      end
      maint_traffic(4, 2, 200, 50, 2);
      start = cycle;
      while (mon.open_count < 6 && cycle - start < 20000) @(posedge clk);
      check(mon.open_count >= 6, "fewer than 6 banks open before the reset");

      // Round 0: reset in the stop bound. Round 1: reset between the two
      // ranks' RFMs. Round 2: reset in the cycle after an RFMab, ALERT low.
      @(negedge clk);
      if (round == 1) begin
        maint_raise(0);
        maint_raise(1);
      end else begin
        maint_raise(round % 2);
      end
      if (round == 0) begin
        repeat (8) @(negedge clk);
      end else begin
        maint_wait_bus(CMD_RFMAB, -1, -1, 200, found, rank);
        check(found, "no RFMab before the reset");
        if (round == 2) maint_raise(1 - rank);
        @(negedge clk);
      end
      $display("maint_reset_alert: round %0d reset in cycle %0d with %0d banks open, ALERT_n %0d",
               round, cycle, mon.open_count, alert_n);
      controller_reset(5);
      rst_n <= 1'b1;
      maint_clocks(2);
      release_cycle  = maint_releases[$];
      low_at_release = (alert_n === 1'b0);
      check(low_at_release, "ALERT_n high at the end of the reset");
      maint_setup();
      maint_wait_calm(300, 3000);

      // Quiet time, PREA first, then the RFMs of the episode held across reset
      foreach (maint_cmds[i]) begin
        if (maint_cmds[i].cycle >= release_cycle) begin
          check(maint_cmds[i].cycle >= release_cycle + MAINT_QUIET, $sformatf(
                "after the reset of cycle %0d: expected no command for %0d cycles, seen %s in %0d",
                release_cycle,
                MAINT_QUIET,
                maint_cmds[i].cmd.name(),
                maint_cmds[i].cycle
                ));
          break;
        end
      end
      rise = maint_next_rise(release_cycle);
      for (int r = 0; r < NUM_RANKS; r++) begin
        longint signed rfm;
        rfm = maint_first(CMD_RFMAB, r, release_cycle);
        $display("maint_reset_alert: rank %0d PREA in +%0d, RFMab in +%0d, ALERT_n high in +%0d",
                 r, maint_first(CMD_PREA, r, release_cycle) - release_cycle, rfm - release_cycle,
                 rise - release_cycle);
        if (low_at_release) begin
          check(rfm >= 0 && rfm <= release_cycle + MAINT_QUIET + 16, $sformatf(
                "ALERT_n low at the end of the reset of cycle %0d: expected rank %0d RFMab by +%0d, seen +%0d",
                release_cycle,
                r,
                MAINT_QUIET + 16,
                rfm - release_cycle
                ));
        end
      end
      if (rise > 0) begin
        longint signed act;
        act = maint_first(CMD_ACT, -1, release_cycle, rise);
        check(act < 0, $sformatf(
              "ALERT_n low at the end of the reset of cycle %0d: expected no ACT until it rises in %0d, seen ACT in %0d",
              release_cycle,
              rise,
              act
              ));
      end

      for (int d = 0; d < 4; d++) fabric.master[d].gen_random(100, domain_traffic(d));
      maint_quiet();
    end
    maint_check_alerts(0, cycle);
    maint_alert_summary("maint_reset_alert");
  endtask

  // ---------------------------------------------------------------------------
  // maint_hammer_release: ALERTs from the DRAM model's row counters
  // ---------------------------------------------------------------------------
  task t_maint_hammer_release();
    addr_t           row_a    [$];
    addr_t           row_b    [$];
    longint unsigned episodes;

    watchdog_limit = 200000;
    maint_knobs();
    power_on();
    maint_setup();
    row_a.push_back(make_addr(0, 0, 0, 777, 0));
    row_a.push_back(make_addr(0, 4, 2, 1777, 0));
    row_b.push_back(make_addr(1, 3, 1, 4321, 5));
    fabric.master[0].rd_limit = 1;
    fabric.master[1].rd_limit = 1;
    fabric.master[0].gen_hammer(row_a, 900, 0);
    fabric.master[1].gen_hammer(row_b, 700, 4);
    maint_traffic(2, 2, 250, 50, 10);
    maint_quiet();
    maint_clocks(400);

    maint_check_alerts(0, cycle);
    maint_check_refresh(0, cycle, 0);
    maint_alert_summary("maint_hammer_release");
    maint_read64(MAINT_CNT_EPISODE, episodes);
    $display("maint_hammer_release: %0d falls of ALERT_n, EPISODE counter %0d, peak row count %0d",
             u_dram.alert_count(), episodes, u_dram.max_row_count());
    check(u_dram.alert_count() >= 4, $sformatf(
          "expected at least 4 ALERTs, seen %0d", u_dram.alert_count()));
    check(episodes == longint'(maint_fresh + maint_follow), $sformatf(
          "EPISODE counter: expected one per fall of ALERT_n (%0d), seen %0d",
          maint_fresh + maint_follow,
          episodes
          ));
  endtask

  // ---------------------------------------------------------------------------
  // maint_apply_hammer: budget and mode changes during a hammer
  // ---------------------------------------------------------------------------
  task t_maint_apply_hammer();
    localparam int BUDGET = 6;
    addr_t                  rows         [$];
    int                     bank;
    longint signed          state_before;
    longint signed          state_after;
    longint signed          b;
    logic            [31:0] data;
    int unsigned            count;
    longint unsigned        prd;

    watchdog_limit = 200000;
    maint_knobs();
    // The attacker and three victims after the switch, 5 ACTs per bank in all
    maint_use_quota(0, 2);
    for (int d = 1; d < 4; d++) maint_use_quota(d, 1);
    power_on();
    maint_setup();
    rows.push_back(make_addr(0, 2, 1, 4242, 0));
    bank = (0 << 5) | (2 << 2) | 1;
    fabric.master[0].rd_limit = 1;
    fabric.master[0].gen_hammer(rows, 2500, 0);
    maint_traffic(1, 3, 900, 40, 8);

    // Budget change, applied with an episode across boundary 2
    test_phase = "budget apply";
    maint_wait_until(maint_boundary(1) + 300);
    b = maint_boundary(2);
    maint_write(dom_reg(0, 'h8), 32'(BUDGET));
    maint_write(REG_APPLY, 32'd1);
    cfg_budget[0] = 8'(BUDGET);
    model.set_budget(0, BUDGET, b);
    maint_expect(REG_STATUS, 32'(1) << STATUS_APPLY_PENDING, 32'(1) << STATUS_APPLY_PENDING);
    maint_wait_until(b - 40);
    @(negedge clk);
    maint_raise_at_negedge(1, 0);
    maint_poll_status(STATUS_APPLY_PENDING, 1'b0, 3000, state_before, state_after);
    $display("maint_apply_hammer: budget apply seen between %0d and %0d, boundary %0d",
             state_before, state_after, b);
    check(state_before >= 0 && state_after >= b && state_before <= b + 1 && state_after <= b + 5,
          $sformatf(
          "budget APPLY: expected the copy at boundary %0d, seen between state cycles %0d and %0d",
          b,
          state_before,
          state_after
          ));
    maint_expect(REG_APPLY, 32'd0, 32'd1);

    // Mode change, applied with an episode across boundary 4
    test_phase = "mode apply";
    maint_wait_until(maint_boundary(3) + 200);
    maint_write(REG_MODE, 32'd1);
    maint_write(REG_APPLY, 32'd1);
    cfg_periodic = 1'b1;
    model.rfm_class_unsure = 1'b1;
    b = maint_boundary(4);
    maint_wait_until(b - 12);
    @(negedge clk);
    maint_raise_at_negedge(0, 0);
    maint_poll_status(STATUS_PERIODIC_LIVE, 1'b1, 3000, state_before, state_after);
    model.periodic = 1'b1;
    $display("maint_apply_hammer: mode apply seen between %0d and %0d, boundary %0d", state_before,
             state_after, b);
    check(state_before >= 0 && state_after >= b && state_before <= b + 1 && state_after <= b + 5,
          $sformatf(
          "MODE APPLY: expected the copy at boundary %0d, seen between state cycles %0d and %0d",
          b,
          state_before,
          state_after
          ));

    maint_wait_until(maint_boundary(7));
    fabric.master[0].flush();
    maint_quiet();
    maint_clocks(200);

    // Attacker activations per interval in its bank
    count = maint_count_acts(0, bank, maint_boundary(1), maint_boundary(2) - 3);
    $display("maint_apply_hammer: attacker ACTs in its bank, interval 1 %0d", count);
    check(count > BUDGET, $sformatf(
          "interval before the budget apply: expected more than %0d attacker ACTs, seen %0d",
          BUDGET,
          count
          ));
    for (int k = 2; k < 6; k++) begin
      count = maint_count_acts(0, bank, maint_boundary(k), maint_boundary(k + 1) - 3);
      $display("maint_apply_hammer: attacker ACTs in its bank, interval %0d %0d", k, count);
      check(count <= BUDGET, $sformatf(
            "interval %0d after the budget apply: expected at most %0d attacker ACTs, seen %0d",
            k,
            BUDGET,
            count
            ));
    end

    // Demand rules until boundary 4 (the episode across it included), then the grid
    maint_check_alerts(0, maint_boundary(4));
    maint_alert_summary("maint_apply_hammer");
    count = maint_check_grid(
        maint_origin(),
        maint_boundary(
            4
        ) + 200,
        maint_boundary(
            7
        ),
        maint_refresh,
        "periodic grid after the mode apply"
    );
    $display("maint_apply_hammer: %0d scheduled commands checked against the grid", count);
    check(count >= 6, $sformatf("expected at least 6 grid RFMs after the apply, seen %0d", count));
    begin
      longint q    [$];
      int     ranks[$];
      maint_rfm_list(maint_boundary(4) + 200, cycle, q, ranks);
      maint_read64(MAINT_CNT_PRD_RFM, prd);
      check(prd == longint'(q.size()), $sformatf(
            "PRD_RFM counter: expected %0d, seen %0d", q.size(), prd));
    end
    maint_expect(REG_STATUS, 32'(1) << STATUS_PERIODIC_LIVE, 32'h0000_0C0B);
  endtask

  // ---------------------------------------------------------------------------
  // maint_determinism: periodic RFM cycles independent of traffic
  // ---------------------------------------------------------------------------
  // One schedule run twice in one simulation with a controller reset between.
  // The runs differ only in traffic; each list is taken relative to its own
  // grid origin.
  task maint_periodic_run(int variant, longint signed length, output longint rfm_q[$],
                          output longint ref_q[$], output longint signed origin);
    int unsigned alerts;
    addr_t       rows   [$];

    // The five domains of the run share the cap of 5 with a quota of 1 each
    for (int d = 0; d < NUM_DOMAINS; d++) maint_prd_quota[d] = 0;
    for (int d = 0; d < 5; d++) maint_use_quota((variant == 0) ? d : d + 5, 1);
    maint_setup();
    origin = maint_origin();
    alerts = u_dram.alert_count();
    fork
      begin
        longint signed first;
        first = -1;
        while (first < 0 && cycle < origin + 2 * maint_prd_period) begin
          @(posedge clk);
          first = maint_first(CMD_RFMAB, 1, origin);
        end
        $display(
            "maint_determinism: ENABLE access phase in %0d, first rank 1 RFMab in %0d (origin + %0d)",
            maint_enables[$], first, first - origin);
      end
    join_none
    if (variant == 0) begin
      rows.push_back(make_addr(0, 1, 1, 901, 0));
      fabric.master[4].rd_limit = 1;
      fabric.master[4].gen_hammer(rows, 700, 16);
      maint_traffic(0, 4, 150, 40, 60);
    end else begin
      rows.push_back(make_addr(1, 6, 2, 333, 0));
      rows.push_back(make_addr(1, 6, 2, 334, 0));
      rows.push_back(make_addr(0, 5, 3, 2000, 0));
      rows.push_back(make_addr(1, 6, 2, 335, 0));
      fabric.master[9].rd_limit = 2;
      fabric.master[9].gen_hammer(rows, 900, 36);
      maint_traffic(5, 3, 160, 80, 50, 3000);
      fabric.master[8].gen_sequential(make_addr(1, 0, 0, 5000, 0), 600, 16, 0, 32);
    end
    while (cycle < origin + length && maint_traffic_left()) @(posedge clk);
    check(maint_traffic_left(), $sformatf(
          "run %0d: traffic ended before the compared window of %0d cycles", variant, length));
    maint_wait_until(origin + length);
    fabric.master[4].flush();
    fabric.master[9].flush();
    maint_quiet();

    rfm_q.delete();
    ref_q.delete();
    foreach (maint_cmds[i]) begin
      if (maint_cmds[i].cycle < origin || maint_cmds[i].cycle >= origin + length) continue;
      if (maint_cmds[i].cmd == CMD_RFMAB) rfm_q.push_back(maint_cmds[i].cycle - origin);
      if (maint_is_ref(maint_cmds[i].cmd)) ref_q.push_back(maint_cmds[i].cycle - origin);
    end
    check(u_dram.alert_count() == alerts, $sformatf(
          "run %0d: expected no ALERT, seen %0d", variant, u_dram.alert_count() - alerts));
    maint_expect(REG_STATUS, 32'(1) << STATUS_PERIODIC_LIVE, 32'h0000_040B);
    void'(maint_check_grid(
        origin, origin, origin + length, maint_refresh, $sformatf("run %0d grid", variant)
    ));
  endtask

  task t_maint_determinism();
    longint        rfm_a        [$];
    longint        rfm_b        [$];
    longint        ref_a        [$];
    longint        ref_b        [$];
    longint        model_q      [$];
    longint signed origin_a;
    longint signed origin_b;
    longint signed length;
    int unsigned   model_before;

    watchdog_limit = 200000;
    maint_knobs();
    maint_periodic = 1;
    length = 8 * longint'(cfg_timing.t_refi);
    power_on();
    test_phase = "periodic run 0";
    maint_periodic_run(0, length, rfm_a, ref_a, origin_a);
    u_dram.get_rfm_cycles(model_q);
    model_before = model_q.size();

    test_phase   = "periodic run 1";
    controller_reset(6);
    rst_n <= 1'b1;
    maint_clocks(2);
    maint_periodic_run(1, length, rfm_b, ref_b, origin_b);

    // The DRAM model's own list for run 1
    u_dram.get_rfm_cycles(model_q);
    begin
      int n;
      n = 0;
      for (int i = model_before; i < model_q.size(); i++) begin
        if (model_q[i] >= origin_b && model_q[i] < origin_b + length) begin
          check(n < rfm_b.size() && model_q[i] - origin_b == rfm_b[n], $sformatf(
                "run 1: DRAM model RFMab %0d in cycle %0d does not match the bus record",
                n,
                model_q[i]
                ));
          n++;
        end
      end
    end

    $display(
        "maint_determinism: run 0 origin %0d, %0d RFMab, %0d REF; run 1 origin %0d, %0d RFMab, %0d REF",
        origin_a, rfm_a.size(), ref_a.size(), origin_b, rfm_b.size(), ref_b.size());
    check(rfm_a.size() != 0, "no periodic RFMab in run 0");
    for (int i = 0; i < rfm_a.size() || i < rfm_b.size(); i++) begin
      if (i >= rfm_a.size() || i >= rfm_b.size() || rfm_a[i] != rfm_b[i]) begin
        test_error($sformatf(
                   "RFMab %0d: expected origin + %0d as in run 0, seen origin + %0d",
                   i,
                   (i < rfm_a.size()) ? rfm_a[i] : -1,
                   (i < rfm_b.size()) ? rfm_b[i] : -1
                   ));
        break;
      end
    end
    for (int i = 0; i < ref_a.size() || i < ref_b.size(); i++) begin
      if (i >= ref_a.size() || i >= ref_b.size() || ref_a[i] != ref_b[i]) begin
        test_error($sformatf(
                   "REF %0d: expected origin + %0d as in run 0, seen origin + %0d",
                   i,
                   (i < ref_a.size()) ? ref_a[i] : -1,
                   (i < ref_b.size()) ? ref_b[i] : -1
                   ));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // maint_periodic_alert: rows near threshold, then an ALERT in periodic mode
  // ---------------------------------------------------------------------------
  task t_maint_periodic_alert();
    localparam int TARGET = 63;
    int                   rank         [5];
    int                   bg           [5];
    int                   ba           [5];
    int                   row          [5];
    addr_t                rows         [$];
    longint signed        state_before;
    longint signed        state_after;
    longint signed        live;
    longint signed        f;
    longint signed        rise;
    logic          [31:0] data;
    int unsigned          falls;
    int                   checked;

    watchdog_limit = 250000;
    maint_knobs();
    rank = '{0, 0, 0, 1, 1};
    bg = '{2, 2, 2, 5, 5};
    ba = '{1, 1, 1, 3, 3};
    row = '{100, 101, 102, 200, 201};
    // The hammer and three random domains, 5 ACTs per bank in all
    maint_use_quota(0, 2);
    for (int d = 1; d < 4; d++) maint_use_quota(d, 1);
    power_on();
    maint_setup();

    // Demand mode: every row to one below the threshold. The random domains
    // start only with the periodic hammer. Their ACTs to the hammered rows,
    // and their write misses that close a hammered row before its read's
    // column in write mode, would take a row past its target. Their backlog
    // would also delay the hammer's first ACTs in periodic mode until the
    // scheduled RFMs had cleared every hammered row.
    test_phase = "rows to the threshold";
    fabric.master[0].rd_limit = 1;
    for (int i = 0; i < 5; i++) begin
      addr_t a;
      a = make_addr(rank[i], bg[i], ba[i], row[i], 0);
      rows.push_back(a);
      while (u_dram.row_count(
          rank[i], bg[i], ba[i], row[i]
      ) < TARGET) begin
        fabric.master[0].add(0, a, 1, 6, BURST_INCR, 0);
        while (!fabric.master[0].idle() || fabric.master[0].rd_outstanding != 0) @(posedge clk);
      end
    end
    for (int i = 0; i < 5; i++) begin
      check(u_dram.row_count(rank[i], bg[i], ba[i], row[i]) == TARGET, $sformatf(
            "row %0d before the switch: expected count %0d, seen %0d",
            i,
            TARGET,
            u_dram.row_count(
                rank[i], bg[i], ba[i], row[i]
            )
            ));
    end
    check(u_dram.alert_count() == 0, "ALERT in demand mode below the threshold");

    // Switch at the next boundary
    test_phase = "mode apply";
    // Falls in periodic mode have no ALERT-to-RFM bound
    maint_waive_all = 1'b1;
    fork
      forever begin
        @(negedge clk);
        if (mon.alert_wait) mon.alert_wait = 1'b0;
      end
    join_none
    maint_write(REG_MODE, 32'd1);
    maint_write(REG_APPLY, 32'd1);
    cfg_periodic = 1'b1;
    model.rfm_class_unsure = 1'b1;
    maint_poll_status(STATUS_PERIODIC_LIVE, 1'b1, 3000, state_before, state_after);
    live = -1;
    for (int k = 1; k < 100; k++) begin
      // Copied at the end of the boundary cycle, read as live from the next one
      if (maint_boundary(k) >= state_before && maint_boundary(k) < state_after)
        live = maint_boundary(k);
    end
    model.periodic = 1'b1;
    check(live >= 0, $sformatf(
          "MODE APPLY: expected the copy at a boundary, seen between %0d and %0d",
          state_before,
          state_after
          ));

    // Hammer on in periodic mode
    test_phase = "periodic hammer";
    falls = maint_falls.size();
    fabric.master[0].gen_hammer(rows, 120, 0);
    for (int d = 1; d < 4; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.rows = 64;
      t.max_gap = 10;
      t.long_pct = 2;
      fabric.master[d].gen_random(600, t);
    end
    while (!fabric.master[0].idle() || fabric.master[0].rd_outstanding != 0) @(posedge clk);
    maint_wait_calm(400, 6000);
    maint_quiet();
    maint_clocks(300);

    check(maint_falls.size() > falls, "no ALERT in periodic mode");
    for (int i = falls; i < maint_falls.size(); i++) begin
      longint signed act;
      longint signed resume;
      f    = maint_falls[i];
      rise = maint_next_rise(f);
      act  = maint_first(CMD_ACT, -1, f + MAINT_DETECT + maint_stop_bound + 3, rise - 1);
      check(rise > 0, $sformatf("ALERT_n of cycle %0d never release", f));
      check(act < 0, $sformatf(
            "periodic ALERT of cycle %0d: expected no ACT from cycle %0d until ALERT_n rises in %0d, seen ACT in %0d",
            f,
            f + MAINT_DETECT + maint_stop_bound + 3,
            rise,
            act
            ));
      resume = maint_first(CMD_ACT, -1, rise);
      $display(
          "maint_periodic_alert: ALERT_n low %0d to %0d, RFMab before the rise in %0d, next ACT in %0d",
          f, rise, maint_last(CMD_RFMAB, -1, f, rise), resume);
      check(maint_last(CMD_RFMAB, -1, f, rise) >= 0, $sformatf(
            "periodic ALERT of cycle %0d release with no RFMab", f));
    end

    // REFab slots of the grid can delay an RFMab of their rank, so they are
    // part of the expected list whenever refresh is on
    checked = maint_check_grid(maint_origin(), live, cycle, maint_refresh,
                               "periodic grid with an ALERT");
    $display("maint_periodic_alert: %0d scheduled commands checked from boundary %0d", checked,
             live);
    maint_expect(REG_STATUS, (32'(1) << STATUS_PERIODIC_LIVE) | (32'(1) << STATUS_ALERT_PERIODIC),
                 32'h0000_040B);
    maint_write(REG_STATUS, 32'(1) << STATUS_ALERT_PERIODIC);
    maint_expect(REG_STATUS, 32'(1) << STATUS_PERIODIC_LIVE, 32'h0000_040B);
  endtask

  // ---------------------------------------------------------------------------
  // maint_refresh_policy: postponement and pull-in over many intervals
  // ---------------------------------------------------------------------------
  task t_maint_refresh_policy();
    longint signed end_busy;
    maint_knobs();
    watchdog_limit = 200000;
    power_on();
    maint_setup();

    // Busy on both ranks, idle, busy on rank 1 only, idle
    test_phase = "busy";
    fabric.set_backpressure(0, 100);
    for (int d = 0; d < 4; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.rows = 32;
      t.write_pct = 45;
      t.max_gap = 0;
      t.long_pct = 2;
      fabric.master[d].gen_random(900, t);
    end
    end_busy = enable_cycle + 7 * longint'(cfg_timing.t_refi);
    while (cycle < end_busy && maint_traffic_left()) @(posedge clk);
    check(cycle >= end_busy, "busy phase traffic ended early");
    for (int d = 0; d < 4; d++) fabric.master[d].flush();
    maint_quiet();

    test_phase = "idle";
    maint_clocks(4 * int'(cfg_timing.t_refi));

    test_phase = "rank 1 busy";
    for (int d = 0; d < 3; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.base = make_addr(1, 0, 0, 600 + 32 * d, 0);
      t.blocks = 2048;
      t.rows = 32;
      t.max_gap = 0;
      t.long_pct = 2;
      fabric.master[d].gen_random(500, t);
    end
    maint_quiet();
    maint_clocks(3 * int'(cfg_timing.t_refi));

    maint_check_refresh(maint_releases[$], cycle, 1);
    $display("maint_refresh_policy: REF rank 0 %0d, rank 1 %0d over %0d intervals",
             mon.ref_count[0], mon.ref_count[1], (cycle - maint_origin()) / cfg_timing.t_refi);
  endtask

  // ---------------------------------------------------------------------------
  // Attribution to a hammering domain
  // ---------------------------------------------------------------------------
  // Victims 1 to 3 read at random over 32 rows each. The queue of each is
  // topped up so that it keeps reading until the attacker is done.
  function tb_traffic maint_victim_traffic(int domain, int max_gap);
    tb_traffic t;
    t = domain_traffic(domain);
    t.rows      = 32;
    t.write_pct = 0;
    t.long_pct  = 0;
    t.max_gap   = max_gap;
    return t;
  endfunction

  task maint_victims_until(longint signed stop, bit attacker_busy, int max_gap);
    while ((stop < 0 || cycle < stop) &&
           (!attacker_busy || !fabric.master[0].idle() || fabric.master[0].rd_outstanding != 0)) begin
      for (int d = 1; d < 4; d++) begin
        if (fabric.master[d].rd_q.size() < 8) begin
          fabric.master[d].gen_random(16, maint_victim_traffic(d, max_gap));
        end
      end
      maint_clocks(64);
    end
  endtask

  // Every episode is charged to the attacker: the heavy-hitter prediction of
  // the model, then the RFM, STALL and ALERT counters, which are exact once
  // the traffic has stopped and the last episode has ended.
  task maint_check_charge(int attacker, string name);
    longint unsigned value;
    longint unsigned episodes;
    int unsigned     predicted;

    test_phase = "attribution";
    predicted = 0;
    foreach (model.episodes[i]) begin
      tb_episode e;
      e = model.episodes[i];
      if (e.follow) continue;
      predicted++;
      check(e.charged == attacker, $sformatf(
            "episode of cycle %0d: expected the heavy-hitter charge on domain %0d, model gives %0d",
            e.start,
            attacker,
            e.charged
            ));
    end
    maint_read64(MAINT_CNT_EPISODE, episodes);
    $display("%s: %0d falls of ALERT_n, EPISODE counter %0d, %0d RFMab, %0d episodes predicted",
             name, u_dram.alert_count(), episodes, u_dram.rfm_count(), predicted);
    check(u_dram.alert_count() >= 2, $sformatf(
          "expected at least 2 ALERTs, seen %0d", u_dram.alert_count()));
    check(episodes == longint'(u_dram.alert_count()), $sformatf(
          "EPISODE counter: expected %0d, seen %0d", u_dram.alert_count(), episodes));
    for (int d = 0; d < 4; d++) begin
      longint unsigned rfm;
      longint unsigned stall;
      longint unsigned alert;
      maint_read64(cnt_reg(d, CNT_RFM), rfm);
      maint_read64(cnt_reg(d, CNT_STALL), stall);
      maint_read64(cnt_reg(d, CNT_ALERT), alert);
      $display("%s: domain %0d ALERT %0d RFM %0d STALL %0d", name, d, alert, rfm, stall);
      if (d == attacker) begin
        check(rfm == longint'(u_dram.rfm_count()), $sformatf(
              "RFM[%0d]: expected every RFMab (%0d), seen %0d", d, u_dram.rfm_count(), rfm));
        check(stall != 0, $sformatf("STALL[%0d]: expected the stall cycles, seen 0", d));
        check(alert == episodes, $sformatf(
              "ALERT[%0d]: expected one per episode (%0d), seen %0d", d, episodes, alert));
      end else begin
        check(rfm == 0, $sformatf("RFM[%0d]: expected 0, seen %0d", d, rfm));
        check(stall == 0, $sformatf("STALL[%0d]: expected 0, seen %0d", d, stall));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // maint_attr_warmup: hammer after 20 intervals of random reads
  // ---------------------------------------------------------------------------
  task t_maint_attr_warmup();
    addr_t         rows[$];
    longint signed hammer_start;

    maint_knobs();
    watchdog_limit = 200000;
    power_on();
    maint_setup();

    test_phase = "warm-up";
    hammer_start = enable_cycle + 20 * longint'(cfg_timing.t_refi);
    maint_victims_until(hammer_start, 0, 4);
    check(u_dram.alert_count() == 0, $sformatf(
          "expected no ALERT in the warm-up, seen %0d", u_dram.alert_count()));
    $display("maint_attr_warmup: %0d ACTs from the victims in the warm-up, peak row count %0d",
             u_dram.act_total(), u_dram.max_row_count());

    test_phase = "hammer";
    rows.push_back(make_addr(0, 2, 1, 900, 0));
    fabric.master[0].rd_limit = 1;
    fabric.master[0].gen_hammer(rows, 400, 0);
    maint_victims_until(-1, 1, 4);
    maint_quiet();
    maint_clocks(400);
    maint_check_alerts(0, cycle);
    maint_check_charge(0, "maint_attr_warmup");
  endtask

  // ---------------------------------------------------------------------------
  // maint_attr_budget: hammer by a domain held to 4 ACTs per bank and interval
  // ---------------------------------------------------------------------------
  task t_maint_attr_budget();
    addr_t rows[$];

    maint_knobs();
    watchdog_limit = 200000;
    cfg_budget[0] = 8'd4;
    power_on();
    maint_setup();

    test_phase = "hammer";
    rows.push_back(make_addr(1, 5, 2, 1234, 0));
    fabric.master[0].rd_limit = 1;
    fabric.master[0].gen_hammer(rows, 136, 0);
    maint_victims_until(-1, 1, 160);
    maint_quiet();
    maint_clocks(400);
    maint_check_alerts(0, cycle);
    maint_check_charge(0, "maint_attr_budget");
  endtask

  // ---------------------------------------------------------------------------
  // maint_sb_rfm4: same-bank refresh with four RFMs per episode
  // ---------------------------------------------------------------------------
  // Repeated hammer episodes over 30 intervals, refresh debt on the grid
  task t_maint_sb_rfm4();
    addr_t         rows[$];
    longint signed stop;

    maint_knobs();
    watchdog_limit = 200000;
    maint_same_bank = 1;
    maint_rfms = 4;
    power_on();
    maint_setup();

    test_phase = "hammer";
    stop = enable_cycle + 30 * longint'(cfg_timing.t_refi);
    rows.push_back(make_addr(0, 1, 3, 2222, 0));
    fabric.master[0].rd_limit = 1;
    fabric.master[0].gen_hammer(rows, 4000, 0);
    maint_victims_until(stop, 0, 4);
    fabric.master[0].flush();
    for (int d = 1; d < 4; d++) fabric.master[d].flush();
    maint_quiet();
    maint_clocks(400);
    maint_check_alerts(0, cycle);
    maint_check_refresh(maint_releases[$], cycle, 1);
    maint_alert_summary("maint_sb_rfm4");
    check(u_dram.alert_count() >= 12, $sformatf(
          "expected at least 12 ALERTs, seen %0d", u_dram.alert_count()));
  endtask

  // ---------------------------------------------------------------------------
  // maint_prd_ref_window: a REFab pushed by its own RFMs into the other rank's
  // tRFC1 window
  // ---------------------------------------------------------------------------
  // By default rank 1's REFab slot of origin + 7932 falls in its RFM slot of
  // origin + 7869 and is owed until origin + 8361, inside the tRFC1 window of
  // rank 0's REFab of origin + 8273.
  function void maint_prd_ref_knobs();
    int value;
    maint_periodic    = 1;
    maint_prd_cap     = 0;
    maint_rfms        = 4;
    maint_prd_period  = 828;
    cfg_timing.t_refi = 16'd682;
    if ($value$plusargs("MAINT_RFMS=%d", value)) maint_rfms = value;
    if ($value$plusargs("MAINT_PRD_PERIOD=%d", value)) maint_prd_period = value;
    if ($value$plusargs("T_REFI=%d", value)) cfg_timing.t_refi = 16'(value);
    if ($value$plusargs("T_RFM_NCK=%d", value)) cfg_timing.t_rfm = TIM_W'(value);
    if ($value$plusargs("T_RFC1_NCK=%d", value)) cfg_timing.t_rfc1 = TIM_W'(value);
  endfunction

  task t_maint_prd_ref_window();
    longint signed length;
    int            value;
    maint_knobs();
    maint_prd_ref_knobs();
    length = 10000;
    if ($value$plusargs("MAINT_RUN=%d", value)) length = value;
    maint_prd_ref_run("maint_prd_ref_window", length);
  endtask

  // ---------------------------------------------------------------------------
  // maint_prd_ref_random: random periodic settings of the default timing set
  // ---------------------------------------------------------------------------
  task t_maint_prd_ref_random();
    tb_rng rng;
    int    counts[3] = '{1, 2, 4};
    int    least;
    rng = new(seed + 1101);
    maint_knobs();
    maint_periodic    = 1;
    maint_prd_cap     = 0;
    maint_rfms        = counts[rng.range(0, 2)];
    maint_prd_quiet   = rng.range(31, 64);
    least             = maint_least_period();
    cfg_timing.t_refi = 16'(rng.range((least > 682) ? least : 682, 1365));
    maint_prd_period  = rng.range(maint_least_period(), 2 * 1365);
    check(maint_prd_period >= maint_least_period() &&
          int'(cfg_timing.t_refi) >= maint_least_period(), $sformatf(
          "maint_prd_ref_random: P %0d and tREFI %0d must be at least the least period %0d",
          maint_prd_period, cfg_timing.t_refi, maint_least_period()));
    maint_prd_ref_run("maint_prd_ref_random", 15000);
  endtask

  // ---------------------------------------------------------------------------
  // maint_prd_ref_reenable: a REFab owed from the grid before ENABLE was
  // cleared against the first REFab of the new grid
  // ---------------------------------------------------------------------------
  // On the grid of maint_prd_ref_window rank 1's first REFab slot, origin +
  // 430, falls in its RFM slot of origin + 417 and is owed until origin + 909.
  // ENABLE is cleared after the slot and set again when that REFab is on the
  // bus, so that rank 0's first REFab slot of the new grid, floor(tREFI / 8) +
  // 4 cycles after the new origin, falls inside its tRFC1 window.
  task t_maint_prd_ref_reenable();
    longint        ref_slots[$];
    longint        rfm_slots[$];
    longint signed origin;
    longint signed restart;
    longint signed slot;
    longint signed owed;
    bit            found;
    int            rank;

    maint_knobs();
    maint_prd_ref_knobs();
    watchdog_limit = 30000;
    maint_prd_ref_start("maint_prd_ref_reenable", origin);

    // First REFab slot of rank 1 inside its own RFM slot
    maint_slots(1, 1, origin, origin + 20000, ref_slots);
    maint_slots(0, 1, origin, origin + 20000, rfm_slots);
    slot = -1;
    foreach (ref_slots[i]) begin
      foreach (rfm_slots[j]) begin
        if (slot < 0 && ref_slots[i] >= rfm_slots[j] &&
            ref_slots[i] < rfm_slots[j] + maint_rfms * maint_t_rfm())
          slot = ref_slots[i];
      end
    end
    check(slot > 0, "no REFab slot of rank 1 inside its RFM slot in 20000 cycles");
    if (slot < 0) return;

    test_phase = "ENABLE clear";
    maint_wait_until(slot + 8);
    maint_write(REG_CTRL, 32'h2);
    maint_wait_bus(CMD_REFAB, 1, -1, maint_rfms * maint_t_rfm() + 200, found, rank);
    check(found, $sformatf(
          "rank 1 REFab of slot %0d (origin + %0d) not on the bus after ENABLE was cleared", slot,
          slot - origin));
    maint_write(REG_CTRL, 32'h3);
    enable_cycle = apb_access_cycle;
    model.start_grid(enable_cycle + GRID_OFFSET, cfg_timing.t_refi);
    restart = maint_origin();
    owed = maint_last(CMD_REFAB, 1, slot, restart);
    $display(
        "maint_prd_ref_reenable: rank 1 REFab of slot origin + %0d on the bus in origin + %0d, new origin %0d cycles later, rank 0 slot at new origin + %0d",
        slot - origin, owed - origin, restart - owed, cfg_timing.t_refi / 8 + 4);

    test_phase = "new grid";
    maint_wait_until(restart + 4 * int'(cfg_timing.t_refi));
    maint_prd_ref_checks("maint_prd_ref_reenable", restart, origin, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // maint_alert_timing: ALERT bound per rank at a longer tRP
  // ---------------------------------------------------------------------------
  // tRP of 92 nCK (12 cycles) and a stop bound of 31 give a total of 66 cycles
  // in section 3.2, which bounds each rank and the first RFMab on the
  // subchannel.
  task t_maint_alert_timing();
    tb_rng rng;
    int    episodes;
    int    value;
    int    first_worst;

    watchdog_limit = 400000;
    maint_knobs();
    episodes = 60;
    if ($value$plusargs("MAINT_EPISODES=%d", value)) episodes = value;
    maint_stop_bound       = 31;
    maint_rfms             = 4;
    maint_settle           = 25;
    maint_pullin           = 7;
    cfg_sched              = 32'h0002_030A;
    cfg_timing.t_rp        = 11'd92;
    cfg_timing.t_wr        = 11'd78;
    cfg_timing.t_ras       = 11'd113;
    cfg_timing.t_rrd_s     = 11'd6;
    cfg_timing.t_ccd_l_wr  = 11'd69;
    cfg_timing.t_wtr_l     = 11'd24;
    cfg_timing.t_rtrs      = 11'd3;
    cfg_timing.t_wrwr_dr   = 11'd16;
    cfg_timing.t_rfm       = 11'd560;
    cfg_timing.t_refi      = 16'd1263;
    cfg_timing.t_wrdata    = 4'd7;
    cfg_timing.t_rddata_en = 4'd12;
    maint_alert_limit      = maint_rank_bound(maint_stop_bound);
    rng = new(seed + 1201);
    power_on();
    maint_setup();
    fabric.set_backpressure(0, 100);
    maint_traffic(0, 6, 200, 60, 1);

    for (int i = 0; i < episodes; i++) begin
      test_phase = $sformatf("ALERT %0d", i);
      repeat (rng.range(20, 300)) @(negedge clk);
      if (!maint_both_queued(0, 6)) maint_traffic(0, 6, 60, 60, 1);
      maint_raise_at_negedge(rng.range(0, 1), 0);
      maint_wait_calm(maint_t_rfm() * maint_rfms + 150);
    end
    for (int d = 0; d < 6; d++) fabric.master[d].flush();
    maint_quiet();
    maint_clocks(200);

    maint_check_alerts(0, cycle);
    maint_check_refresh(0, cycle, 0);
    first_worst = -1;
    foreach (maint_falls[i]) begin
      longint signed f;
      longint signed first;
      f = maint_falls[i];
      if (f < 2 || maint_near_reset(f)) continue;
      first = maint_first(CMD_RFMAB, -1, f);
      if (first >= 0 && int'(first - f) > first_worst) first_worst = int'(first - f);
      for (int r = 0; r < NUM_RANKS; r++) begin
        longint signed rfm;
        rfm = maint_first(CMD_RFMAB, r, f);
        if (rfm > f + MAINT_ALERT_BOUND) begin
          $display("maint_alert_timing: ALERT_n fell in cycle %0d, rank %0d RFMab in f + %0d",
                   f, r, rfm - f);
        end
      end
      check(first >= 0 && first <= f + maint_alert_limit, $sformatf(
            "ALERT_n fell in cycle %0d: expected the first RFMab on the subchannel by cycle %0d, seen %0d",
            f, f + maint_alert_limit, first));
    end
    maint_alert_summary("maint_alert_timing");
    $display("maint_alert_timing: per-rank bound %0d cycles, worst first RFMab on the subchannel %0d",
             maint_alert_limit, first_worst);
    check(maint_fresh >= episodes, $sformatf("expected %0d episodes, seen %0d", episodes,
                                             maint_fresh));
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "maint_alert_ref":        t_maint_alert_ref();
      "maint_sb_bound":         t_maint_sb_bound();
      "maint_alert_burst":      t_maint_alert_burst();
      "maint_alert_turnaround": t_maint_alert_turnaround();
      "maint_reset_alert":      t_maint_reset_alert();
      "maint_hammer_release":   t_maint_hammer_release();
      "maint_apply_hammer":     t_maint_apply_hammer();
      "maint_determinism":      t_maint_determinism();
      "maint_periodic_alert":   t_maint_periodic_alert();
      "maint_refresh_policy":   t_maint_refresh_policy();
      "maint_attr_warmup":      t_maint_attr_warmup();
      "maint_attr_budget":      t_maint_attr_budget();
      "maint_sb_rfm4":          t_maint_sb_rfm4();
      "maint_prd_ref_window":   t_maint_prd_ref_window();
      "maint_prd_ref_random":   t_maint_prd_ref_random();
      "maint_prd_ref_reenable": t_maint_prd_ref_reenable();
      "maint_alert_timing":     t_maint_alert_timing();
      default:                  handled = 1'b0;
    endcase
  endtask

endclass

// =============================================================================
// Dispatch
// =============================================================================
maint_tests maint_suite;

task automatic run_maint_test(string name, output bit handled);
  maint_suite = new();
  maint_suite.run(name, handled);
endtask
