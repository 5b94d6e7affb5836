// =============================================================================
// tb_tests_head.svh : PRE against the row of a new starving head
// =============================================================================

// =============================================================================
// Command record
// =============================================================================
typedef struct {
  longint signed    cycle;
  cmd_e             kind;
  int unsigned      bank;
  logic [ROW_W-1:0] row;
} head_cmd_t;

head_cmd_t head_cmds[$];

always @(posedge clk) begin
  if (!rst_n) begin
    head_cmds.delete();
  end else begin
    if (cmd0_valid) begin
      head_cmds.push_back('{cycle, cmd_e'(cmd0_type), int'({cmd0_rank, cmd0_bg, cmd0_ba}), '0});
    end
    if (cmd1_valid) begin
      head_cmds.push_back('{cycle, cmd_e'(cmd1_type), int'({cmd1_rank, cmd1_bg, cmd1_ba}),
                            cmd1_row});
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

  // Column commands on the bus in cycles from .. to
  function int unsigned column_count(longint signed from, longint signed to);
    int unsigned count;
    count = 0;
    foreach (head_cmds[i]) begin
      if (head_cmds[i].cycle >= from && head_cmds[i].cycle <= to && is_col_cmd(head_cmds[i].kind))
        count++;
    end
    return count;
  endfunction

  // Writes of a domain that are in the write queue in a cycle
  function int unsigned writes_pending(int unsigned domain, longint signed at);
    int unsigned count;
    count = 0;
    foreach (dep_reqs[i]) begin
      if (dep_reqs[i].is_write && dep_reqs[i].domain == domain && dep_reqs[i].arrival < at &&
          (dep_reqs[i].served < 0 || dep_reqs[i].served > at))
        count++;
    end
    return count;
  endfunction

  // First PRE to a bank in cycles from .. to, or -1
  function longint signed first_pre(int unsigned bank, longint signed from, longint signed to);
    foreach (head_cmds[i]) begin
      if (head_cmds[i].cycle >= from && head_cmds[i].cycle <= to && head_cmds[i].bank == bank &&
          head_cmds[i].kind == CMD_PRE)
        return head_cmds[i].cycle;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Head rights on one bank
  // ---------------------------------------------------------------------------
  // The read's bank is followed from its ACT up to its column command. A PRE
  // that closes the read's row, or an ACT of another row, in a cycle from
  // first on breaks the rights of section 7.1 of the scheduler specification.
  function int unsigned head_breaks(int unsigned bank, logic [ROW_W-1:0] row, longint signed act,
                                    longint signed first, longint signed column);
    int unsigned      breaks;
    bit               open;
    logic [ROW_W-1:0] open_row;
    breaks   = 0;
    open     = 1;
    open_row = row;
    foreach (head_cmds[i]) begin
      head_cmd_t c;
      c = head_cmds[i];
      if (c.cycle <= act || c.cycle >= column) continue;
      if (c.kind == CMD_PREA || c.kind == CMD_PRESB || c.kind == CMD_REFAB ||
          c.kind == CMD_REFSB || c.kind == CMD_RFMAB) begin
        if (c.bank / BANKS_PER_RANK == bank / BANKS_PER_RANK) open = 0;
        continue;
      end
      if (c.bank != bank) continue;
      case (c.kind)
        CMD_PRE: begin
          if (c.cycle >= first && open && open_row == row) begin
            breaks++;
            test_error($sformatf(
                       "PRE to bank %0d in cycle %0d closes row %h of the starving read, which is the head from cycle %0d at the latest",
                       bank, c.cycle, row, first - 1));
          end
          open = 0;
        end
        CMD_ACT: begin
          if (c.cycle >= first && c.row != row) begin
            breaks++;
            test_error($sformatf(
                       "ACT of row %h to bank %0d in cycle %0d takes the bank of the starving read, which is the head from cycle %0d at the latest",
                       c.row, bank, c.cycle, first - 1));
          end
          open     = 1;
          open_row = c.row;
        end
        CMD_RDA, CMD_WRA: open = 0;
        default: ;
      endcase
    end
    return breaks;
  endfunction

  // ---------------------------------------------------------------------------
  // head_pre_race: a PRE in flight as a read hit becomes the head
  // ---------------------------------------------------------------------------
  // Domain 1 keeps 16 single-beat writes to one bank of rank 0 queued, which
  // holds the controller in write mode (WQ_HIGH 4, WQ_LOW 1). T_CCD_L_WR is
  // 2047 nCK, so those writes take the column slot only once in 256 cycles.
  // In each trial domain 5 (threshold 0xFFFF) and domain 4 (threshold 64)
  // read two other banks of rank 1 and wait there as row hits. Domain 2
  // then writes another row of the bank of domain 4, which the row-hit-first
  // rule of write mode lets it precharge. Domains 2, 4 and 5 have weight 255.
  //
  // The head cycle h is taken from the bus, because the cycle in which the
  // read turns starving is not known. With domain 1 live, write mode ends
  // only for a read head (scheduler specification, section 5). Stage 1 sees
  // read mode from h + 1, so the first read column command F is on the bus
  // in h + 4 when the column slot is empty in the 12 cycles before it, and
  // later otherwise. The read of domain 5 is F when the read of domain 4 has
  // lost its row. A PRE that closes the read's row, or an ACT of another
  // row to its bank, from F - 3 up to the read's column command is an error.
  //
  // The write is aimed with the lags of the earlier trials. A trial counts
  // for the offset of its predicted PRE from its own F - 4 only when the
  // column slot was empty before F. The PRE latency is measured first with a
  // read of domain 5.
  task t_head_pre_race();
    localparam int THRESHOLD  = 64;
    localparam int FIRST      = -2;
    localparam int LAST       = 3;
    localparam int PLACEMENTS = 2;
    localparam int TRIALS     = 200;
    localparam int QUIET      = 12;
    tb_rng         rng;
    int            pre_latency;
    int            placed      [int];
    int            closed      [int];
    int            lag;
    int            lag_low;
    int            lag_high;
    int            judged;
    int unsigned   breaks;
    int            trial;
    bit            done;

    cfg_refresh           = 0;
    cfg_sched             = 32'h0004_0104;
    cfg_weight[2]         = 8'd255;
    cfg_weight[4]         = 8'd255;
    cfg_weight[5]         = 8'd255;
    cfg_wr_cap[1]         = 6'd16;
    for (int d = 0; d < NUM_DOMAINS; d++) cfg_starve[d] = 16'hFFFF;
    cfg_starve[4]         = 16'(THRESHOLD);
    cfg_timing.t_refi     = 16'd30000;
    cfg_timing.t_ccd_l_wr = 11'd2047;
    watchdog_limit        = 200000;
    power_on();
    dut_setup();
    rng = new(seed * 31 + 7);

    // Write stream of domain 1
    test_phase = "write stream";
    for (int i = 0; i < 800; i++) begin
      fabric.master[1].add(1, make_addr(0, 0, 0, 7, i % 64), 1, 6, BURST_INCR, 16 + i % 4);
    end
    clocks(200);

    // PRE latency with a read that never starves
    test_phase = "PRE latency";
    pre_latency = -1;
    for (trial = 0; trial < 2; trial++) begin
      int unsigned   bank;
      longint signed from;
      longint signed pre;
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
      pre = -1;
      while (cycle < from + 100 && pre < 0) begin
        @(posedge clk);
        pre = first_pre(bank, from, cycle);
      end
      req = dep.find_req(2, 1, make_addr(1, trial, 0, 501, 0), from);
      if (pre < 0 || req < 0) begin
        test_error($sformatf("PRE latency: no PRE to bank %0d within 100 cycles of the write", bank));
        return;
      end
      $display("head_pre_race: PRE latency from the W beat %0d cycles", pre - dep_reqs[req].arrival);
      if (pre_latency >= 0 && pre - dep_reqs[req].arrival != pre_latency) begin
        test_error($sformatf("PRE latency: %0d cycles, then %0d", pre_latency,
                             pre - dep_reqs[req].arrival));
      end
      pre_latency = int'(pre - dep_reqs[req].arrival);
      clocks(40);
    end

    // Trials
    lag_low  = 2;
    lag_high = 2;
    judged   = 0;
    breaks   = 0;
    done     = 0;
    for (int o = FIRST; o <= LAST; o++) placed[o] = 0;
    for (trial = 0; trial < TRIALS && !done; trial++) begin
      int unsigned   bg;
      int unsigned   ba;
      int unsigned   bank;
      logic [ROW_W-1:0] row;
      addr_t         read_addr;
      addr_t         marker_addr;
      addr_t         write_addr;
      longint signed from;
      longint signed aim;
      longint signed first;
      longint signed head;
      longint signed predicted;
      longint signed pre;
      longint signed column;
      int            target;
      int            offset;
      int            index;
      int            read_req;
      int            marker_req;
      int            write_req;
      bit            clean;

      bg          = trial % NUM_BG;
      ba          = 1 + (trial / NUM_BG) % 3;
      bank        = int'({1'b1, 3'(bg), 2'(ba)});
      row         = ROW_W'(1000 + trial);
      read_addr   = make_addr(1, bg, ba, 1000 + trial, 0);
      write_addr  = make_addr(1, bg, ba, 2000 + trial, 0);
      marker_addr = make_addr(1, (bg + 4) % NUM_BG, 0, 3000 + trial, 0);
      test_phase  = $sformatf("trial %0d", trial);

      // Reads of domains 5 and 4, AR phase varied
      from = cycle;
      iso.iso_read_at(cycle + 1, 5, marker_addr, 80 + trial % 8);
      iso.iso_read_at(cycle + 2 + rng.range(0, 15), 4, read_addr, 64 + trial % 8);
      iso.iso_wait_act(bank, row, from, 80, index);
      read_req   = dep.find_req(4, 0, read_addr, from);
      marker_req = dep.find_req(5, 0, marker_addr, from);
      if (index < 0 || read_req < 0 || marker_req < 0) begin
        test_error($sformatf("trial %0d: the read of domain 4 was not activated", trial));
        continue;
      end

      // Conflicting write, aimed with the lags seen so far
      target = FIRST;
      for (int o = FIRST; o <= LAST; o++) if (placed[o] < placed[target]) target = o;
      aim = dep_reqs[read_req].arrival + THRESHOLD + lag_low +
            longint'(rng.range(0, lag_high - lag_low)) + target - pre_latency - 1;
      if (aim <= cycle) aim = cycle + 1;
      iso.iso_write_at(aim, 2, write_addr, 36);

      while (cycle < from + 800 && (dep_reqs[read_req].served < 0 ||
                                    dep_reqs[marker_req].served < 0 ||
                                    dep.find_req(2, 1, write_addr, from) < 0 ||
                                    !dep.served(2, 1, write_addr, from)))
        @(posedge clk);
      write_req = dep.find_req(2, 1, write_addr, from);
      if (write_req < 0 || dep_reqs[read_req].served < 0 || dep_reqs[marker_req].served < 0 ||
          dep_reqs[write_req].served < 0) begin
        test_error($sformatf("trial %0d: a read or the write to bank %0d was not served", trial,
                             bank));
        continue;
      end

      // Head from the first read column command
      column = dep_reqs[read_req].served;
      first  = (column < dep_reqs[marker_req].served) ? column : dep_reqs[marker_req].served;
      head   = first - 4;
      check(first >= dep_reqs[read_req].arrival + THRESHOLD + 6, $sformatf(
            "trial %0d: first read column command in cycle %0d, before the read that arrived in cycle %0d can be the head",
            trial, first, dep_reqs[read_req].arrival));
      check(writes_pending(1, head) > 1, $sformatf(
            "trial %0d: domain 1 had %0d writes queued in cycle %0d, so write mode could end without a head",
            trial, writes_pending(1, head), head));
      breaks += head_breaks(bank, row, iso_acts[index].cycle, head + 1, column);

      // Placement against the head of this trial
      clean     = column_count(first - QUIET, first - 1) == 0;
      predicted = dep_reqs[write_req].arrival + pre_latency;
      offset    = int'(predicted - head);
      pre       = first_pre(bank, iso_acts[index].cycle + 1, column - 1);
      if (clean) begin
        judged++;
        lag = int'(head - dep_reqs[read_req].arrival) - THRESHOLD;
        if (judged == 1 || lag < lag_low) lag_low = lag;
        if (judged == 1 || lag > lag_high) lag_high = lag;
        if (offset >= FIRST && offset <= LAST && (pre < 0 || pre == predicted)) begin
          placed[offset]++;
          if (pre >= 0) closed[offset] = closed.exists(offset) ? closed[offset] + 1 : 1;
        end
      end
      $display("head_pre_race: trial %0d bank %0d, AR %0d, head by %0d (AR + %0d + %0d), PRE predicted %0d (%0d), PRE before the column command %0d, column command %0d%s",
               trial, bank, dep_reqs[read_req].arrival, head, THRESHOLD,
               head - dep_reqs[read_req].arrival - THRESHOLD, predicted, offset, pre, column,
               clean ? "" : ", column slot busy before F, not placed");
      done = 1;
      for (int o = FIRST; o <= LAST; o++) if (placed[o] < PLACEMENTS) done = 0;
      clocks(20 + rng.range(0, 15));
    end

    // Verdict
    for (int o = FIRST; o <= LAST; o++) begin
      $display("head_pre_race: offset %0d, %0d trials placed, %0d with the row closed first", o,
               placed[o], closed.exists(o) ? closed[o] : 0);
      check(placed[o] >= PLACEMENTS, $sformatf(
            "PRE placed %0d times %0d cycles from the cycle in which the read becomes the head, %0d needed",
            placed[o], o, PLACEMENTS));
    end
    $display("head_pre_race: %0d trials, %0d with an empty column slot before F, head %0d to %0d cycles after AR plus threshold",
             trial, judged, lag_low, lag_high);
    fabric.master[1].flush();
    wait_quiet(20000);
    $display("head_pre_race: %0d row commands against the rights of the head", breaks);
  endtask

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
