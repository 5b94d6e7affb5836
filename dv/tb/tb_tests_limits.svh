// =============================================================================
// tb_tests_limits.svh : mode switches, refresh order and legal limits
// =============================================================================

// =============================================================================
// Port recorders
// =============================================================================
// AW presentation and handshake of every burst, and AR to RLAST waits
typedef struct {
  int            id;
  int            domain;
  longint signed presented;
  longint signed accepted;
} limits_aw_t;

bit              limits_record = 1'b0;
longint signed   limits_aw_since = -1;
limits_aw_t      limits_aws[$];
longint signed   limits_ar_cycle[NUM_IDS][$];
int              limits_ar_domain[NUM_IDS][$];
longint signed   limits_worst_wait[NUM_DOMAINS];
longint unsigned limits_reads_timed;

always @(posedge clk) begin
  if (limits_record && rst_n) begin
    if (axi_awvalid && limits_aw_since < 0) limits_aw_since = cycle;
    if (axi_awvalid && axi_awready) begin
      limits_aw_t w;
      w.id        = int'(axi_awid);
      w.domain    = int'(axi_awuser);
      w.presented = limits_aw_since;
      w.accepted  = cycle;
      limits_aws.push_back(w);
      limits_aw_since = -1;
    end
    if (axi_arvalid && axi_arready) begin
      limits_ar_cycle[axi_arid].push_back(cycle);
      limits_ar_domain[axi_arid].push_back(int'(axi_aruser));
    end
    if (axi_rvalid && axi_rready && axi_rlast && limits_ar_cycle[axi_rid].size() != 0) begin
      longint signed wait_cycles;
      int            domain;
      wait_cycles = cycle - limits_ar_cycle[axi_rid].pop_front();
      domain      = limits_ar_domain[axi_rid].pop_front();
      if (wait_cycles > limits_worst_wait[domain]) limits_worst_wait[domain] = wait_cycles;
      limits_reads_timed++;
    end
  end
end

// =============================================================================
// Tests
// =============================================================================
class limits_tests;

  maint_tests maint;

  function new();
    maint = new();
    maint.maint_knobs();
  endfunction

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  function int cycles_of(int nck);
    return (nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  endfunction

  function logic [1:0] rfm_code(int rfms);
    return (rfms >= 4) ? 2'd2 : (rfms == 2) ? 2'd1 : 2'd0;
  endfunction

  function int plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function longint signed origin();
    return enable_cycle + GRID_OFFSET;
  endfunction

  // First cycle of RFM period k of a rank (k = 1, 2, ...)
  function longint signed period_start(int rank, longint signed k);
    longint signed period;
    period = longint'(cfg_prd_period[15:0]);
    return origin() + ((rank == 0) ? k * period : period / 2 + (k - 1) * period);
  endfunction

  // ALERT_n low at the ports from cycle first to cycle last
  task alert_low(longint signed first, longint signed last_cycle);
    wait_cycle(first - 1);
    @(negedge clk);
    alert_force_n = 1'b0;
    wait_cycle(last_cycle);
    @(negedge clk);
    alert_force_n = 1'b1;
  endtask

  task clear_status(logic [31:0] bits);
    csr_write(REG_STATUS, bits);
  endtask

  function bit small_build();
    check(NUM_DOMAINS == 8 && BANKS_PER_RANK == 4, $sformatf(
          "test of the small build run on a build with %0d domains and %0d banks per rank",
          NUM_DOMAINS, BANKS_PER_RANK));
    return NUM_DOMAINS == 8 && BANKS_PER_RANK == 4;
  endfunction

  function int aw_index(int id, longint signed from);
    foreach (limits_aws[i]) if (limits_aws[i].id == id && limits_aws[i].accepted >= from) return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // limits_switch_episode: demand episode in force when periodic mode goes live
  // ---------------------------------------------------------------------------
  // Long bursts are left out, because one that waits for its phase in
  // periodic mode holds the AW channel for every domain
  task switch_traffic(int bursts);
    for (int d = 0; d < 4; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.long_pct = 0;
      fabric.master[d].gen_random(bursts, t);
    end
  endtask

  task t_switch_episode();
    int            rfms;
    int            settle;
    int            t_rfm;
    longint signed b;
    longint signed applied;
    longint signed fall;
    longint signed last_own;
    longint signed end_check;
    longint signed ended;
    logic   [31:0] status;

    rfms   = plusarg("LIM_RFMS", 4);
    settle = plusarg("LIM_SETTLE", 8);
    watchdog_limit = 250000;
    cfg_abo = {8'd0, 8'(settle), 6'd0, rfm_code(rfms), 2'd0, 6'd16};
    cfg_prd_cfg = 32'h0020;
    t_rfm = cycles_of(int'(cfg_timing.t_rfm));
    power_on();
    dut_setup();
    switch_traffic(100);

    // MODE and APPLY before the second boundary b, ALERT_n low from b - 60 to b - 31.
    // A second batch is queued when the switch comes, so that it needs ACTs
    // once the episode has ended.
    wait_cycle(origin() + longint'(cfg_timing.t_refi) + 200);
    b = next_boundary();
    wait_cycle(b - 120);
    switch_traffic(12);
    test_phase = "switch to periodic mode";
    cfg_periodic = 1;
    csr_write(REG_MODE, 32'd1);
    fork
      alert_low(b - 60, b - 31);
    join_none
    model.set_mode(1'b1, b + 1);
    apply_and_wait(applied);
    check(applied == b, $sformatf("apply expected at the boundary in cycle %0d, seen %0d", b,
                                  applied));
    fall = b - 60;

    // The episode's own RFMabs are the first ones of each rank from the drain
    // request d = f + 2 + B plus 4 on
    test_phase = "episode RFMs";
    last_own = -1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      longint signed at;
      at = fall + 2 + 16 + 3;
      for (int k = 0; k < rfms; k++) begin
        longint signed next;
        next = -1;
        while (next < 0 && cycle < fall + 4000) begin
          next = maint.maint_first(CMD_RFMAB, r, at + 1);
          if (next < 0) @(posedge clk);
        end
        if (next < 0) begin
          test_error($sformatf("rank %0d: RFMab %0d of the episode of the fall in %0d not seen",
                               r, k + 1, fall));
          break;
        end
        at = next;
      end
      if (at > last_own) last_own = at;
    end

    // End check e = last RFMab + N + S + 1, activations free from e + 1
    end_check = last_own + t_rfm + settle + 1;
    test_phase = "episode end";
    ended = -1;
    wait_cycle(end_check - 4);
    while (ended < 0 && cycle < end_check + 12) begin
      longint signed setup;
      csr_read(REG_STATUS, status);
      setup = apb_setup_cycle;
      if (!status[STATUS_EPISODE]) ended = setup;
    end
    check(ended >= 0 && ended <= end_check + 6, $sformatf(
          "episode of the ALERT_n fall in %0d, last own RFMab in %0d, switch at the boundary %0d: expected STATUS.EPISODE clear from the end check in %0d, seen %s",
          fall, last_own, b, end_check,
          (ended < 0) ? $sformatf("still set in cycle %0d", cycle) :
          $sformatf("clear first in cycle %0d", ended)));
    check(ended < 0 || ended > end_check - 3, $sformatf(
          "episode ended in cycle %0d, before its end check in %0d", ended, end_check));
    // Activations stay stopped with the episode, so nothing would drain
    if (ended < 0) test_finish(test_messages[0]);

    wait_quiet(150000);
    check(maint.maint_count_acts(-1, -1, end_check + 1, cycle) != 0, $sformatf(
          "no ACT on the bus after the end check in %0d", end_check));
    $display("limits_switch_episode: %0d RFMs per rank, settle %0d, fall %0d, boundary %0d, last own RFMab %0d, end check %0d, STATUS.EPISODE clear in %0d, %0d ACTs after it",
             rfms, settle, fall, b, last_own, end_check, ended,
             maint.maint_count_acts(-1, -1, end_check + 1, cycle));

    // A slot that the episode's RFMs delay is late by design
    clear_status(32'(1) << STATUS_PRD_LATE);
  endtask

  // ---------------------------------------------------------------------------
  // limits_ref_order: start order of the two ranks' refreshes, no traffic
  // ---------------------------------------------------------------------------
  // The start of a REFab is decided between the previous REF on the bus and
  // three cycles before its own. Debts, counted on the interval grid, only
  // rise in that span, so the order is judged at its first cycle and after
  // each boundary in it, and a start is wrong only when it is wrong at every
  // one of those points. A rank is urgent while its debt is at least P (1 for
  // P = 0), and from ENABLE until its debt first reaches zero. With no traffic
  // a rank wants to start while its debt is above -U.
  int  order_postpone;
  int  order_pullin;
  int  order_done     [NUM_RANKS];
  bit  order_catch_up [NUM_RANKS];
  int  order_last_rank;
  string order_text;

  function int order_debt(int rank, longint signed at);
    longint signed passed;
    passed = (at - maint.maint_origin()) / longint'(cfg_timing.t_refi);
    return order_postpone + int'(passed) - order_done[rank];
  endfunction

  function bit order_urgent(int rank, longint signed at);
    return order_catch_up[rank] || order_debt(rank, at) >= ((order_postpone == 0) ? 1 :
        order_postpone);
  endfunction

  // Whether a start of rank in cycle at breaks the order of section 2
  function bit order_broken(int rank, longint signed at);
    int other;
    bit first;
    other = 1 - rank;
    if (order_debt(other, at) <= -order_pullin) return 0;
    first = order_urgent(rank, at) && !order_urgent(other, at);
    if (order_urgent(other, at) && !order_urgent(rank, at)) begin
      order_text = $sformatf("rank %0d urgent with debt %0d, rank %0d not with %0d", other,
                             order_debt(other, at), rank, order_debt(rank, at));
      return 1;
    end
    if (order_last_rank == rank && !first) begin
      order_text = $sformatf("rank %0d went last, debts %0d and %0d, urgent %0d and %0d", rank,
                             order_debt(rank, at), order_debt(other, at), order_urgent(rank, at),
                             order_urgent(other, at));
      return 1;
    end
    return 0;
  endfunction

  function void check_ref_order(longint signed from, longint signed last_cycle);
    longint signed origin_cycle;
    longint signed refi;
    longint signed previous;
    int            checked;

    origin_cycle    = maint.maint_origin();
    refi            = longint'(cfg_timing.t_refi);
    order_postpone  = (maint_postpone > 4) ? 4 : maint_postpone;
    order_pullin    = (maint_pullin > 4) ? 4 : maint_pullin;
    order_last_rank = -1;
    previous        = -1;
    checked         = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      order_done[r]     = 0;
      order_catch_up[r] = 1'b1;
    end

    foreach (maint_cmds[i]) begin
      maint_cmd_t    c;
      longint signed points[$];
      longint signed first_point;
      longint signed last_point;
      bit            broken;
      int            judged;

      c = maint_cmds[i];
      if (c.cycle < from || c.cmd != CMD_REFAB) continue;
      if (c.cycle > last_cycle) break;

      // First cycle of the span, each boundary in it plus two, and its last cycle
      last_point  = c.cycle - 3;
      first_point = (previous < 0) ? last_point : previous + 1;
      points.push_back(first_point);
      for (longint signed k = (first_point - origin_cycle) / refi + 1;
           origin_cycle + k * refi + 2 <= last_point; k++) begin
        points.push_back(origin_cycle + k * refi + 2);
      end
      points.push_back(last_point);

      broken = !maint.maint_may_be_forced(c.rank, c.cycle);
      judged = 0;
      foreach (points[p]) begin
        longint signed offset;
        offset = (points[p] - origin_cycle) % refi;
        if (offset < 3 || refi - offset < 3) continue;
        judged++;
        if (!order_broken(c.rank, points[p])) broken = 0;
      end
      if (judged == 0) broken = 0;
      else checked++;
      check(!broken, $sformatf("REFab of rank %0d in cycle %0d: expected rank %0d first (%s)",
                               c.rank, c.cycle, 1 - c.rank, order_text));

      order_done[c.rank]++;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (order_debt(r, c.cycle) <= 0) order_catch_up[r] = 1'b0;
      end
      order_last_rank = c.rank;
      previous = c.cycle;
    end
    check(checked >= 8, $sformatf("only %0d REFab starts could be judged", checked));
    $display("refresh order: %0d REFab starts judged", checked);
  endfunction

  task t_ref_order();
    tb_rng rng;
    int    refi;
    int    lengths;
    string ranks;

    rng = new(seed + 211);
    maint_refresh   = 1;
    maint_postpone  = plusarg("LIM_POSTPONE", 4);
    maint_pullin    = plusarg("LIM_PULLIN", 4);
    maint_same_bank = plusarg("LIM_SAME_BANK", 0) != 0;
    refi = plusarg("LIM_REFI", 0);
    if (refi == 0) refi = rng.range(plusarg("LIM_REFI_MIN", 320), plusarg("LIM_REFI_MAX", 450));
    cfg_timing.t_refi  = 16'(refi);
    cfg_timing.t_rfc1  = 11'(plusarg("LIM_RFC1", int'(TIMING_RESET.t_rfc1)));
    cfg_timing.t_rfcsb = 11'(plusarg("LIM_RFCSB", int'(TIMING_RESET.t_rfcsb)));
    lengths = plusarg("LIM_INTERVALS", 24);
    watchdog_limit = 600000;
    power_on();
    maint.maint_setup();
    test_phase = "refresh without traffic";
    wait_cycle(maint.maint_origin() + longint'(lengths) * longint'(refi) + 20);

    maint.maint_check_refresh(maint_releases[$], cycle, 1);
    if (!maint_same_bank) check_ref_order(maint_releases[$], cycle);
    ranks = "";
    foreach (maint_cmds[i]) begin
      if (maint.maint_is_ref(maint_cmds[i].cmd) && ranks.len() < 40)
        ranks = {ranks, $sformatf("%0d", maint_cmds[i].rank)};
    end
    $display("limits_ref_order: tREFI %0d, tRFC1 %0d, tRFCsb %0d, P %0d, U %0d, %s, REF r0 %0d r1 %0d, first ranks %s",
             refi, cfg_timing.t_rfc1, cfg_timing.t_rfcsb, maint_postpone, maint_pullin,
             maint_same_bank ? "same-bank" : "all-bank", mon.ref_count[0], mon.ref_count[1],
             ranks);
  endtask

  // ---------------------------------------------------------------------------
  // limits_burst_rank1: long write burst late in period 0 of rank 1
  // ---------------------------------------------------------------------------
  // Rank 1 starts in e + floor(P / 2) + k x P. A long burst may start in the
  // first cycle of a period, or while 2 x beats + QUIET cycles are left.
  function longint signed long_burst_earliest(int rank, longint signed presented, int beats);
    int            quiet;
    longint signed k;
    quiet = int'(cfg_prd_cfg[7:0]);
    k = 1;
    while (period_start(rank, k) < presented) k++;
    if (period_start(rank, k) - presented >= 2 * beats + quiet) return presented;
    return period_start(rank, k) + 1;
  endfunction

  task long_burst_case(string what, int id, addr_t addr, int beats, longint signed present,
                       longint signed earliest, longint signed latest);
    int            index;
    longint signed seen;
    wait_cycle(present - 2);
    @(negedge clk);
    // A write cap below WR_FULL_MARGIN keeps the domain's write status set
    fabric.honour_full = 0;
    fabric.master[0].add(1, addr, beats, 6, BURST_INCR, id);
    while (aw_index(id, present - 2) < 0 && cycle < latest + 2000) @(posedge clk);
    index = aw_index(id, present - 2);
    seen = (index < 0) ? -1 : limits_aws[index].accepted;
    if (index >= 0) begin
      check(limits_aws[index].presented == present, $sformatf(
            "%s: AW presented in cycle %0d, expected %0d", what, limits_aws[index].presented,
            present));
    end
    check(seen >= earliest && seen <= latest, $sformatf(
          "%s: %0d-beat AW presented in cycle %0d (origin + %0d): expected taken from cycle %0d to %0d, seen %0d",
          what, beats, present, present - origin(), earliest, latest, seen));
    $display("%s: AW presented in origin + %0d, taken in origin + %0d, allowed from origin + %0d",
             what, present - origin(), seen - origin(), earliest - origin());
  endtask

  task t_burst_rank1();
    longint signed start1;
    longint signed period;
    int            beats;

    beats = 8;
    cfg_periodic   = 1;
    cfg_prd_period = 32'd682;
    cfg_prd_cfg    = 32'h0520;
    cfg_wr_cap[0]  = 6'd2;
    watchdog_limit = 60000;
    period = 682;
    power_on();
    csr_write(REG_PRD_ROT, 32'd1);
    dut_setup();
    limits_record = 1'b1;
    start1 = period_start(1, 1);

    // 20 cycles before rank 1's first start, in the next period, and with room
    long_burst_case("period 0 of rank 1", 1, make_addr(1, 0, 1, 40, 0), beats, start1 - 20,
                    start1 + 1, period_start(1, 2) - 2 * beats - 32);
    wait_quiet(5000);
    long_burst_case("period 1 of rank 1", 2, make_addr(1, 0, 2, 41, 0), beats,
                    period_start(1, 2) - 20, period_start(1, 2) + 1,
                    period_start(1, 3) - 2 * beats - 32);
    wait_quiet(5000);
    long_burst_case("middle of period 2 of rank 1", 3, make_addr(1, 0, 3, 42, 0), beats,
                    period_start(1, 3) + 200, period_start(1, 3) + 200, period_start(1, 3) + 230);
    wait_quiet(5000);
  endtask

  // ---------------------------------------------------------------------------
  // limits_timing_max: every timing register at its largest legal value
  // ---------------------------------------------------------------------------
  // Starvation bound of Scheduler, section 7.2, with the live timing set
  function longint signed starve_bound(int domain);
    int turn;
    int row;
    int entry;
    int write_close;
    int maint_term;
    int abo;
    write_close = cycles_of(int'(cfg_timing.t_cwl) + 8 + int'(cfg_timing.t_wr));
    turn = 16 + 6 + cycles_of(int'(cfg_timing.t_cwl) + 8 + int'(cfg_timing.t_wtr_l));
    row  = 13;
    row += max3(1, cycles_of(int'(cfg_timing.t_rrd_l)), cycles_of(int'(cfg_timing.t_faw)));
    row += max3(3, cycles_of(int'(cfg_timing.t_ccd_l_wr)), 0);
    row += write_close + cycles_of(int'(cfg_timing.t_rp)) + cycles_of(int'(cfg_timing.t_rcd));
    entry = ((turn > row) ? turn : row) + 1;
    maint_term = write_close + BLOCK_COVER + cycles_of(int'(cfg_timing.t_rp)) +
        cycles_of(int'(cfg_timing.t_rfc1));
    abo = 63 + write_close + 255 + cycles_of(int'(cfg_timing.t_rp)) +
        4 * cycles_of(int'(cfg_timing.t_rfm));
    return longint'(cfg_starve[domain]) + 32 + 2 + longint'(RQ_DEPTH + WQ_DEPTH) * entry +
        maint_term + abo;
  endfunction

  function int max3(int a, int b, int c);
    int m;
    m = (a > b) ? a : b;
    return (m > c) ? m : c;
  endfunction

  task t_timing_max();
    longint signed worst;
    int            bursts;

    cfg_timing = '{
        t_rcd: 11'd2047, t_rp: 11'd2047, t_ras: 11'd2047, t_rc: 11'd2047, t_cl: 11'd2047,
        t_cwl: 11'd2047, t_rrd_s: 11'd8, t_rrd_l: 11'd16, t_faw: 11'd40, t_ccd_s: 11'd8,
        t_ccd_l: 11'd16, t_ccd_l_wr: 11'd2047, t_wr: 11'd2047, t_rtp: 11'd2047, t_rtw: 11'd16,
        t_wtr_s: 11'd2047, t_wtr_l: 11'd2047, t_rtrs: 11'd8, t_rdrd_dr: 11'd16,
        t_wrwr_dr: 11'd16, t_rdwr_dr: 11'd16, t_wrrd_dr: 11'd16, t_rfc1: 11'd2047,
        t_rfcsb: 11'd2047, t_rrefd: 11'd2047, t_rfm: 11'd2047, t_refi: 16'hFFFF,
        t_wrdata: 4'd15, t_rddata_en: 4'd15
    };
    bursts = plusarg("LIM_BURSTS", 60);
    watchdog_limit = 700000;
    power_on();
    dut_setup();
    // The fabric counts a write entry as free 10 cycles after its WR, which
    // holds only for a short T_WRDATA, so its check of AW acceptance is off
    fabric.aw_take_beats = 0;
    foreach (limits_worst_wait[d]) limits_worst_wait[d] = 0;
    limits_reads_timed = 0;
    limits_record = 1'b1;
    for (int d = 0; d < 4; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.long_pct = 0;
      t.max_gap = 40;
      t.rows = 8;
      fabric.master[d].gen_random(bursts, t);
    end
    wait_quiet(600000);
    limits_record = 1'b0;

    worst = 0;
    for (int d = 0; d < 4; d++) begin
      if (limits_worst_wait[d] > worst) worst = limits_worst_wait[d];
      // The port adds the split, the read data path and the R beats
      check(limits_worst_wait[d] <= starve_bound(d) + 300, $sformatf(
            "domain %0d: longest AR to RLAST wait %0d cycles, bound %0d (Scheduler, 7.2) plus 300",
            d, limits_worst_wait[d], starve_bound(d)));
    end
    check(worst > 7301, $sformatf(
          "longest AR to RLAST wait %0d cycles, the run must pass 7301 to mean anything", worst));
    $display("limits_timing_max: %0d reads timed, longest AR to RLAST wait %0d %0d %0d %0d cycles, bound %0d",
             limits_reads_timed, limits_worst_wait[0], limits_worst_wait[1], limits_worst_wait[2],
             limits_worst_wait[3], starve_bound(0));
  endtask

  // ---------------------------------------------------------------------------
  // limits_stop_bound: ALERT episodes with a stop bound above 34
  // ---------------------------------------------------------------------------
  task t_stop_bound();
    tb_rng         rng;
    int            stop_bound;
    int            pulses;
    longint signed falls[$];

    rng = new(seed + 223);
    stop_bound = plusarg("LIM_STOP_BOUND", 38);
    cfg_abo = {8'd0, 8'd8, 6'd0, 2'd0, 2'd0, 6'(stop_bound)};
    watchdog_limit = 200000;
    power_on();
    dut_setup();
    fabric.set_backpressure(5, 90);
    for (int d = 0; d < 4; d++) begin
      tb_traffic t;
      t = domain_traffic(d);
      t.rows = 16;
      t.long_pct = 1;
      fabric.master[d].gen_random(300, t);
    end

    pulses = 0;
    while (!fabric.idle() && pulses < 12) begin
      longint signed f;
      clocks(rng.range(900, 1600));
      f = cycle + 2;
      alert_low(f, f + rng.range(2, 40));
      falls.push_back(f);
      pulses++;
    end
    wait_quiet(80000);

    // Each rank gets its RFMab and activations resume after every episode
    foreach (falls[i]) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        longint signed rfm;
        rfm = maint.maint_first(CMD_RFMAB, r, falls[i]);
        check(rfm > falls[i] + MAINT_DETECT && rfm < falls[i] + 400, $sformatf(
              "ALERT_n fell in cycle %0d: expected an RFMab to rank %0d, first seen in %0d",
              falls[i], r, rfm));
        if (i < 3) $display("limits_stop_bound: fall %0d, rank %0d RFMab after %0d cycles",
                            falls[i], r, rfm - falls[i]);
      end
    end
    check(pulses >= 4, $sformatf("only %0d ALERT pulses placed under traffic", pulses));
    check(model.episodes.size() >= pulses, $sformatf("expected %0d episodes, the model saw %0d",
                                                     pulses, model.episodes.size()));
    $display("limits_stop_bound: stop bound %0d, %0d ALERT pulses, %0d episodes", stop_bound,
             pulses, model.episodes.size());
  endtask

  // ---------------------------------------------------------------------------
  // small_regs: SCHED and DOM_CAPS in the small build
  // ---------------------------------------------------------------------------
  localparam logic [31:0] SCHED_FIELDS = 32'h003F_3F3F;
  localparam logic [31:0] CAPS_FIELDS = 32'h0000_3F7F;

  function logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                     logic [31:0] fields);
    logic [31:0] lanes;
    for (int i = 0; i < 4; i++) lanes[8*i+:8] = {8{strb[i]}};
    return ((old & ~lanes) | (data & lanes)) & fields;
  endfunction

  task register_walk(string name, logic [APB_ADDR_W-1:0] addr, logic [31:0] reset_value,
                     logic [31:0] fields, tb_rng rng);
    logic [31:0] value;
    logic [31:0] data;
    bit          slverr;
    csr_expect(addr, reset_value);
    value = reset_value;
    for (int i = 0; i < 24; i++) begin
      logic [31:0] written;
      logic [3:0]  strb;
      written = (i == 0) ? 32'h0002_0406 : (i == 1) ? 32'hFFFF_FFFF : 32'(rng.next());
      strb = (i < 4) ? 4'hF : 4'(rng.range(1, 15));
      apb_write(addr, written, slverr, strb);
      check(!slverr, $sformatf("%s write %h strobes %b: expected OKAY", name, written, strb));
      value = strobe_merge(value, written, strb, fields);
      csr_read(addr, data);
      check(data == value, $sformatf("%s after a write of %h with strobes %b: expected %h, seen %h",
                                     name, written, strb, value, data));
    end
  endtask

  task t_small_regs();
    tb_rng rng;
    rng = new(seed + 227);
    if (!small_build()) return;
    power_on();
    register_walk("SCHED", REG_SCHED, 32'h0004_0818, SCHED_FIELDS, rng);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      register_walk($sformatf("DOM_CAPS[%0d]", d), dom_reg(d, 'h4), 32'h0000_0810, CAPS_FIELDS,
                    rng);
    end

    // Reset values after a controller reset
    controller_reset(4);
    rst_n <= 1'b1;
    fabric.flush_req = 1;
    clocks(2);
    csr_expect(REG_SCHED, 32'h0004_0818);
    for (int d = 0; d < NUM_DOMAINS; d++) csr_expect(dom_reg(d, 'h4), 32'h0000_0810);

    // A partial write onto the reset value
    begin
      bit slverr;
      apb_write(REG_SCHED, 32'h0011_2233, slverr, 4'b0010);
      csr_expect(REG_SCHED, strobe_merge(32'h0004_0818, 32'h0011_2233, 4'b0010, SCHED_FIELDS));
      apb_write(dom_reg(3, 'h4), 32'h0000_0105, slverr, 4'b0001);
      csr_expect(dom_reg(3, 'h4), strobe_merge(32'h0810, 32'h0105, 4'b0001, CAPS_FIELDS));
    end

    // The values written by dut_setup, then traffic with them
    controller_reset(4);
    rst_n <= 1'b1;
    clocks(2);
    dut_setup();
    csr_expect(REG_SCHED, cfg_sched);
    for (int d = 0; d < 4; d++) fabric.master[d].gen_random(40, domain_traffic(d));
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // small_dom_alias: registers of domains 8 to 15 in the small build
  // ---------------------------------------------------------------------------
  function longint unsigned model_counter(int domain, int kind, longint signed setup);
    case (kind)
      CNT_ACT:   return model.cnt_act[domain].value(setup);
      CNT_ALERT: return model.cnt_alert[domain].value(setup);
      CNT_STALL: return model.stall_value(domain, setup);
      CNT_RFM:   return model.cnt_rfm[domain].value(setup);
      default:   return model.cnt_bytes[domain].value(setup);
    endcase
  endfunction

  task t_small_dom_alias();
    tb_rng           rng;
    logic     [31:0] data;
    longint unsigned value;
    longint unsigned alias_value;
    longint signed   setup;

    rng = new(seed + 229);
    if (!small_build()) return;
    power_on();

    // Shadow registers written through domain d + 8 read back through d
    for (int d = 0; d < 8; d++) begin
      logic [31:0] words[5];
      words = '{{16'd0, 8'(rng.range(1, 255)), 7'd0, 1'b1}, {18'd0, 6'(rng.range(1, 63)), 1'b0,
                 7'(rng.range(1, 127))}, {24'd0, 8'(rng.range(0, 255))}, {16'd0, 16'(rng.next())},
                {13'd0, 3'(rng.range(0, 7)), 8'd0, 8'(rng.range(1, 255))}};
      for (int k = 0; k < 5; k++) csr_write(dom_reg(d + 8, 4 * k), words[k]);
      for (int k = 0; k < 5; k++) begin
        csr_expect(dom_reg(d, 4 * k), words[k]);
        csr_expect(dom_reg(d + 8, 4 * k), words[k]);
      end
    end

    // Back to the reset configuration, then traffic for the counters
    controller_reset(4);
    rst_n <= 1'b1;
    fabric.flush_req = 1;
    clocks(2);
    for (int d = 8; d < 16; d++) begin
      csr_expect(dom_reg(d, 'h0), 32'h0101);
      csr_expect(dom_reg(d, 'h4), 32'h0810);
      csr_expect(dom_reg(d, 'h10), 32'h1 + 32'h10000 * (d % 4));
    end
    dut_setup();
    for (int d = 0; d < 4; d++) fabric.master[d].gen_random(60, domain_traffic(d));
    wait_quiet();
    // Queued writes can still activate after their B, so each read is
    // compared with the model at its own setup cycle
    clocks(2000);
    for (int d = 0; d < 8; d++) begin
      for (int kind = 0; kind < 5; kind++) begin
        counter_read(cnt_reg(d + 8, kind), alias_value, setup);
        check(alias_value == model_counter(d, kind, setup), $sformatf(
              "counter %0d of domain %0d read through domain %0d: expected %0d, seen %0d", kind,
              d, d + 8, model_counter(d, kind, setup), alias_value));
      end
    end
    for (int d = 0; d < 4; d++) begin
      csr_write(cnt_reg(d + 8, CNT_BYTES), 32'hFFFF_FFFF);
      model.cnt_bytes[d].clear(apb_access_cycle);
      counter_read(cnt_reg(d, CNT_BYTES), value, setup);
      check(value == model.cnt_bytes[d].value(setup), $sformatf(
            "BYTES of domain %0d after a clear through domain %0d: expected %0d, seen %0d", d,
            d + 8, model.cnt_bytes[d].value(setup), value));
    end
  endtask

  // ---------------------------------------------------------------------------
  // small_long_burst: long write bursts to rank 1 of the small build
  // ---------------------------------------------------------------------------
  // ROT_LEN 2 and PHASE 0 put domain 0 in phase in even periods of each rank.
  // Row 3 leaves address bit 17, the rank bit of the full build, clear.
  task small_burst_case(string what, int id, int rank, longint signed present,
                        longint signed earliest, longint signed latest);
    long_burst_case(what, id, make_addr(rank, 0, 1, 3 + 8 * id, 0), 8, present, earliest,
                    latest);
    wait_quiet(8000);
  endtask

  task t_small_long_burst();
    longint signed period;
    if (!small_build()) return;
    cfg_periodic   = 1;
    cfg_prd_period = 32'd682;
    cfg_prd_cfg    = 32'h0520;
    cfg_wr_cap[0]  = 6'd2;
    watchdog_limit = 60000;
    period = 682;
    power_on();
    csr_write(REG_PRD_ROT, 32'd2);
    csr_write(dom_reg(0, 'h10), 32'h0000_0004);
    dut_setup();
    limits_record = 1'b1;

    // Rank 1 off phase in its period 1, rank 0 in phase in its period 0
    small_burst_case("rank 1 off phase", 1, 1, origin() + 400, period_start(1, 2) + 1,
                     period_start(1, 2) + 100);
    // 20 cycles left in period 2 of rank 1, rank 0 in phase with room
    small_burst_case("rank 1 with 20 cycles left", 2, 1, period_start(1, 3) - 20,
                     period_start(1, 4) + 1, period_start(1, 4) + 100);
    // Rank 0 in phase with room, for comparison
    small_burst_case("rank 0 in phase", 3, 0, period_start(0, 4) + 100, period_start(0, 4) + 100,
                     period_start(0, 4) + 130);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task run(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "limits_switch_episode": t_switch_episode();
      "limits_ref_order":      t_ref_order();
      "limits_burst_rank1":    t_burst_rank1();
      "limits_timing_max":     t_timing_max();
      "limits_stop_bound":     t_stop_bound();
      "small_regs":            t_small_regs();
      "small_dom_alias":       t_small_dom_alias();
      "small_long_burst":      t_small_long_burst();
      default:                 handled = 1'b0;
    endcase
  endtask

endclass

// =============================================================================
// Dispatch
// =============================================================================
limits_tests limits_suite;

task automatic run_limits_test(string name, output bit handled);
  limits_suite = new();
  limits_suite.run(name, handled);
endtask
