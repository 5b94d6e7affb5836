// =============================================================================
// tb_hz_dfi_if.sv : unit testbench of the command and DFI interface
// =============================================================================

module tb_hz_dfi_if;

  import hz_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int CLK_HALF = 1428;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;
  timing_cfg_t                  timing;
  col_grant_t                   col_grant;
  row_grant_t                   row_grant;
  slot_t                        maint_cmd;
  entry_t                       rq_entry         [RQ_DEPTH];
  entry_t                       wq_entry         [WQ_DEPTH];
  slot_t                        cmd0;
  slot_t                        cmd1;
  issued_t                      issued0;
  issued_t                      issued1;
  logic                         wdb_rd_valid;
  logic        [  WQ_IDX_W-1:0] wdb_rd_entry;
  logic        [AXI_DATA_W-1:0] wdb_rd_data;
  logic        [AXI_STRB_W-1:0] wdb_rd_mask;
  logic                         dfi_wrdata_en;
  logic        [AXI_DATA_W-1:0] dfi_wrdata;
  logic        [AXI_STRB_W-1:0] dfi_wrdata_mask;
  logic                         dfi_rddata_en;
  logic                         dfi_rddata_valid;
  logic        [AXI_DATA_W-1:0] dfi_rddata;
  logic                         rdb_wr_valid;
  logic        [  RQ_IDX_W-1:0] rdb_wr_entry;
  logic        [AXI_DATA_W-1:0] rdb_wr_data;
  logic                         wr_free_valid;
  logic        [  WQ_IDX_W-1:0] wr_free_entry;
  domain_t                      wr_free_domain;
  logic                         rd_unexpected;

  hz_dfi_if u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_timing          (timing),
      .i_col_grant       (col_grant),
      .i_row_grant       (row_grant),
      .i_maint_cmd       (maint_cmd),
      .i_rq_entry        (rq_entry),
      .i_wq_entry        (wq_entry),
      .o_cmd0            (cmd0),
      .o_cmd1            (cmd1),
      .o_issued0         (issued0),
      .o_issued1         (issued1),
      .o_wdb_rd_valid    (wdb_rd_valid),
      .o_wdb_rd_entry    (wdb_rd_entry),
      .i_wdb_rd_data     (wdb_rd_data),
      .i_wdb_rd_mask     (wdb_rd_mask),
      .o_dfi_wrdata_en   (dfi_wrdata_en),
      .o_dfi_wrdata      (dfi_wrdata),
      .o_dfi_wrdata_mask (dfi_wrdata_mask),
      .o_dfi_rddata_en   (dfi_rddata_en),
      .i_dfi_rddata_valid(dfi_rddata_valid),
      .i_dfi_rddata      (dfi_rddata),
      .o_rdb_wr_valid    (rdb_wr_valid),
      .o_rdb_wr_entry    (rdb_wr_entry),
      .o_rdb_wr_data     (rdb_wr_data),
      .o_wr_free_valid   (wr_free_valid),
      .o_wr_free_entry   (wr_free_entry),
      .o_wr_free_domain  (wr_free_domain),
      .o_rd_unexpected   (rd_unexpected)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // ===========================================================================
  // Test state
  // ===========================================================================
  `include "tb_unit_report.svh"

  // Stimulus knobs
  int                       col_pct;
  int                       row_pct;
  int                       maint_pct;
  int                       write_pct;
  int                       extra_beat_pct;
  int                       phy_latency;

  // Model of the issued bus
  issued_t                  exp_issued0_next;
  issued_t                  exp_issued1_next;
  issued_t                  exp_issued0;
  issued_t                  exp_issued1;

  // Expected events keyed by cycle
  int                       exp_wdb_rd       [longint];
  int                       exp_launch       [longint];
  int                       exp_launch_dom   [longint];
  bit                       exp_rddata_en    [longint];
  bit                       phy_beat         [longint];

  // Write data buffer and read data models
  logic    [AXI_DATA_W-1:0] wdb_data         [WQ_DEPTH];
  logic    [AXI_STRB_W-1:0] wdb_mask         [WQ_DEPTH];
  int                       inflight         [       $];
  bit                       wdb_req_valid;
  int                       wdb_req_entry;
  bit                       exp_rdb_valid;
  int                       exp_rdb_entry;
  logic    [AXI_DATA_W-1:0] exp_rdb_data;
  bit                       exp_unexpected;
  longint                   reads_done;
  longint                   writes_done;
  longint                   unexpected_done;

  function automatic logic [AXI_DATA_W-1:0] random_data();
    logic [AXI_DATA_W-1:0] value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      value[32*i+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic logic [AXI_STRB_W-1:0] random_mask();
    return {$urandom(), $urandom()};
  endfunction

  function automatic entry_t random_entry();
    entry_t entry;
    entry          = '0;
    entry.pending  = 1'b1;
    entry.domain   = domain_t'($urandom_range(0, NUM_DOMAINS - 1));
    entry.charge   = ($urandom_range(0, 3) == 0) ? domain_t'($urandom()) : entry.domain;
    entry.bank     = bank_idx_t'($urandom_range(0, NUM_BANKS - 1));
    entry.row      = ROW_W'($urandom());
    entry.col      = COL_BURST_W'($urandom());
    entry.row_hit  = 1'($urandom());
    entry.row_miss = 1'($urandom());
    entry.order_ok = 1'($urandom());
    entry.throttle = 1'($urandom());
    entry.urgent   = 1'($urandom());
    entry.starving = 1'($urandom());
    return entry;
  endfunction

  // ===========================================================================
  // Reference slots
  // ===========================================================================
  function automatic issued_t model_slot0(col_grant_t grant);
    issued_t expected;
    entry_t  entry;
    expected = '0;
    if (grant.valid) begin
      entry = grant.is_write ? wq_entry[grant.entry[WQ_IDX_W-1:0]] : rq_entry[grant.entry];
      expected.slot.valid = 1'b1;
      if (grant.is_write) begin
        expected.slot.cmd = grant.auto_pre ? CMD_WRA : CMD_WR;
      end else begin
        expected.slot.cmd = grant.auto_pre ? CMD_RDA : CMD_RD;
      end
      expected.slot.rank         = entry.bank[5];
      expected.slot.bg           = entry.bank[4:2];
      expected.slot.ba           = entry.bank[1:0];
      expected.slot.col          = {entry.col, 4'b0000};
      expected.slot.phase        = COL_PHASE;
      expected.slot.trace.valid  = 1'b1;
      expected.slot.trace.domain = entry.domain;
      expected.from_queue        = 1'b1;
      expected.is_write          = grant.is_write;
      expected.entry             = grant.entry;
    end
    return expected;
  endfunction

  function automatic issued_t model_slot1(row_grant_t grant, slot_t maint);
    issued_t expected;
    entry_t  entry;
    expected = '0;
    if (maint.valid) begin
      expected.slot = maint;
    end else if (grant.valid) begin
      entry = grant.is_write ? wq_entry[grant.entry[WQ_IDX_W-1:0]] : rq_entry[grant.entry];
      expected.slot.valid = 1'b1;
      expected.slot.cmd = grant.is_act ? CMD_ACT : CMD_PRE;
      expected.slot.rank = entry.bank[5];
      expected.slot.bg = entry.bank[4:2];
      expected.slot.ba = entry.bank[1:0];
      expected.slot.row = grant.is_act ? entry.row : '0;
      expected.slot.phase = ROW_PHASE;
      expected.slot.trace.valid = 1'b1;
      expected.slot.trace.domain = entry.charge;
      expected.from_queue = 1'b1;
      expected.is_write = grant.is_write;
      expected.entry = grant.entry;
    end
    return expected;
  endfunction

  // ===========================================================================
  // Stimulus for one cycle
  // ===========================================================================
  function automatic bank_idx_t grant_bank(logic is_write, logic [ENTRY_IDX_W-1:0] index);
    return is_write ? wq_entry[index[WQ_IDX_W-1:0]].bank : rq_entry[index].bank;
  endfunction

  task automatic drive_cycle(bit allow_grants);
    col_grant_t col;
    row_grant_t row;
    slot_t      maint;
    bank_idx_t  col_bank;
    cmd_e       maint_kinds[5];

    maint_kinds = '{CMD_PREA, CMD_PRESB, CMD_REFAB, CMD_REFSB, CMD_RFMAB};

    // Queue contents move every cycle
    for (int i = 0; i < 4; i++) begin
      rq_entry[$urandom_range(0, RQ_DEPTH-1)] = random_entry();
      wq_entry[$urandom_range(0, WQ_DEPTH-1)] = random_entry();
    end

    col   = '0;
    row   = '0;
    maint = '0;
    if (allow_grants && ($urandom_range(0, 99) < col_pct)) begin
      col.valid = 1'b1;
      col.is_write = ($urandom_range(0, 99) < write_pct);
      col.auto_pre = 1'($urandom());
      col.entry = col.is_write ? ENTRY_IDX_W'($urandom_range(0, WQ_DEPTH - 1)) :
          ENTRY_IDX_W'($urandom_range(0, RQ_DEPTH - 1));
    end
    col_bank = grant_bank(col.is_write, col.entry);

    if (allow_grants && ($urandom_range(0, 99) < maint_pct)) begin
      maint.valid = 1'b1;
      maint.cmd   = maint_kinds[$urandom_range(0, 4)];
      maint.bg    = BG_W'($urandom());
      maint.ba    = BA_W'($urandom());
      maint.phase = ROW_PHASE;
      maint.row   = ROW_W'($urandom());
      maint.col   = COL_W'($urandom());
      // A column command of the same cycle goes to the other rank
      maint.rank  = col.valid ? ~col_bank[5] : RANK_W'($urandom());
    end else if (allow_grants && ($urandom_range(0, 99) < row_pct)) begin
      row.valid = 1'b1;
      row.is_act = 1'($urandom());
      row.is_write = 1'($urandom());
      row.entry = row.is_write ? ENTRY_IDX_W'($urandom_range(0, WQ_DEPTH - 1)) :
          ENTRY_IDX_W'($urandom_range(0, RQ_DEPTH - 1));
      if (col.valid && (grant_bank(row.is_write, row.entry) == col_bank)) begin
        row.valid = 1'b0;
      end
    end

    // Fields of invalid grants are left random on purpose
    if (!col.valid) begin
      col.entry = ENTRY_IDX_W'($urandom_range(0, WQ_DEPTH - 1));
    end

    col_grant = col;
    row_grant = row;
    maint_cmd = maint;

    exp_issued0_next = model_slot0(col);
    exp_issued1_next = model_slot1(row, maint);

    // Write data buffer answers the read of the previous cycle
    if (wdb_req_valid) begin
      wdb_rd_data = wdb_data[wdb_req_entry];
      wdb_rd_mask = wdb_mask[wdb_req_entry];
    end else begin
      wdb_rd_data = random_data();
      wdb_rd_mask = random_mask();
    end

    // PHY read data, one beat per enable plus stray beats where asked
    dfi_rddata_valid = 1'b0;
    dfi_rddata       = random_data();
    if (phy_beat.exists(cycle)) begin
      dfi_rddata_valid = 1'b1;
      phy_beat.delete(cycle);
    end else if ((inflight.size() == 0) && (phy_beat.num() == 0) && ($urandom_range(
            0, 999
        ) < extra_beat_pct)) begin
      dfi_rddata_valid = 1'b1;
    end
  endtask

  // ===========================================================================
  // Checks for one cycle
  // ===========================================================================
  task automatic check_cycle();
    int t_wr;
    int t_rd;

    t_wr = int'(timing.t_wrdata);
    t_rd = int'(timing.t_rddata_en);

    // Issued bus
    if (issued0 !== exp_issued0) begin
      fail($sformatf("slot 0 %h expected %h", issued0, exp_issued0));
    end
    if (issued1 !== exp_issued1) begin
      fail($sformatf("slot 1 %h expected %h", issued1, exp_issued1));
    end
    if ((cmd0 !== issued0.slot) || (cmd1 !== issued1.slot)) begin
      fail("command ports differ from the issued bus");
    end

    // Schedule data events of the commands on the bus now
    if (exp_issued0.slot.valid && is_write_cmd(exp_issued0.slot.cmd)) begin
      exp_wdb_rd[cycle+t_wr-1]   = int'(exp_issued0.entry);
      exp_launch[cycle+t_wr]     = int'(exp_issued0.entry);
      exp_launch_dom[cycle+t_wr] = int'(exp_issued0.slot.trace.domain);
    end
    if (exp_issued0.slot.valid && is_read_cmd(exp_issued0.slot.cmd)) begin
      exp_rddata_en[cycle+t_rd] = 1'b1;
    end

    // Write data buffer read
    if (exp_wdb_rd.exists(cycle)) begin
      if (!wdb_rd_valid || (int'(wdb_rd_entry) != exp_wdb_rd[cycle])) begin
        fail($sformatf(
             "buffer read %0b/%0d expected entry %0d", wdb_rd_valid, wdb_rd_entry, exp_wdb_rd[cycle]
             ));
      end
      exp_wdb_rd.delete(cycle);
    end else if (wdb_rd_valid) begin
      fail("unexpected write data buffer read");
    end

    // Write data launch and release
    if (exp_launch.exists(cycle)) begin
      int entry;
      entry = exp_launch[cycle];
      if (!dfi_wrdata_en) begin
        fail($sformatf("write data for entry %0d not launched", entry));
      end else if ((dfi_wrdata !== wdb_data[entry]) || (dfi_wrdata_mask !== wdb_mask[entry])) begin
        fail($sformatf("write data of entry %0d wrong", entry));
      end
      if (!wr_free_valid || (int'(wr_free_entry) != entry) ||
          (int'(wr_free_domain) != exp_launch_dom[cycle])) begin
        fail($sformatf(
             "release %0b/%0d/%0d expected %0d/%0d",
             wr_free_valid,
             wr_free_entry,
             wr_free_domain,
             entry,
             exp_launch_dom[cycle]
             ));
      end
      writes_done++;
      exp_launch.delete(cycle);
      exp_launch_dom.delete(cycle);
    end else begin
      if (dfi_wrdata_en || wr_free_valid) begin
        fail("unexpected write launch or release");
      end
      if ((dfi_wrdata !== '0) || (dfi_wrdata_mask !== '0)) begin
        fail("write data not zero between bursts");
      end
    end

    // Read enable, PHY answers after its latency
    if (exp_rddata_en.exists(cycle)) begin
      if (!dfi_rddata_en) begin
        fail("read enable missing");
      end
      phy_beat[cycle+phy_latency] = 1'b1;
      exp_rddata_en.delete(cycle);
    end else if (dfi_rddata_en) begin
      fail("unexpected read enable");
    end

    // Read data buffer write, one cycle after the beat
    if (exp_rdb_valid) begin
      if (!rdb_wr_valid || (int'(rdb_wr_entry) != exp_rdb_entry) ||
          (rdb_wr_data !== exp_rdb_data)) begin
        fail($sformatf(
             "read data write %0b/%0d expected entry %0d", rdb_wr_valid, rdb_wr_entry, exp_rdb_entry
             ));
      end
      reads_done++;
    end else if (rdb_wr_valid) begin
      fail("unexpected read data write");
    end
    if (rd_unexpected !== exp_unexpected) begin
      fail($sformatf("rd_unexpected %0b expected %0b", rd_unexpected, exp_unexpected));
    end
    if (exp_unexpected) begin
      unexpected_done++;
    end

    // Pair the beat of this cycle for the next check. A read on the bus in
    // the same cycle joins the in-flight list only after the beat.
    wdb_req_valid  = wdb_rd_valid;
    wdb_req_entry  = int'(wdb_rd_entry);
    exp_rdb_valid  = 1'b0;
    exp_unexpected = 1'b0;
    if (dfi_rddata_valid) begin
      if (inflight.size() > 0) begin
        exp_rdb_valid = 1'b1;
        exp_rdb_entry = inflight.pop_front();
        exp_rdb_data  = dfi_rddata;
      end else begin
        exp_unexpected = 1'b1;
      end
    end
    if (exp_issued0.slot.valid && is_read_cmd(exp_issued0.slot.cmd)) begin
      inflight.push_back(int'(exp_issued0.entry));
    end

    exp_issued0 = exp_issued0_next;
    exp_issued1 = exp_issued1_next;
  endtask

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  task automatic run_cycles(int count, bit allow_grants);
    repeat (count) begin
      @(negedge clk);
      drive_cycle(allow_grants);
      @(posedge clk);
      check_cycle();
      cycle++;
    end
  endtask

  task automatic drain();
    run_cycles(40, 1'b0);
    if ((inflight.size() != 0) || (exp_launch.num() != 0) || (phy_beat.num() != 0)) begin
      fail("traffic left after drain");
    end
  endtask

  task automatic reset_dut();
    rst_n            = 1'b0;
    col_grant        = '0;
    row_grant        = '0;
    maint_cmd        = '0;
    dfi_rddata_valid = 1'b0;
    dfi_rddata       = '0;
    wdb_rd_data      = '0;
    wdb_rd_mask      = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n          = 1'b1;

    // Every valid must already be low in the first cycle after reset
    if (rdb_wr_valid || wr_free_valid || wdb_rd_valid || dfi_wrdata_en || dfi_rddata_en ||
        rd_unexpected) begin
      fail("a valid output is high in the first cycle after reset");
    end
    exp_issued0    = '0;
    exp_issued1    = '0;
    exp_rdb_valid  = 1'b0;
    exp_unexpected = 1'b0;
    wdb_req_valid  = 1'b0;
    inflight.delete();
    exp_wdb_rd.delete();
    exp_launch.delete();
    exp_launch_dom.delete();
    exp_rddata_en.delete();
    phy_beat.delete();
  endtask

  task automatic set_knobs(int col, int row, int maint, int write, int extra);
    col_pct        = col;
    row_pct        = row;
    maint_pct      = maint;
    write_pct      = write;
    extra_beat_pct = extra;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_grants();
    set_knobs(70, 70, 0, 50, 0);
    run_cycles(5000, 1'b1);
    drain();
  endtask

  task automatic test_maint();
    set_knobs(60, 40, 30, 50, 0);
    run_cycles(5000, 1'b1);
    drain();
  endtask

  task automatic test_wr_launch();
    set_knobs(50, 0, 0, 100, 0);
    for (int t = 2; t <= 15; t++) begin
      timing.t_wrdata = 4'(t);
      col_pct         = (t % 2 == 0) ? 100 : 40;
      run_cycles(400, 1'b1);
      drain();
    end
    if (writes_done < 2000) begin
      fail($sformatf("only %0d writes launched", writes_done));
    end
  endtask

  task automatic test_rd_capture();
    set_knobs(50, 0, 0, 0, 0);
    for (int t = 1; t <= 15; t++) begin
      timing.t_rddata_en = 4'(t);
      phy_latency        = 1 + (t % 4);
      col_pct            = (t % 2 == 0) ? 100 : 40;
      run_cycles(400, 1'b1);
      drain();
    end
    if (reads_done < 2000) begin
      fail($sformatf("only %0d reads captured", reads_done));
    end
  endtask

  task automatic test_rd_unexpected();
    set_knobs(0, 0, 0, 0, 200);
    run_cycles(200, 1'b1);
    set_knobs(40, 0, 0, 0, 0);
    run_cycles(500, 1'b1);
    drain();
    set_knobs(30, 0, 0, 0, 100);
    run_cycles(2000, 1'b1);
    drain();
    if ((unexpected_done < 20) || (reads_done < 200)) begin
      fail($sformatf("%0d stray beats, %0d reads", unexpected_done, reads_done));
    end
  endtask

  task automatic test_mixed();
    timing.t_wrdata    = 4'($urandom_range(2, 15));
    timing.t_rddata_en = 4'($urandom_range(1, 15));
    phy_latency        = $urandom_range(1, 6);
    set_knobs(80, 60, 10, 40, 5);
    run_cycles(20000, 1'b1);
    drain();
  endtask

  initial begin
    errors          = 0;
    cycle           = 0;
    reads_done      = 0;
    writes_done     = 0;
    unexpected_done = 0;
    phy_latency     = 2;
    timing          = TIMING_RESET;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_entry[i] = random_entry();
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_entry[i] = random_entry();
      wdb_data[i] = random_data();
      wdb_mask[i] = random_mask();
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "mixed";
    end

    reset_dut();
    case (test_name)
      "grants":        test_grants();
      "maint":         test_maint();
      "wr_launch":     test_wr_launch();
      "rd_capture":    test_rd_capture();
      "rd_unexpected": test_rd_unexpected();
      "mixed":         test_mixed();
      default:         fail($sformatf("unknown test %s", test_name));
    endcase

    report();
    $finish;
  end

endmodule
