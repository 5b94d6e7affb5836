// =============================================================================
// tb_fv_sched.sv : random simulation of the scheduler harness
// =============================================================================

module tb_fv_sched;
  import hz_pkg::*;

  localparam int RUN_CYCLES = 4000;
  localparam int RESET_CYCLES = 4;

  logic                 clk;
  logic                 rst_n;
  logic                 rq_alloc;
  logic [          1:0] rq_alloc_slot;
  logic                 wq_alloc;
  logic                 wq_alloc_slot;
  logic [          1:0] new_bank;
  logic                 new_row;
  logic                 new_domain;
  logic                 new_same_block;
  logic [          2:0] rq_throttle;
  logic [          2:0] rq_free;
  logic [          1:0] wq_throttle;
  logic [          1:0] wq_urgent;
  logic [          1:0] wq_free;
  logic [          3:0] ready_act;
  logic [          3:0] ready_pre;
  logic [          3:0] ready_rd;
  logic [          3:0] ready_wr;
  logic                 act_stop;
  logic [NUM_RANKS-1:0] act_block;
  logic [NUM_RANKS-1:0] col_block;
  logic [          3:0] bank_block;
  logic                 maint_reserve;
  logic                 interval_start;
  logic [          1:0] wr_dom_at_cap;

  hz_fv_sched u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rq_alloc      (rq_alloc),
      .i_rq_alloc_slot (rq_alloc_slot),
      .i_wq_alloc      (wq_alloc),
      .i_wq_alloc_slot (wq_alloc_slot),
      .i_new_bank      (new_bank),
      .i_new_row       (new_row),
      .i_new_domain    (new_domain),
      .i_new_same_block(new_same_block),
      .i_rq_throttle   (rq_throttle),
      .i_rq_free       (rq_free),
      .i_wq_throttle   (wq_throttle),
      .i_wq_urgent     (wq_urgent),
      .i_wq_free       (wq_free),
      .i_ready_act     (ready_act),
      .i_ready_pre     (ready_pre),
      .i_ready_rd      (ready_rd),
      .i_ready_wr      (ready_wr),
      .i_act_stop      (act_stop),
      .i_act_block     (act_block),
      .i_col_block     (col_block),
      .i_bank_block    (bank_block),
      .i_maint_reserve (maint_reserve),
      .i_interval_start(interval_start),
      .i_wr_dom_at_cap (wr_dom_at_cap)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Readiness and blocks are mostly in the serving state, so that long waits
  // of a ready entry are exercised.
  function automatic logic [3:0] mostly(int percent);
    logic [3:0] value;
    for (int i = 0; i < 4; i++) begin
      value[i] = ($urandom_range(0, 99) < percent);
    end
    return value;
  endfunction

  int   runs;
  int   run;
  int   wait_max;
  logic calm;

  // Longest cooperative wait, for the bound of the proof
  always @(posedge clk) begin
    for (int s = 0; s < 5; s++) begin
      if (rst_n && int'(u_harness.wait_r[s]) > wait_max) begin
        wait_max = int'(u_harness.wait_r[s]);
      end
    end
  end

  initial begin
    if (!$value$plusargs("RUNS=%d", runs)) begin
      runs = 20;
    end
    wait_max = 0;
    for (run = 0; run < runs; run++) begin
      rst_n = 1'b0;
      repeat (RESET_CYCLES) @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < RUN_CYCLES; c++) begin
        // Odd runs alternate long cooperative stretches with random ones
        calm           = (run % 2 == 1) && ((c % 250) < 200);
        rq_alloc       = 1'($urandom_range(0, 1));
        rq_alloc_slot  = 2'($urandom_range(0, 2));
        wq_alloc       = ($urandom_range(0, 3) == 0);
        wq_alloc_slot  = 1'($urandom_range(0, 1));
        new_bank       = 2'($urandom_range(0, 3));
        new_row        = 1'($urandom_range(0, 1));
        new_domain     = 1'($urandom_range(0, 1));
        new_same_block = 1'($urandom_range(0, 1));
        rq_throttle    = 3'(mostly(5));
        rq_free        = 3'(mostly(30));
        wq_throttle    = 2'(mostly(5));
        wq_urgent      = 2'(mostly(10));
        wq_free        = 2'(mostly(30));
        ready_act      = mostly(90);
        ready_pre      = mostly(90);
        ready_rd       = mostly(90);
        ready_wr       = mostly(90);
        act_stop       = ($urandom_range(0, 99) < 3);
        act_block      = 2'(mostly(3));
        col_block      = 2'(mostly(3));
        bank_block     = mostly(3);
        maint_reserve  = ($urandom_range(0, 99) < 3);
        interval_start = ($urandom_range(0, 99) == 0);
        wr_dom_at_cap  = 2'(mostly(5));
        if (calm) begin
          rq_throttle   = '0;
          wq_throttle   = '0;
          ready_act     = '1;
          ready_pre     = '1;
          ready_rd      = '1;
          ready_wr      = '1;
          act_stop      = 1'b0;
          act_block     = '0;
          col_block     = '0;
          bank_block    = '0;
          maint_reserve = 1'b0;
        end
        @(negedge clk);
      end
    end
    $display("sim_sched: longest cooperative wait %0d cycles", wait_max);
    $display("PASS sim_sched");
    $finish;
  end

endmodule
