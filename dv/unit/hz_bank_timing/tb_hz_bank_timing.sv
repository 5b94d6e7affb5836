// =============================================================================
// tb_hz_bank_timing.sv : readiness of hz_bank_timing against the reference
// =============================================================================

module tb_hz_bank_timing;

  import hz_pkg::*;
  import tb_hz_bank_timing_ref_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int RESET_CYCLES = 4;
  localparam int LOOKAHEAD = SCHED_LOOKAHEAD;

  typedef enum int {
    MODE_LEGAL,
    MODE_MIXED,
    MODE_ALTERNATE,
    MODE_SCRIPT
  } mode_e;

  typedef struct {
    bit        valid;
    cmd_e      cmd;
    bank_idx_t bank;
  } step_t;

  typedef enum int {
    CHK_ACT,
    CHK_PRE,
    CHK_RD,
    CHK_WR,
    CHK_PREA,
    CHK_REFAB,
    CHK_REFSB,
    CHK_PRESB
  } check_e;

  typedef struct {
    longint cycle;
    check_e kind;
    int     index;
    bit     value;
  } expect_t;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                        clk;
  logic                        rst_n;
  timing_cfg_t                 timing;
  issued_t                     issued0;
  issued_t                     issued1;
  bank_ready_t                 bank_ready;
  rank_ready_t                 rank_ready;
  logic        [NUM_BANKS-1:0] bank_open;

  hz_bank_timing u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_timing    (timing),
    .i_issued0   (issued0),
    .i_issued1   (issued1),
    .o_bank_ready(bank_ready),
    .o_rank_ready(rank_ready),
    .o_bank_open (bank_open)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Test state
  // ===========================================================================
  `include "tb_unit_report.svh"

  bank_timing_ref model;
  int unsigned    seed;
  mode_e          mode;
  int             illegal_percent;
  int             hot_percent;
  int             alternate_rank;

  step_t          script0         [longint];
  step_t          script1         [longint];
  expect_t        expects         [ $];

  longint         cmd_count       [16];
  longint         illegal_count;
  longint         ready_ones      [ 8];
  longint         ready_zeros     [ 8];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic issued_t make_issued(bit valid, cmd_e cmd, bank_idx_t bank);
    issued_t item;
    item = '0;
    if (valid) begin
      item.slot.valid        = 1'b1;
      item.slot.cmd          = cmd;
      item.slot.rank         = bank[5];
      item.slot.bg           = bank[4:2];
      item.slot.ba           = bank[1:0];
      item.slot.row          = 16'($urandom);
      item.slot.col          = 10'($urandom) & 10'h3F0;
      item.slot.phase        = is_col_cmd(cmd) ? COL_PHASE : ROW_PHASE;
      item.slot.trace.valid  = (cmd == CMD_ACT) || (cmd == CMD_PRE) || is_col_cmd(cmd);
      item.slot.trace.domain = 4'($urandom);
      item.from_queue        = item.slot.trace.valid;
      item.is_write          = is_write_cmd(cmd);
      item.entry             = 6'($urandom);
    end
    return item;
  endfunction

  // Banks that a slot 1 command touches
  function automatic bit covers(cmd_e cmd, bank_idx_t target, int bank);
    case (cmd)
      CMD_ACT, CMD_PRE: return int'(target) == bank;
      CMD_PREA, CMD_REFAB, CMD_RFMAB: return int'(target[5]) == bank_rank(bank);
      CMD_PRESB, CMD_REFSB:
      return (int'(target[5]) == bank_rank(bank)) && (int'(target[1:0]) == bank_set(bank));
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit is_hot(int bank);
    return (bank_bg(bank) < 2) && (bank_set(bank) < 2);
  endfunction

  // Pick one index out of a candidate mask, favouring a few hot banks
  function automatic int pick_bank(logic [NUM_BANKS-1:0] mask);
    int list[$];
    int hot [$];
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (mask[b]) begin
        list.push_back(b);
        if (is_hot(b)) begin
          hot.push_back(b);
        end
      end
    end
    if (list.size() == 0) begin
      return -1;
    end
    if ((hot.size() != 0) && chance(hot_percent)) begin
      return hot[$urandom_range(hot.size()-1)];
    end
    return list[$urandom_range(list.size()-1)];
  endfunction

  function automatic logic [NUM_BANKS-1:0] rank_mask(logic [NUM_RANKS-1:0] ranks);
    logic [NUM_BANKS-1:0] mask;
    mask = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      mask[b] = ranks[bank_rank(b)] && (bank_bg(b) == 0) && (bank_set(b) == 0);
    end
    return mask;
  endfunction

  function automatic logic [NUM_BANKS-1:0] set_mask(logic [NUM_BANKS-1:0] sets);
    logic [NUM_BANKS-1:0] mask;
    mask = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      mask[b] = sets[b] && (bank_bg(b) == 0);
    end
    return mask;
  endfunction

  // ===========================================================================
  // Timing sets
  // ===========================================================================
  function automatic timing_cfg_t random_timing(int scale);
    timing_cfg_t t;
    t            = TIMING_RESET;
    t.t_rcd      = 11'(rand_range(0, 8 * scale));
    t.t_rp       = 11'(rand_range(0, 8 * scale));
    t.t_ras      = 11'(rand_range(0, 12 * scale));
    t.t_rc       = 11'(rand_range(0, 16 * scale));
    t.t_cl       = 11'(rand_range(0, 8 * scale));
    t.t_cwl      = 11'(rand_range(0, 8 * scale));
    t.t_rrd_s    = 11'(rand_range(0, 6 * scale));
    t.t_rrd_l    = 11'(rand_range(0, 6 * scale));
    t.t_faw      = 11'(rand_range(0, 8 * scale));
    t.t_ccd_s    = 11'(rand_range(0, 5 * scale));
    t.t_ccd_l    = 11'(rand_range(0, 6 * scale));
    t.t_ccd_l_wr = 11'(rand_range(0, 8 * scale));
    t.t_wr       = 11'(rand_range(0, 12 * scale));
    t.t_rtp      = 11'(rand_range(0, 6 * scale));
    t.t_rtw      = 11'(rand_range(0, 6 * scale));
    t.t_wtr_s    = 11'(rand_range(0, 5 * scale));
    t.t_wtr_l    = 11'(rand_range(0, 6 * scale));
    t.t_rdrd_dr  = 11'(rand_range(0, 6 * scale));
    t.t_wrwr_dr  = 11'(rand_range(0, 6 * scale));
    t.t_rdwr_dr  = 11'(rand_range(0, 6 * scale));
    t.t_wrrd_dr  = 11'(rand_range(0, 6 * scale));
    t.t_rfc1     = 11'(rand_range(0, 40 * scale));
    t.t_rfcsb    = 11'(rand_range(0, 20 * scale));
    t.t_rrefd    = 11'(rand_range(0, 6 * scale));
    t.t_rfm      = 11'(rand_range(0, 40 * scale));
    return t;
  endfunction

  function automatic timing_cfg_t max_timing();
    timing_cfg_t t;
    t            = TIMING_RESET;
    t.t_rcd      = '1;
    t.t_rp       = '1;
    t.t_ras      = '1;
    t.t_rc       = '1;
    t.t_cwl      = '1;
    t.t_rrd_s    = '1;
    t.t_rrd_l    = '1;
    t.t_faw      = '1;
    t.t_ccd_s    = '1;
    t.t_ccd_l    = '1;
    t.t_ccd_l_wr = '1;
    t.t_wr       = '1;
    t.t_rtp      = '1;
    t.t_rtw      = '1;
    t.t_wtr_s    = '1;
    t.t_wtr_l    = '1;
    t.t_rdrd_dr  = '1;
    t.t_wrwr_dr  = '1;
    t.t_rdwr_dr  = '1;
    t.t_wrrd_dr  = '1;
    t.t_rfc1     = '1;
    t.t_rfcsb    = '1;
    t.t_rrefd    = '1;
    t.t_rfm      = '1;
    return t;
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================
  task automatic report_bit(string name, int index, bit expected, bit seen);
    fail($sformatf("%s[%0d] expected %0b seen %0b", name, index, expected, seen));
  endtask

  task automatic compare_bit(string name, int index, logic expected, logic seen);
    if (expected !== seen) report_bit(name, index, expected, seen);
  endtask

  task automatic count_bits(int kind, logic [NUM_BANKS-1:0] bits, int width);
    for (int i = 0; i < width; i++) begin
      if (bits[i]) begin
        ready_ones[kind]++;
      end else begin
        ready_zeros[kind]++;
      end
    end
  endtask

  // Readiness seen in this cycle against the reference for cycle + LOOKAHEAD
  task automatic compare_cycle();
    bank_ready_t want_bank;
    rank_ready_t want_rank;
    model.evaluate(longint'(NCK_PER_CYCLE) * (cycle + LOOKAHEAD), want_bank, want_rank);
    for (int b = 0; b < NUM_BANKS; b++) begin
      compare_bit("act", b, want_bank.act[b], bank_ready.act[b]);
      compare_bit("pre", b, want_bank.pre[b], bank_ready.pre[b]);
      compare_bit("rd", b, want_bank.rd[b], bank_ready.rd[b]);
      compare_bit("wr", b, want_bank.wr[b], bank_ready.wr[b]);
      compare_bit("refsb", b, want_rank.refsb[b], rank_ready.refsb[b]);
      compare_bit("presb", b, want_rank.presb[b], rank_ready.presb[b]);
      compare_bit("open", b, model.open[b], bank_open[b]);
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      compare_bit("prea", r, want_rank.prea[r], rank_ready.prea[r]);
      compare_bit("refab", r, want_rank.refab[r], rank_ready.refab[r]);
      compare_bit("rfmab", r, want_rank.rfmab[r], rank_ready.rfmab[r]);
    end
    // Legality of the current cycle, as the DUT's bus checks see it
    model.evaluate(longint'(NCK_PER_CYCLE) * cycle, want_bank, want_rank);
    if (want_bank !== u_dut.legal_bank) begin
      report_bit("legal_bank", 0, 1'b0, 1'b1);
    end
    if (want_rank !== u_dut.legal_rank) begin
      report_bit("legal_rank", 0, 1'b0, 1'b1);
    end

    count_bits(0, bank_ready.act, NUM_BANKS);
    count_bits(1, bank_ready.pre, NUM_BANKS);
    count_bits(2, bank_ready.rd, NUM_BANKS);
    count_bits(3, bank_ready.wr, NUM_BANKS);
    count_bits(4, NUM_BANKS'(rank_ready.prea), NUM_RANKS);
    count_bits(5, NUM_BANKS'(rank_ready.refab), NUM_RANKS);
    count_bits(6, rank_ready.refsb, NUM_BANKS);
    count_bits(7, rank_ready.presb, NUM_BANKS);
  endtask

  // Hand-computed expectations of directed tests
  task automatic check_expects();
    bit seen;
    foreach (expects[i]) begin
      if (expects[i].cycle == cycle) begin
        case (expects[i].kind)
          CHK_ACT:   seen = bank_ready.act[expects[i].index];
          CHK_PRE:   seen = bank_ready.pre[expects[i].index];
          CHK_RD:    seen = bank_ready.rd[expects[i].index];
          CHK_WR:    seen = bank_ready.wr[expects[i].index];
          CHK_PREA:  seen = rank_ready.prea[expects[i].index];
          CHK_REFAB: seen = rank_ready.refab[expects[i].index];
          CHK_REFSB: seen = rank_ready.refsb[expects[i].index];
          default:   seen = rank_ready.presb[expects[i].index];
        endcase
        if (seen !== expects[i].value) begin
          report_bit($sformatf("directed %s", expects[i].kind.name()), expects[i].index,
                     expects[i].value, seen);
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic choose_random(output step_t col, output step_t row);
    bank_ready_t                 now_bank;
    rank_ready_t                 now_rank;
    logic        [NUM_BANKS-1:0] mask;
    int                          pick;
    int                          kind;
    bit                          wild;

    col = '{valid: 1'b0, cmd: CMD_NOP, bank: '0};
    row = '{valid: 1'b0, cmd: CMD_NOP, bank: '0};
    model.evaluate(longint'(NCK_PER_CYCLE) * (cycle + 1), now_bank, now_rank);

    // Slot 0
    wild = (mode == MODE_MIXED) && chance(illegal_percent);
    if (chance(60)) begin
      kind = rand_range(0, 3);
      if (wild) begin
        mask = '1;
      end else if (kind < 2) begin
        mask = now_bank.rd;
      end else begin
        mask = now_bank.wr;
      end
      if (mode == MODE_ALTERNATE) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          mask[b] = mask[b] && (bank_rank(b) == alternate_rank);
        end
      end
      pick = pick_bank(mask);
      if (pick >= 0) begin
        col.valid = 1'b1;
        col.cmd   = (kind == 0) ? CMD_RD : (kind == 1) ? CMD_RDA : (kind == 2) ? CMD_WR : CMD_WRA;
        if (mode == MODE_ALTERNATE) begin
          col.cmd = cmd_e'(col.cmd & ~4'h1);
          alternate_rank = 1 - alternate_rank;
        end
        col.bank = bank_idx_t'(pick);
      end
    end

    // Slot 1
    wild = (mode == MODE_MIXED) && chance(illegal_percent);
    if (chance(75)) begin
      kind = rand_range(0, 99);
      if (kind < 50) begin
        row.cmd = CMD_ACT;
        mask    = wild ? '1 : now_bank.act;
      end else if (kind < 80) begin
        row.cmd = CMD_PRE;
        mask    = wild ? '1 : now_bank.pre;
      end else if (kind < 84) begin
        row.cmd = CMD_PREA;
        mask    = rank_mask(wild ? '1 : now_rank.prea);
      end else if (kind < 89) begin
        row.cmd = CMD_PRESB;
        mask    = set_mask(wild ? '1 : now_rank.presb);
      end else if (kind < 93) begin
        row.cmd = CMD_REFSB;
        mask    = set_mask(wild ? '1 : now_rank.refsb);
      end else if (kind < 97) begin
        row.cmd = CMD_REFAB;
        mask    = rank_mask(wild ? '1 : now_rank.refab);
      end else begin
        row.cmd = CMD_RFMAB;
        mask    = rank_mask(wild ? '1 : now_rank.rfmab);
      end
      if (col.valid) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (mask[b] && covers(row.cmd, bank_idx_t'(b), int'(col.bank))) begin
            mask[b] = 1'b0;
          end
        end
      end
      pick = pick_bank(mask);
      if (pick >= 0) begin
        row.valid = 1'b1;
        row.bank  = bank_idx_t'(pick);
      end
    end

    // Tally the commands that break a rule now
    if (col.valid) begin
      if (!(is_write_cmd(col.cmd) ? now_bank.wr[col.bank] : now_bank.rd[col.bank])) begin
        illegal_count++;
      end
    end
    if (row.valid && !legal_now(row, now_bank, now_rank)) begin
      illegal_count++;
    end
  endtask

  function automatic bit legal_now(step_t row, bank_ready_t now_bank, rank_ready_t now_rank);
    case (row.cmd)
      CMD_ACT:   return now_bank.act[row.bank];
      CMD_PRE:   return now_bank.pre[row.bank];
      CMD_PREA:  return now_rank.prea[row.bank[5]];
      CMD_PRESB: return now_rank.presb[row.bank];
      CMD_REFSB: return now_rank.refsb[row.bank];
      CMD_REFAB: return now_rank.refab[row.bank[5]];
      default:   return now_rank.rfmab[row.bank[5]];
    endcase
  endfunction

  task automatic run_cycles(longint count);
    step_t  col;
    step_t  row;
    longint stop;
    stop = cycle + count;
    while (cycle < stop) begin
      @(posedge clk);

      // Outputs and bus of this cycle
      compare_cycle();
      check_expects();
      if (issued0.slot.valid) begin
        model.apply(issued0.slot.cmd, int'(slot_bank(issued0.slot)),
                    longint'(NCK_PER_CYCLE) * cycle + COL_PHASE);
        cmd_count[issued0.slot.cmd]++;
      end
      if (issued1.slot.valid) begin
        model.apply(issued1.slot.cmd, int'(slot_bank(issued1.slot)),
                    longint'(NCK_PER_CYCLE) * cycle + ROW_PHASE);
        cmd_count[issued1.slot.cmd]++;
      end

      // Bus of the next cycle
      if (mode == MODE_SCRIPT) begin
        col = script0.exists(cycle + 1) ? script0[cycle+1] : '{valid: 1'b0, cmd: CMD_NOP, bank: '0};
        row = script1.exists(cycle + 1) ? script1[cycle+1] : '{valid: 1'b0, cmd: CMD_NOP, bank: '0};
      end else begin
        choose_random(col, row);
      end
      issued0 <= make_issued(col.valid, col.cmd, col.bank);
      issued1 <= make_issued(row.valid, row.cmd, row.bank);
      cycle++;
    end
  endtask

  task automatic start(timing_cfg_t t);
    timing  = t;
    model   = new(t);
    issued0 = '0;
    issued1 = '0;
    rst_n   = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    cycle = 0;
  endtask

  // ===========================================================================
  // Directed sequences
  // ===========================================================================
  task automatic at(longint when, cmd_e cmd, int bank);
    step_t item;
    item = '{valid: 1'b1, cmd: cmd, bank: bank_idx_t'(bank)};
    if (is_col_cmd(cmd)) begin
      script0[when] = item;
    end else begin
      script1[when] = item;
    end
  endtask

  task automatic expect_range(check_e kind, int index, longint first, longint last, bit value);
    for (longint c = first; c <= last; c++) begin
      expects.push_back('{cycle: c, kind: kind, index: index, value: value});
    end
  endtask

  task automatic expect_ready(check_e kind, int index, longint first, longint ready,
                              longint last);
    expect_range(kind, index, first, ready - 1, 1'b0);
    expect_range(kind, index, ready, last, 1'b1);
  endtask

  // Maintenance right behind ACT, WR, RD and RDA to its banks (default timing)
  task automatic build_r1();
    // ACT at 10 (nCK 84): tRAS holds PREA to cycle 22, seen from 19
    at(10, CMD_ACT, 0);
    expect_range(CHK_PREA, 0, 10, 10, 1'b1);
    expect_range(CHK_REFSB, 0, 10, 10, 1'b1);
    expect_range(CHK_REFSB, 0, 11, 36, 1'b0);
    expect_range(CHK_REFAB, 0, 11, 36, 1'b0);
    expect_range(CHK_PRESB, 1, 0, 40, 1'b1);

    // WR at 17 (nCK 136, first after tRCD): PRE at nCK 272 or later, cycle 34
    at(17, CMD_WR, 0);
    expect_ready(CHK_WR, 0, 11, 14, 14);
    expect_ready(CHK_PREA, 0, 11, 31, 33);
    expect_ready(CHK_PRESB, 0, 11, 31, 33);

    // PREA at 34 (nCK 276): REFab at nCK 321 or later, cycle 40
    at(34, CMD_PREA, 0);
    expect_ready(CHK_REFAB, 0, 35, 37, 40);
    expect_range(CHK_REFSB, 0, 37, 40, 1'b1);
    expect_range(CHK_REFSB, 0, 41, 140, 1'b0);
    expect_range(CHK_PRESB, 1, 41, 140, 1'b0);

    // REFab at 40 (nCK 324): rank 0 blocked to nCK 1150, cycle 144
    at(40, CMD_REFAB, 0);
    expect_ready(CHK_ACT, 0, 41, 141, 141);
    expect_ready(CHK_PREA, 0, 41, 141, 141);
    expect_range(CHK_ACT, 32, 0, 150, 1'b1);

    // ACT at 150 (nCK 1204), RDA at 157: implicit precharge at nCK 1294,
    // REFsb and ACT at nCK 1339 or later, cycle 167
    at(150, CMD_ACT, 5);
    at(157, CMD_RDA, 5);
    expect_ready(CHK_REFSB, 5, 151, 164, 164);
    expect_ready(CHK_ACT, 5, 151, 164, 164);

    // REFsb of set 1 at 167 (nCK 1340): set 1 blocked to nCK 1704, cycle 213
    at(167, CMD_REFSB, 5);
    expect_ready(CHK_ACT, 1, 168, 210, 210);
    expect_ready(CHK_REFAB, 0, 168, 210, 210);
    expect_range(CHK_ACT, 0, 168, 220, 1'b1);

    // ACT at 220 and RD at 227 on bank 8 (set 0): tRAS wins over tRTP
    // (nCK 1764 + 90 = 1854), PREsb of set 0 at cycle 232, seen from 229
    at(220, CMD_ACT, 8);
    at(227, CMD_RD, 8);
    expect_ready(CHK_RD, 8, 221, 224, 224);
    expect_ready(CHK_PRESB, 0, 221, 229, 229);
    expect_ready(CHK_PRE, 8, 226, 229, 229);
  endtask

  // Four ACTs one cycle apart at tFAW = 40 nCK. The first is at nCK 20, so the
  // fifth is legal exactly at nCK 60, cycle 7, when the oldest window count
  // is at its limit.
  task automatic build_faw_edge();
    at(2, CMD_ACT, 0);
    at(3, CMD_ACT, 4);
    at(4, CMD_ACT, 8);
    at(5, CMD_ACT, 12);
    at(7, CMD_ACT, 16);
  endtask

  // Rank switches with stretched cross-rank values
  task automatic build_r2();
    at(2, CMD_ACT, 0);
    at(3, CMD_ACT, 32);
    at(4, CMD_ACT, 4);
    at(5, CMD_ACT, 36);

    // RD r0 at 20: RD r1 at nCK 194 or later (cycle 25), WR r1 at 201 (cycle 26)
    at(20, CMD_RD, 0);
    expect_ready(CHK_RD, 32, 21, 22, 24);
    expect_ready(CHK_WR, 32, 21, 23, 24);

    // RD r1 at 25: RD r0 back at cycle 30
    at(25, CMD_RD, 32);
    expect_ready(CHK_RD, 0, 26, 27, 28);

    // WR r0 at 40: RD r1 at nCK 370 or later (cycle 47), WR r1 at 353 (cycle 45)
    at(40, CMD_WR, 4);
    expect_ready(CHK_RD, 36, 41, 44, 46);
    expect_ready(CHK_WR, 36, 41, 42, 46);

    // WR r1 at 47 right after the window
    at(47, CMD_WR, 36);
    expect_ready(CHK_WR, 4, 48, 49, 50);
  endtask

  function automatic timing_cfg_t stretched_timing();
    timing_cfg_t t;
    t           = TIMING_RESET;
    t.t_rdrd_dr = 11'd34;
    t.t_wrwr_dr = 11'd33;
    t.t_rdwr_dr = 11'd41;
    t.t_wrrd_dr = 11'd50;
    return t;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic run_legal(timing_cfg_t t, int cycles);
    mode = MODE_LEGAL;
    start(t);
    run_cycles(cycles);
  endtask

  // The DUT's own bus checks are off, as the illegal commands would stop the run
  task automatic run_mixed(timing_cfg_t t, int percent, int cycles);
    $assertoff;
    mode            = MODE_MIXED;
    illegal_percent = percent;
    start(t);
    run_cycles(cycles);
  endtask

  task automatic run_test();
    illegal_percent = 0;
    hot_percent     = 60;
    alternate_rank  = 0;
    case (test_name)
      "legal_default": run_legal(TIMING_RESET, 20000);
      "legal_random_timing": run_legal(random_timing(10), 15000);
      "legal_small_timing": run_legal(random_timing(3), 15000);
      "legal_mid_timing": run_legal(random_timing(6), 15000);
      "legal_max_timing": run_legal(max_timing(), 8000);
      "mixed_default": run_mixed(TIMING_RESET, 20, 15000);
      "mixed_random_timing": run_mixed(random_timing(8), 25, 15000);
      "r1_maint": begin
        mode = MODE_SCRIPT;
        build_r1();
        start(TIMING_RESET);
        run_cycles(240);
        mode = MODE_LEGAL;
        run_cycles(3000);
      end
      "legal_faw_edge": begin
        timing_cfg_t faw_timing;
        faw_timing       = TIMING_RESET;
        faw_timing.t_faw = 11'd40;
        mode             = MODE_SCRIPT;
        build_faw_edge();
        start(faw_timing);
        run_cycles(40);
        mode = MODE_LEGAL;
        run_cycles(3000);
      end
      "r2_rank_default": begin
        mode = MODE_ALTERNATE;
        hot_percent = 80;
        start(TIMING_RESET);
        run_cycles(10000);
      end
      "r2_rank_stretched": begin
        mode = MODE_SCRIPT;
        build_r2();
        start(stretched_timing());
        run_cycles(60);
        mode = MODE_ALTERNATE;
        hot_percent = 80;
        run_cycles(10000);
      end
      // Bus checks of the DUT must stop these runs
      "assert_rank_switch": begin
        mode = MODE_SCRIPT;
        at(2, CMD_ACT, 0);
        at(3, CMD_ACT, 32);
        at(20, CMD_RD, 0);
        at(21, CMD_RD, 32);
        start(TIMING_RESET);
        run_cycles(30);
      end
      "assert_refsb_after_act": begin
        mode = MODE_SCRIPT;
        at(10, CMD_ACT, 0);
        at(11, CMD_REFSB, 4);
        start(TIMING_RESET);
        run_cycles(30);
      end
      default: begin
        $display("FAIL %s unknown test", test_name);
        $finish;
      end
    endcase
  endtask

  initial begin
    errors        = 0;
    illegal_count = 0;
    foreach (cmd_count[i]) cmd_count[i] = 0;
    foreach (ready_ones[i]) begin
      ready_ones[i]  = 0;
      ready_zeros[i] = 0;
    end
    rst_n   = 1'b0;
    issued0 = '0;
    issued1 = '0;
    timing  = TIMING_RESET;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "legal_default";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    run_test();

    $display("STATS %s seed %0d cycles %0d illegal %0d", test_name, seed, cycle, illegal_count);
    $display("STATS commands ACT %0d PRE %0d PREA %0d PRESB %0d REFAB %0d REFSB %0d RFMAB %0d",
             cmd_count[CMD_ACT], cmd_count[CMD_PRE], cmd_count[CMD_PREA], cmd_count[CMD_PRESB],
             cmd_count[CMD_REFAB], cmd_count[CMD_REFSB], cmd_count[CMD_RFMAB]);
    $display("STATS commands RD %0d RDA %0d WR %0d WRA %0d", cmd_count[CMD_RD], cmd_count[CMD_RDA],
             cmd_count[CMD_WR], cmd_count[CMD_WRA]);
    $display("STATS ready ones/zeros act %0d/%0d pre %0d/%0d rd %0d/%0d wr %0d/%0d", ready_ones[0],
             ready_zeros[0], ready_ones[1], ready_zeros[1], ready_ones[2], ready_zeros[2],
             ready_ones[3], ready_zeros[3]);
    $display("STATS ready ones/zeros prea %0d/%0d refab %0d/%0d refsb %0d/%0d presb %0d/%0d",
             ready_ones[4], ready_zeros[4], ready_ones[5], ready_zeros[5], ready_ones[6],
             ready_zeros[6], ready_ones[7], ready_zeros[7]);
    report();
    $finish;
  end

endmodule
