// =============================================================================
// tb_tb_dram.sv : directed self-test of the DDR5 subchannel model
// =============================================================================

module tb_tb_dram;

  import hz_pkg::*;
  import tb_dram_pkg::*;

  localparam int CLK_HALF = 1428;
  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 40;
  localparam int SAFE_GAP = 24;
  localparam int REFRESH_GAP = 130;

  // ===========================================================================
  // DUT-side signals
  // ===========================================================================
  logic                  clk;
  logic                  rst_n;

  logic                  cmd0_valid;
  logic [           3:0] cmd0_type;
  logic [    RANK_W-1:0] cmd0_rank;
  logic [      BG_W-1:0] cmd0_bg;
  logic [      BA_W-1:0] cmd0_ba;
  logic [     ROW_W-1:0] cmd0_row;
  logic [     COL_W-1:0] cmd0_col;
  logic [   PHASE_W-1:0] cmd0_phase;
  logic                  cmd0_trace_valid;
  logic [  DOMAIN_W-1:0] cmd0_trace_domain;

  logic                  cmd1_valid;
  logic [           3:0] cmd1_type;
  logic [    RANK_W-1:0] cmd1_rank;
  logic [      BG_W-1:0] cmd1_bg;
  logic [      BA_W-1:0] cmd1_ba;
  logic [     ROW_W-1:0] cmd1_row;
  logic [     COL_W-1:0] cmd1_col;
  logic [   PHASE_W-1:0] cmd1_phase;
  logic                  cmd1_trace_valid;
  logic [  DOMAIN_W-1:0] cmd1_trace_domain;

  logic                  wrdata_en;
  logic [AXI_DATA_W-1:0] wrdata;
  logic [AXI_STRB_W-1:0] wrdata_mask;
  logic                  rddata_en;
  logic                  rddata_valid;
  logic [AXI_DATA_W-1:0] rddata;
  logic                  alert_n;

  tb_dram u_dram (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cmd0_valid       (cmd0_valid),
      .i_cmd0_type        (cmd0_type),
      .i_cmd0_rank        (cmd0_rank),
      .i_cmd0_bg          (cmd0_bg),
      .i_cmd0_ba          (cmd0_ba),
      .i_cmd0_row         (cmd0_row),
      .i_cmd0_col         (cmd0_col),
      .i_cmd0_phase       (cmd0_phase),
      .i_cmd0_trace_valid (cmd0_trace_valid),
      .i_cmd0_trace_domain(cmd0_trace_domain),
      .i_cmd1_valid       (cmd1_valid),
      .i_cmd1_type        (cmd1_type),
      .i_cmd1_rank        (cmd1_rank),
      .i_cmd1_bg          (cmd1_bg),
      .i_cmd1_ba          (cmd1_ba),
      .i_cmd1_row         (cmd1_row),
      .i_cmd1_col         (cmd1_col),
      .i_cmd1_phase       (cmd1_phase),
      .i_cmd1_trace_valid (cmd1_trace_valid),
      .i_cmd1_trace_domain(cmd1_trace_domain),
      .i_dfi_wrdata_en    (wrdata_en),
      .i_dfi_wrdata       (wrdata),
      .i_dfi_wrdata_mask  (wrdata_mask),
      .i_dfi_rddata_en    (rddata_en),
      .o_dfi_rddata_valid (rddata_valid),
      .o_dfi_rddata       (rddata),
      .o_alert_n          (alert_n)
  );

  // ===========================================================================
  // Clock
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = !clk;
  end

  // ===========================================================================
  // Driver state
  // ===========================================================================
  `include "tb_unit_report.svh"

  longint      base;
  timing_cfg_t tim;
  int          rdlat;
  int          wr_shift;
  int          rden_shift;
  bit          check_data;

  burst_data_t wr_plan_data[longint];
  burst_mask_t wr_plan_mask[longint];
  bit          rden_plan   [longint];
  longint      rden_cycles [      $];

  burst_data_t shadow      [block_t];
  burst_data_t expected    [      $];

  longint      fall_cycles [      $];
  longint      rise_cycles [      $];
  bit          alert_prev;

  int unsigned expect_err  [string];
  event        cycle_done;

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // Kept as class methods because Verilator inlines module functions at every call site, which
  // makes the test sequences slow to compile.
  class tb_stim;

    // Independent reference for the initial pattern, from the AXI address
    static function burst_data_t pattern(int rank, int bg, int ba, int row, int col);
      logic        [MEM_ADDR_W-1:0] addr;
      burst_data_t                  data;
      addr        = '0;
      addr[33:18] = 16'(row);
      addr[17]    = 1'(rank);
      addr[16:15] = 2'(ba);
      addr[14:9]  = 6'(col / 16);
      addr[8:6]   = 3'(bg);
      for (int k = 0; k < 8; k++) data[64*k+:64] = {32'(addr[33:6]), 32'h5A00_0000 + 32'(k)};
      return data;
    endfunction

    static function burst_data_t random_burst();
      burst_data_t data;
      for (int i = 0; i < AXI_DATA_W / 32; i++) data[32*i+:32] = $urandom();
      return data;
    endfunction

    static function burst_data_t merge(burst_data_t old, burst_data_t data, burst_mask_t mask);
      burst_data_t merged;
      merged = old;
      for (int i = 0; i < AXI_STRB_W; i++) begin
        if (!mask[i]) merged[8*i+:8] = data[8*i+:8];
      end
      return merged;
    endfunction

  endclass

  // ===========================================================================
  // Cycle stepping
  // ===========================================================================
  task automatic clear_slots();
    cmd0_valid        = 1'b0;
    cmd0_type         = '0;
    cmd0_rank         = '0;
    cmd0_bg           = '0;
    cmd0_ba           = '0;
    cmd0_row          = '0;
    cmd0_col          = '0;
    cmd0_phase        = COL_PHASE;
    cmd0_trace_valid  = 1'b0;
    cmd0_trace_domain = '0;
    cmd1_valid        = 1'b0;
    cmd1_type         = '0;
    cmd1_rank         = '0;
    cmd1_bg           = '0;
    cmd1_ba           = '0;
    cmd1_row          = '0;
    cmd1_col          = '0;
    cmd1_phase        = ROW_PHASE;
    cmd1_trace_valid  = 1'b0;
    cmd1_trace_domain = '0;
    wrdata_en         = 1'b0;
    wrdata            = '0;
    wrdata_mask       = '0;
    rddata_en         = 1'b0;
  endtask

  task automatic step();
    @(cycle_done);
  endtask

  task automatic at(longint offset);
    while (cycle < base + offset) @(cycle_done);
  endtask

  // One process owns the cycle: it clears the slots after each edge, checks the read data and
  // ALERT_n, and drives the planned DFI data for the new cycle.
  always @(posedge clk) begin
    #1;
    cycle++;
    clear_slots();

    if (rddata_valid) begin
      if (rden_cycles.size() == 0) begin
        fail("read data with no rddata_en");
      end else begin
        if (cycle - rden_cycles[0] != rdlat) begin
          fail($sformatf("read data %0d cycles after rddata_en", cycle - rden_cycles[0]));
        end
        void'(rden_cycles.pop_front());
      end
      if (check_data) begin
        if (expected.size() == 0) fail("read data with no read");
        else if (rddata !== expected[0]) fail($sformatf("read data mismatch in cycle %0d", cycle));
        if (expected.size() > 0) void'(expected.pop_front());
      end
    end
    if (alert_prev && !alert_n) fall_cycles.push_back(cycle);
    if (!alert_prev && alert_n) rise_cycles.push_back(cycle);
    alert_prev = alert_n;

    if (wr_plan_data.exists(cycle)) begin
      wrdata_en   = 1'b1;
      wrdata      = wr_plan_data[cycle];
      wrdata_mask = wr_plan_mask[cycle];
    end
    if (rden_plan.exists(cycle)) begin
      rddata_en = 1'b1;
      rden_cycles.push_back(cycle);
    end
    ->cycle_done;
  end

  function automatic void apply_timing();
    u_dram.set_timing(tim);
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================
  task automatic drive(int slot, cmd_e kind, int rank, int bg, int ba, int row, int col, int phase,
                       bit trace_valid);
    if (slot == 0) begin
      cmd0_valid        = 1'b1;
      cmd0_type         = kind;
      cmd0_rank         = RANK_W'(rank);
      cmd0_bg           = BG_W'(bg);
      cmd0_ba           = BA_W'(ba);
      cmd0_row          = ROW_W'(row);
      cmd0_col          = COL_W'(col);
      cmd0_phase        = PHASE_W'(phase);
      cmd0_trace_valid  = trace_valid;
      cmd0_trace_domain = DOMAIN_W'(rank * 2 + 1);
    end else begin
      cmd1_valid        = 1'b1;
      cmd1_type         = kind;
      cmd1_rank         = RANK_W'(rank);
      cmd1_bg           = BG_W'(bg);
      cmd1_ba           = BA_W'(ba);
      cmd1_row          = ROW_W'(row);
      cmd1_col          = COL_W'(col);
      cmd1_phase        = PHASE_W'(phase);
      cmd1_trace_valid  = trace_valid;
      cmd1_trace_domain = DOMAIN_W'(rank * 2 + 1);
    end
  endtask

  task automatic act(int rank, int bg, int ba, int row);
    drive(1, CMD_ACT, rank, bg, ba, row, 0, ROW_PHASE, 1'b1);
  endtask

  task automatic pre(int rank, int bg, int ba);
    drive(1, CMD_PRE, rank, bg, ba, 0, 0, ROW_PHASE, 1'b1);
  endtask

  task automatic maint(cmd_e kind, int rank, int ba = 0);
    drive(1, kind, rank, 0, ba, 0, 0, ROW_PHASE, 1'b0);
  endtask

  task automatic rd(int rank, int bg, int ba, int row, int col, bit auto_pre = 1'b0);
    block_t block;
    drive(0, auto_pre ? CMD_RDA : CMD_RD, rank, bg, ba, row, col, COL_PHASE, 1'b1);
    block = block_of(rank, bg, ba, row, col);
    expected.push_back(shadow.exists(block) ? shadow[block] : tb_stim::pattern(
                       rank, bg, ba, row, col));
    rden_plan[cycle+longint'(tim.t_rddata_en)+rden_shift] = 1'b1;
  endtask

  task automatic wr(int rank, int bg, int ba, int row, int col, burst_data_t data,
                    burst_mask_t mask, bit auto_pre = 1'b0);
    block_t      block;
    burst_data_t merged;
    longint      due;
    drive(0, auto_pre ? CMD_WRA : CMD_WR, rank, bg, ba, row, col, COL_PHASE, 1'b1);
    block = block_of(rank, bg, ba, row, col);
    merged = shadow.exists(block) ? shadow[block] : tb_stim::pattern(rank, bg, ba, row, col);
    merged = tb_stim::merge(merged, data, mask);
    shadow[block] = merged;
    due = cycle + longint'(tim.t_wrdata) + wr_shift;
    wr_plan_data[due] = data;
    wr_plan_mask[due] = mask;
  endtask

  task automatic wr_full(int rank, int bg, int ba, int row, int col, bit auto_pre = 1'b0);
    wr(rank, bg, ba, row, col, tb_stim::random_burst(), '0, auto_pre);
  endtask

  // The rule's timing, then row 5 of bank 0 opened at the base cycle
  task automatic open_with_timing();
    apply_timing();
    at(0);
    act(0, 0, 0, 5);
  endtask

  // Row 5 of bank 0 open on both ranks, a column command on rank 0 at cycle 8
  // and one on rank 1 at the given cycle
  task automatic rank_switch(bit first_write, int second_at, bit second_write);
    open_with_timing();
    at(1);
    act(1, 0, 0, 5);
    at(8);
    if (first_write) wr_full(0, 0, 0, 5, 0);
    else rd(0, 0, 0, 5, 0);
    at(second_at);
    if (second_write) wr_full(1, 0, 0, 5, 0);
    else rd(1, 0, 0, 5, 0);
  endtask

  // ===========================================================================
  // Rule tests: the same sequence is legal at the measured spacing and one
  // violation when the rule is one nCK longer
  // ===========================================================================
  task automatic rule_test(string key, bit bad);
    string rule;
    rule = key;
    if (key == "DQ_overlap") rule = "DQ overlap";
    if (key == "CA_overlap") rule = "CA overlap";
    if (key == "row_range") rule = "row range";
    if (key == "tRREFD_act") rule = "tRREFD";
    base = cycle;
    if (bad) expect_err[rule] = 1;
    case (key)
      "tRCD": begin
        tim.t_rcd = bad ? 45 : 44;
        open_with_timing();
        at(6);
        rd(0, 0, 0, 5, 0);
      end
      "tRP": begin
        tim.t_rp = bad ? 49 : 48;
        open_with_timing();
        at(12);
        pre(0, 0, 0);
        at(18);
        act(0, 0, 0, 6);
      end
      "tRAS": begin
        tim.t_ras = bad ? 97 : 96;
        open_with_timing();
        at(12);
        pre(0, 0, 0);
      end
      "tRC": begin
        tim.t_rc = bad ? 145 : 144;
        open_with_timing();
        at(12);
        pre(0, 0, 0);
        at(18);
        act(0, 0, 0, 6);
      end
      "tRRD_L": begin
        tim.t_rrd_l = bad ? 17 : 16;
        open_with_timing();
        at(2);
        act(0, 0, 1, 5);
      end
      "tRRD_S": begin
        tim.t_rrd_s = bad ? 9 : 8;
        open_with_timing();
        at(1);
        act(0, 1, 0, 5);
      end
      "tFAW": begin
        tim.t_faw = bad ? 41 : 40;
        apply_timing();
        for (int g = 0; g < 4; g++) begin
          at(g);
          act(0, g, 0, 5);
        end
        at(5);
        act(0, 4, 0, 5);
      end
      "tCCD_S": begin
        tim.t_ccd_s = bad ? 9 : 8;
        open_with_timing();
        at(1);
        act(0, 1, 0, 5);
        at(8);
        rd(0, 0, 0, 5, 0);
        at(9);
        rd(0, 1, 0, 5, 0);
      end
      "tCCD_L": begin
        tim.t_ccd_l = bad ? 17 : 16;
        open_with_timing();
        at(7);
        rd(0, 0, 0, 5, 0);
        at(9);
        rd(0, 0, 0, 5, 16);
      end
      "tCCD_L_WR": begin
        tim.t_ccd_l_wr = bad ? 57 : 56;
        open_with_timing();
        at(7);
        wr_full(0, 0, 0, 5, 0);
        at(14);
        wr_full(0, 0, 0, 5, 16);
      end
      "tWR": begin
        tim.t_wr = bad ? 89 : 88;
        open_with_timing();
        at(7);
        wr_full(0, 0, 0, 5, 0);
        at(24);
        pre(0, 0, 0);
      end
      "tRTP": begin
        tim.t_rtp = bad ? 29 : 28;
        open_with_timing();
        at(12);
        rd(0, 0, 0, 5, 0);
        at(15);
        pre(0, 0, 0);
      end
      "tRTW": begin
        tim.t_rtw = bad ? 17 : 16;
        open_with_timing();
        at(7);
        rd(0, 0, 0, 5, 0);
        at(9);
        wr_full(0, 0, 0, 5, 16);
      end
      "tWTR_L": begin
        tim.t_wtr_l = bad ? 29 : 28;
        open_with_timing();
        at(7);
        wr_full(0, 0, 0, 5, 0);
        at(17);
        rd(0, 0, 0, 5, 0);
      end
      "tWTR_S": begin
        tim.t_wtr_s = bad ? 13 : 12;
        open_with_timing();
        at(1);
        act(0, 1, 0, 5);
        at(8);
        wr_full(0, 0, 0, 5, 0);
        at(16);
        rd(0, 1, 0, 5, 0);
      end
      "tRDRD_dr": begin
        tim.t_rdrd_dr = bad ? 17 : 16;
        rank_switch(1'b0, 10, 1'b0);
      end
      "tWRWR_dr": begin
        tim.t_wrwr_dr = bad ? 17 : 16;
        rank_switch(1'b1, 10, 1'b1);
      end
      "tRDWR_dr": begin
        tim.t_rdwr_dr = bad ? 17 : 16;
        rank_switch(1'b0, 10, 1'b1);
      end
      "tWRRD_dr": begin
        tim.t_wrrd_dr = bad ? 9 : 8;
        rank_switch(1'b1, 9, 1'b0);
      end
      "tRFC1": begin
        tim.t_rfc1 = bad ? 833 : 832;
        apply_timing();
        at(0);
        maint(CMD_REFAB, 0);
        at(104);
        act(0, 0, 0, 5);
      end
      "tRFCsb": begin
        tim.t_rfcsb = bad ? 369 : 368;
        apply_timing();
        at(0);
        maint(CMD_REFSB, 0, 0);
        at(10);
        act(0, 3, 1, 5);
        at(46);
        act(0, 0, 0, 5);
      end
      "tRREFD": begin
        tim.t_rrefd = bad ? 25 : 24;
        apply_timing();
        at(0);
        maint(CMD_REFSB, 0, 0);
        at(3);
        maint(CMD_REFSB, 0, 1);
      end
      "tRREFD_act": begin
        tim.t_rrefd = bad ? 25 : 24;
        apply_timing();
        at(0);
        maint(CMD_REFSB, 0, 2);
        at(3);
        act(0, 5, 1, 9);
        at(4);
        act(1, 5, 3, 9);
        at(6);
        act(0, 7, 3, 9);
      end
      "tRFM": begin
        tim.t_rfm = bad ? 985 : 984;
        apply_timing();
        at(0);
        maint(CMD_RFMAB, 0);
        at(123);
        maint(CMD_REFAB, 0);
      end
      "RDA": begin
        expect_err.delete();
        if (bad) expect_err["tRP"] = 1;
        tim.t_rtp = 80;
        tim.t_rp  = bad ? 53 : 52;
        open_with_timing();
        at(7);
        rd(0, 0, 0, 5, 0, 1'b1);
        at(23);
        act(0, 0, 0, 6);
      end
      "WRA": begin
        expect_err.delete();
        if (bad) expect_err["tRP"] = 1;
        tim.t_rp = bad ? 53 : 52;
        open_with_timing();
        at(7);
        wr_full(0, 0, 0, 5, 0, 1'b1);
        at(30);
        act(0, 0, 0, 6);
      end
      "RDA_tRAS": begin
        // The implicit precharge waits for tRAS when the read comes early
        expect_err.delete();
        if (bad) expect_err["tRP"] = 1;
        tim.t_rcd = 44;
        tim.t_rp  = bad ? 47 : 46;
        open_with_timing();
        at(6);
        rd(0, 0, 0, 5, 0, 1'b1);
        at(17);
        act(0, 0, 0, 6);
      end
      "DQ_overlap": begin
        tim.t_rtw = 8;
        open_with_timing();
        at(1);
        act(0, 1, 0, 5);
        at(7);
        rd(0, 0, 0, 5, 0);
        at(bad ? 8 : 9);
        wr_full(0, 1, 0, 5, 0);
      end
      "tRTRS": begin
        tim.t_rdrd_dr = 8;
        tim.t_rtrs    = bad ? 2 : 0;
        rank_switch(1'b0, 9, 1'b0);
      end
      "PREA": begin
        expect_err.delete();
        if (bad) expect_err["tRAS"] = 1;
        at(0);
        act(0, 0, 0, 5);
        at(1);
        act(0, 1, 1, 5);
        at(bad ? 12 : 13);
        maint(CMD_PREA, 0);
        at(20);
        act(0, 0, 0, 6);
      end
      "PREsb": begin
        expect_err.delete();
        if (bad) expect_err["tRAS"] = 1;
        at(0);
        act(0, 0, 1, 5);
        at(1);
        act(0, 2, 1, 5);
        at(2);
        act(0, 3, 2, 5);
        at(bad ? 12 : 13);
        maint(CMD_PRESB, 0, 1);
        at(14);
        rd(0, 3, 2, 5, 0);
        at(20);
        act(0, 2, 1, 6);
      end
      "CA_overlap": begin
        expect_err.delete();
        if (bad) begin
          expect_err["CA overlap"] = 1;
          expect_err["slot"]       = 1;
        end
        at(0);
        act(0, 0, 0, 5);
        at(1);
        act(0, 1, 0, 5);
        at(20);
        rd(0, 0, 0, 5, 0);
        drive(1, CMD_PRE, 0, 1, 0, 0, 0, bad ? 1 : 4, 1'b1);
      end
      "slot": begin
        at(0);
        act(0, 0, 0, 5);
        at(7);
        if (bad) drive(1, CMD_RD, 0, 0, 0, 5, 0, ROW_PHASE, 1'b1);
        else drive(0, CMD_RD, 0, 0, 0, 5, 0, COL_PHASE, 1'b1);
        rden_plan[cycle+longint'(tim.t_rddata_en)] = 1'b1;
        expected.push_back(tb_stim::pattern(0, 0, 0, 5, 0));
      end
      "trace": begin
        at(0);
        drive(1, CMD_ACT, 0, 0, 0, 5, 0, ROW_PHASE, !bad);
        at(20);
        drive(1, CMD_PREA, 0, 0, 0, 0, 0, ROW_PHASE, 1'b0);
      end
      "column": begin
        at(0);
        act(0, 0, 0, 5);
        at(7);
        rd(0, 0, 0, 5, bad ? 8 : 16);
      end
      "row_range": begin
        // Run with a 32768-row device
        at(0);
        act(0, 0, 0, bad ? 40000 : 30000);
      end
      default: fail($sformatf("unknown rule %s", rule));
    endcase
    repeat (DRAIN_CYCLES) step();
  endtask

  // ===========================================================================
  // Bank state tests
  // ===========================================================================
  task automatic state_test(string name);
    base = cycle;
    expect_err["bank state"] = 1;
    case (name)
      "state_act_open": begin
        at(0);
        act(0, 0, 0, 5);
        at(20);
        act(0, 0, 0, 6);
      end
      "state_col_closed": begin
        at(0);
        rd(0, 2, 3, 9, 32);
      end
      "state_pre_closed": begin
        at(0);
        pre(0, 4, 1);
      end
      "state_refab_open": begin
        at(0);
        act(0, 7, 3, 5);
        at(20);
        maint(CMD_REFAB, 0);
      end
      "state_refsb_open": begin
        at(0);
        act(0, 3, 2, 5);
        at(20);
        maint(CMD_REFSB, 0, 1);
        at(70);
        maint(CMD_REFSB, 0, 2);
      end
      "state_rfm_open": begin
        at(0);
        act(1, 0, 0, 5);
        at(20);
        maint(CMD_RFMAB, 0);
        at(21);
        maint(CMD_RFMAB, 1);
      end
      default: fail($sformatf("unknown state test %s", name));
    endcase
    repeat (DRAIN_CYCLES) step();
  endtask

  // ===========================================================================
  // Legal traffic
  // ===========================================================================
  // Every command type at the default timing, with streams at tCCD_S on both ranks
  task automatic legal_mix();
    int slots[8];
    base  = cycle;
    slots = '{0, 1, 2, 3, 5, 6, 7, 8};

    // Open bank 0 of every bank group on rank 0, then rank 1
    for (int g = 0; g < 8; g++) begin
      at(slots[g]);
      act(0, g, 0, 100 + g);
    end
    for (int g = 0; g < 8; g++) begin
      at(slots[g] + 10);
      act(1, g, 0, 200 + g);
    end

    // Read stream on rank 0, write stream on rank 1, read back on rank 1
    for (int i = 0; i < 32; i++) begin
      at(30 + i);
      rd(0, i % 8, 0, 100 + i % 8, 16 * (i / 8));
    end
    for (int i = 0; i < 32; i++) begin
      at(64 + i);
      wr_full(1, i % 8, 0, 200 + i % 8, 16 * (i / 8));
    end
    for (int i = 0; i < 32; i++) begin
      at(106 + i);
      rd(1, i % 8, 0, 200 + i % 8, 16 * (i / 8), i >= 24);
    end

    // Rank alternation at the cross-rank spacing
    at(140);
    rd(0, 0, 0, 100, 64);
    at(142);
    act(1, 0, 1, 300);
    base = cycle;
    at(10);
    wr_full(1, 0, 1, 300, 0);
    at(12);
    wr_full(0, 1, 0, 101, 64);
    at(22);
    rd(1, 0, 1, 300, 0);
    at(24);
    rd(0, 2, 0, 102, 64);
    at(26);
    wr_full(1, 0, 1, 300, 16, 1'b1);

    // Precharge, refresh and RFM on both ranks
    at(45);
    maint(CMD_PREA, 0);
    at(46);
    maint(CMD_PREA, 1);
    at(52);
    maint(CMD_REFAB, 0);
    at(53);
    maint(CMD_REFSB, 1, 0);
    at(56);
    maint(CMD_REFSB, 1, 1);
    at(59);
    maint(CMD_REFSB, 1, 2);
    at(62);
    maint(CMD_REFSB, 1, 3);
    at(160);
    maint(CMD_RFMAB, 0);
    at(161);
    act(1, 4, 2, 7);
    at(172);
    rd(1, 4, 2, 7, 0);
    at(177);
    pre(1, 4, 2);
    at(183);
    maint(CMD_PRESB, 1, 2);
    at(290);
    act(0, 5, 3, 11);
    at(300);
    wr_full(0, 5, 3, 11, 0, 1'b1);
    at(340);
    act(0, 5, 3, 12);
    at(400);
  endtask

  // Random reads and writes, one bank at a time with generous gaps, checked read back
  task automatic legal_random(int ops);
    bit open[NUM_BANKS];
    int open_row[NUM_BANKS];
    int since_ref;

    foreach (open[b]) open[b] = 0;
    since_ref = 0;
    for (int n = 0; n < ops; n++) begin
      int rank;
      int bg;
      int ba;
      int row;
      int col;
      int bank;
      bit auto_pre;
      bit write;

      rank     = $urandom_range(1, 0);
      bg       = $urandom_range(7, 0);
      ba       = $urandom_range(3, 0);
      row      = $urandom_range(3, 0) * 4099;
      col      = $urandom_range(3, 0) * 16;
      auto_pre = ($urandom_range(3, 0) == 0);
      write    = $urandom_range(1, 0);
      bank     = bank_of(rank, bg, ba);

      base     = cycle;
      if (open[bank] && open_row[bank] != row) begin
        pre(rank, bg, ba);
        open[bank] = 0;
        at(SAFE_GAP);
      end
      base = cycle;
      if (!open[bank]) begin
        act(rank, bg, ba, row);
        open[bank]     = 1;
        open_row[bank] = row;
        at(SAFE_GAP);
      end
      base = cycle;
      if (write) begin
        if ($urandom_range(1, 0)) wr_full(rank, bg, ba, row, col, auto_pre);
        else
          wr(rank, bg, ba, row, col, tb_stim::random_burst(), burst_mask_t'({$urandom(), $urandom()
             }), auto_pre);
      end else begin
        rd(rank, bg, ba, row, col, auto_pre);
      end
      if (auto_pre) open[bank] = 0;
      at(SAFE_GAP);

      // Close everything and refresh now and then
      since_ref++;
      if (since_ref == 40) begin
        since_ref = 0;
        base = cycle;
        maint(CMD_PREA, 0);
        at(1);
        maint(CMD_PREA, 1);
        at(SAFE_GAP);
        maint(CMD_REFAB, 0);
        at(SAFE_GAP + 1);
        maint(CMD_REFAB, 1);
        at(SAFE_GAP + REFRESH_GAP);
        foreach (open[b]) open[b] = 0;
      end
    end
    base = cycle;
    at(DRAIN_CYCLES);
  endtask

  // ===========================================================================
  // Data path
  // ===========================================================================
  task automatic data_test();
    burst_mask_t mask;
    base = cycle;
    at(0);
    act(0, 1, 2, 77);
    at(1);
    act(1, 6, 3, 65535);
    at(8);
    rd(0, 1, 2, 77, 0);
    at(10);
    rd(0, 1, 2, 77, 1008);
    at(12);
    rd(1, 6, 3, 65535, 496);

    // Full write, masked overwrite, and a masked write over the initial pattern
    at(14);
    wr_full(0, 1, 2, 77, 0);
    mask = {16'hFFFF, 16'h0000, 16'hF0F0, 16'h0F0F};
    at(22);
    wr(0, 1, 2, 77, 0, tb_stim::random_burst(), mask);
    at(30);
    wr(0, 1, 2, 77, 32, tb_stim::random_burst(), {32'h0, 32'hFFFF_FFFF});
    at(38);
    wr(0, 1, 2, 77, 48, tb_stim::random_burst(), '1);
    at(50);
    rd(0, 1, 2, 77, 0);
    at(52);
    rd(0, 1, 2, 77, 32);
    at(54);
    rd(0, 1, 2, 77, 48);
    at(56);
    rd(0, 1, 2, 77, 16);
    at(100);
    if (u_dram.peek(block_of(0, 1, 2, 77, 0)) !== shadow[block_of(0, 1, 2, 77, 0)]) begin
      fail("peek differs from the written data");
    end
  endtask

  // ===========================================================================
  // ALERT and RFM
  // ===========================================================================
  // Hammer one row with ACT and PRE at tRC, returning at the cycle of the last ACT
  task automatic hammer(int rank, int bg, int ba, int row, int count);
    for (int i = 0; i < count; i++) begin
      base = cycle;
      act(rank, bg, ba, row);
      at(12);
      pre(rank, bg, ba);
      at(18);
    end
  endtask

  function automatic void check_falls(int count);
    if (fall_cycles.size() != count) begin
      fail($sformatf("ALERT_n fell %0d times, expected %0d", fall_cycles.size(), count));
    end
    if (u_dram.alert_count() != count) begin
      fail($sformatf("alert_count %0d, expected %0d", u_dram.alert_count(), count));
    end
  endfunction

  task automatic alert_test(string name);
    int     threshold;
    int     needed;
    longint last_act;
    longint fall;
    longint first_rfm;
    longint rfm_list  [$];

    threshold = (name == "alert_th128") ? 128 : 64;
    needed    = (name == "alert_th128" || name == "alert_act_window") ? 2 :
                (name == "alert_end") ? 4 : 1;

    // Rank 1 takes its RFM next to rank 0's. A short tRFM lets it take the ACT at the end of
    // the window.
    if (needed > 1) begin
      tim.t_rfm = 300;
      apply_timing();
    end

    // Counts up to the threshold leave ALERT_n high
    hammer(0, 2, 1, 40, threshold - 1);
    if (fall_cycles.size() != 0) fail("ALERT_n fell below the threshold");
    base = cycle;
    last_act = cycle;
    act(0, 2, 1, 40);
    at(1);
    at(2);
    if (fall_cycles.size() != 1 || fall_cycles[0] != last_act + 1) begin
      fail("ALERT_n did not fall in the cycle after the threshold ACT");
      return;
    end
    fall = fall_cycles[0];
    if (u_dram.row_count(0, 2, 1, 40) != threshold) fail("row count differs from the ACT count");

    // Drain and first RFM
    base = last_act;
    at(12);
    pre(0, 2, 1);
    first_rfm = (name == "alert_late_rfm") ? fall + 64 : last_act + 18;
    base = first_rfm;
    at(0);
    maint(CMD_RFMAB, 0);
    at(1);
    maint(CMD_RFMAB, 1);
    if (name == "alert_act_window") begin
      expect_err["tABO_ACT"] = 1;
      base = fall;
      at(ABO_WINDOW + 1);
      act(1, 0, 0, 3);
    end else if (needed > 1) begin
      base = fall;
      at(ABO_WINDOW);
      act(1, 0, 0, 3);
    end
    if (name == "alert_late_rfm") begin
      expect_err["ALERT RFM"] = 1;
      expect_err["ALERT RFM rank"] = 2;
    end

    // Remaining RFMs tRFM apart
    for (int i = 1; i < needed; i++) begin
      base = first_rfm + 123 * i - 1;
      at(0);
      if (alert_n) fail($sformatf("ALERT_n released after %0d of %0d RFMs", i, needed));
      at(1);
      maint(CMD_RFMAB, 0);
    end
    base = first_rfm + 123 * (needed - 1);
    at(1);
    if (name == "alert_end") begin
      // Released at the end of tRFM (195 ns is 546 nCK, so 69 cycles after the RFM)
      if (rise_cycles.size() != 0) fail("ALERT_n released at RFM receipt");
      at(69);
      if (rise_cycles.size() != 1 || rise_cycles[0] != base + 69) begin
        fail("ALERT_n not released at the end of tRFM");
      end
    end else begin
      if (rise_cycles.size() != 1 || rise_cycles[0] != base + 1) begin
        fail("ALERT_n not released in the cycle after the last RFM");
      end
    end
    if (u_dram.row_count(0, 2, 1, 40) != 0) fail("RFM left the hammered row counted");
    at(160);

    check_falls(1);
    u_dram.get_rfm_cycles(rfm_list);
    if (rfm_list.size() != needed + 1) fail($sformatf("%0d RFMs recorded", rfm_list.size()));
    if (u_dram.max_row_count() != threshold) fail("peak row count differs from the threshold");
    if (u_dram.act_count(1) != threshold) fail("ACT count of domain 1 differs");
  endtask

  // Two rows of one bank: the RFM takes the higher, the other crosses after the ABO delay
  task automatic abo_delay_test();
    longint rfm_cycle;

    for (int i = 0; i < 63; i++) begin
      hammer(0, 5, 0, 10, 1);
      hammer(0, 5, 0, 11, 1);
    end
    hammer(0, 5, 0, 10, 1);
    check_falls(1);
    base = cycle;
    maint(CMD_RFMAB, 0);
    rfm_cycle = cycle;
    at(1);
    maint(CMD_RFMAB, 1);
    at(124);
    if (rise_cycles.size() != 1) fail("ALERT_n not released after the RFM");
    if (u_dram.row_count(0, 5, 0, 10) != 0) fail("highest row not mitigated");
    if (u_dram.row_count(0, 5, 0, 11) != 63) fail("lower row changed by the RFM");

    // DRAM_ABO_DELAY=3: the third ACT after release asserts again
    hammer(0, 5, 0, 11, 2);
    if (fall_cycles.size() != 1) fail("ALERT_n fell inside the ABO delay");
    hammer(0, 5, 0, 11, 1);
    if (fall_cycles.size() != 2) fail("ALERT_n did not fall after the ABO delay");
    if (u_dram.max_row_count() != 66) fail("peak row count differs");
    base = cycle;
    maint(CMD_RFMAB, 0);
    at(1);
    maint(CMD_RFMAB, 1);
    at(130);
    check_falls(2);
    if (u_dram.rfm_count() != 4) fail("RFM count differs");
  endtask

  // First RFMab of each rank: 63 cycles, one cycle after a REFab or an RFMab in progress at
  // the episode start, or tRP and two cycles after the forced unit that follows it
  task automatic alert_rank_test(string name);
    localparam int REFAB_CYCLES = 104;  // 826 nCK
    localparam int REFSB_CYCLES = 46;  // 364 nCK
    localparam int TRP_CYCLES = 6;  // 45 nCK
    localparam int RFM_CYCLES = 123;  // 980 nCK
    longint fall;
    longint ref_cycle;
    longint last_ref;
    bit     late;

    late = name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_late";
    hammer(0, 2, 1, 40, 63);
    base = cycle;
    ref_cycle = cycle;
    if (name.substr(0, 15) == "alert_rank_refab" || name == "alert_rank_both") maint(CMD_REFAB, 1);
    if (name.substr(0, 12) == "alert_rank_sb") maint(CMD_REFSB, 1, 1);
    if (name.substr(0, 13) == "alert_rank_rfm") maint(CMD_RFMAB, 1);
    at(2);
    act(0, 2, 1, 40);
    at(4);
    check_falls(1);
    fall = fall_cycles[0];
    base = fall;

    // Refreshes of rank 1 after fall + 5, the first unit of them taken as forced,
    // REFsb 1 before the fall and 2 and 3 after it making one unit
    last_ref = ref_cycle;
    if (name.substr(0, 16) == "alert_rank_forced" || name == "alert_rank_two_refab") begin
      at(ALERT_DETECT + 3);
      maint(CMD_REFAB, 1);
      last_ref = cycle;
    end

    at(14);
    pre(0, 2, 1);
    at(21);
    if (name == "alert_rank_both") begin
      // Rank 0 refreshes after fall + 5 while rank 1's REFab is in progress, so only rank 1
      // is extended and no RFMab reaches the subchannel by fall + 63
      maint(CMD_REFAB, 0);
      last_ref = cycle;
      base = ref_cycle;
      at(REFAB_CYCLES + REFAB_EXEMPT);
      maint(CMD_RFMAB, 1);
      base = last_ref;
      at(REFAB_CYCLES + TRP_CYCLES + FORCED_EXEMPT);
      maint(CMD_RFMAB, 0);
      expect_err["ALERT RFM"] = 1;
      late = 1;
    end else begin
      maint(CMD_RFMAB, 0);
    end
    if (name.substr(0, 12) == "alert_rank_sb") begin
      at(24);
      maint(CMD_REFSB, 1, 2);
      at(27);
      maint(CMD_REFSB, 1, 3);
      last_ref = cycle;
      if (name == "alert_rank_sb_extra") begin
        at(30);
        maint(CMD_REFSB, 1, 0);
        last_ref = cycle;
        late = 1;
      end
    end
    if (name == "alert_rank_two_refab") begin
      base = last_ref;
      at(REFAB_CYCLES);
      maint(CMD_REFAB, 1);
      last_ref = cycle;
      late = 1;
    end

    // A refresh that moves nothing makes the RFMab at its own limit late
    base = last_ref;
    case (name)
      "alert_rank_ok", "alert_rank_late": begin
        base = fall;
        at(ABO_WINDOW + late);
      end
      "alert_rank_refab", "alert_rank_refab_late": at(REFAB_CYCLES + REFAB_EXEMPT + late);
      "alert_rank_rfm", "alert_rank_rfm_late": at(RFM_CYCLES + RFM_EXEMPT + late);
      "alert_rank_both": ;
      "alert_rank_forced", "alert_rank_forced_late", "alert_rank_two_refab": begin
        at(REFAB_CYCLES + TRP_CYCLES + FORCED_EXEMPT + (name == "alert_rank_forced_late"));
      end
      "alert_rank_sb", "alert_rank_sb_late", "alert_rank_sb_extra": begin
        at(REFSB_CYCLES + TRP_CYCLES + FORCED_EXEMPT + (name == "alert_rank_sb_late"));
      end
      default: fail($sformatf("unknown ALERT rank test %s", name));
    endcase
    if (name != "alert_rank_both") maint(CMD_RFMAB, 1);
    if (late) expect_err["ALERT RFM rank"] = 1;
    base = fall;
    at(400);
  endtask

  // An open bank and a pending ALERT survive a controller reset, and the episode gets no bound
  task automatic reset_test();
    hammer(0, 2, 1, 40, 64);
    check_falls(1);
    base = cycle;
    act(1, 3, 0, 9);
    at(2);
    rst_n = 1'b0;
    at(20);
    rst_n = 1'b1;
    at(90);
    maint(CMD_RFMAB, 0);
    at(95);
    rd(1, 3, 0, 9, 0);
    at(140);
    if (rise_cycles.size() != 1 || rise_cycles[0] != base + 91) begin
      fail("ALERT_n not released by the RFM after reset");
    end
  endtask

  // ===========================================================================
  // Refresh
  // ===========================================================================
  task automatic refresh_test(string name);
    tim.t_refi = (name == "refresh_pullin") ? 16'd10000 : 16'd200;
    apply_timing();
    u_dram.set_refresh_check(1'b1, 4, 4, name == "refresh_sb_ok");
    base = cycle;
    case (name)
      "refresh_ok": begin
        for (int i = 0; i < 10; i++) begin
          at(200 * i + 50);
          maint(CMD_REFAB, 0);
          at(200 * i + 150);
          maint(CMD_REFAB, 1);
        end
        at(2100);
      end
      "refresh_sb_ok": begin
        for (int i = 0; i < 10; i++) begin
          for (int s = 0; s < 4; s++) begin
            at(200 * i + 3 * s + 20);
            maint(CMD_REFSB, 0, s);
          end
          for (int s = 0; s < 4; s++) begin
            at(200 * i + 3 * s + 120);
            maint(CMD_REFSB, 1, s);
          end
        end
        at(2100);
      end
      "refresh_postpone": begin
        expect_err["refresh postpone"] = 2;
        at(650);
      end
      "refresh_pullin": begin
        expect_err["refresh pull-in"] = 1;
        for (int i = 0; i < 10; i++) begin
          at(105 * i);
          maint(CMD_REFAB, 0);
        end
        at(1100);
      end
      "refresh_mode": begin
        expect_err["refresh mode"] = 1;
        at(50);
        maint(CMD_REFSB, 0, 2);
        at(100);
      end
      default: fail($sformatf("unknown refresh test %s", name));
    endcase
  endtask

  // ===========================================================================
  // DFI timing faults
  // ===========================================================================
  task automatic dfi_test(string name);
    base = cycle;
    check_data = 0;
    at(0);
    act(0, 0, 0, 5);
    case (name)
      "wrdata_late": begin
        expect_err["wrdata"] = 2;
        wr_shift = 1;
        at(8);
        wr_full(0, 0, 0, 5, 0);
      end
      "rddata_en_late": begin
        expect_err["rddata_en"] = 2;
        rden_shift = 1;
        at(8);
        rd(0, 0, 0, 5, 0);
      end
      "rddata_en_missing": begin
        expect_err["rddata_en"] = 1;
        at(8);
        drive(0, CMD_RD, 0, 0, 0, 5, 0, COL_PHASE, 1'b1);
      end
      default: fail($sformatf("unknown DFI test %s", name));
    endcase
    at(40);
    wr_shift   = 0;
    rden_shift = 0;
  endtask

  // ===========================================================================
  // Test selection and verdict
  // ===========================================================================
  function automatic void verdict();
    int unsigned want;
    want = 0;
    foreach (expect_err[rule]) begin
      want += expect_err[rule];
      if (u_dram.rule_error_count(rule) != expect_err[rule]) begin
        fail(
            $sformatf(
            "%0d %s violations, expected %0d", u_dram.rule_error_count(rule), rule, expect_err[rule]
            ));
      end
    end
    if (u_dram.error_count() != want) begin
      fail($sformatf("%0d violations, expected %0d", u_dram.error_count(), want));
    end
    if (check_data && expected.size() != 0)
      fail($sformatf("%0d reads not returned", expected.size()));
    report();
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "legal_mix";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("PHY_RDLAT=%d", rdlat)) rdlat = DEFAULT_PHY_RDLAT;
    void'($urandom(seed));

    cycle      = 0;
    base       = 0;
    wr_shift   = 0;
    rden_shift = 0;
    check_data = 1;
    alert_prev = 1'b1;
    tim        = TIMING_RESET;
    apply_timing();
    clear_slots();

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(cycle_done);
    rst_n = 1'b1;
    alert_prev = alert_n;

    if (test_name.substr(
            0, 4
        ) == "rule_" && test_name.substr(
            test_name.len() - 3, test_name.len() - 1
        ) == "_ok") begin
      rule_test(test_name.substr(5, test_name.len() - 4), 1'b0);
    end else if (test_name.substr(
            0, 4
        ) == "rule_" && test_name.substr(
            test_name.len() - 4, test_name.len() - 1
        ) == "_bad") begin
      rule_test(test_name.substr(5, test_name.len() - 5), 1'b1);
    end else if (test_name.substr(0, 5) == "state_") begin
      state_test(test_name);
    end else if (test_name.substr(0, 7) == "refresh_") begin
      refresh_test(test_name);
    end else if (test_name == "reset_keeps_state") begin
      reset_test();
    end else if (test_name == "abo_delay") begin
      abo_delay_test();
    end else if (test_name.substr(0, 10) == "alert_rank_") begin
      alert_rank_test(test_name);
    end else if (test_name.substr(0, 5) == "alert_") begin
      alert_test(test_name);
    end else if (test_name.substr(0, 3) == "data") begin
      data_test();
    end else if (test_name == "legal_mix") begin
      legal_mix();
    end else if (test_name == "legal_random") begin
      legal_random(600);
    end else if (test_name == "wrdata_late" || test_name.substr(0, 9) == "rddata_en_") begin
      dfi_test(test_name);
    end else begin
      fail("unknown test");
    end

    verdict();
    if (errors != 0 || $test$plusargs("REPORT")) u_dram.report();
    $finish;
  end

endmodule
