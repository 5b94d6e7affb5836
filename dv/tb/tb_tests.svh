// =============================================================================
// tb_tests.svh : top-level tests and their common steps
// =============================================================================

// =============================================================================
// Test state
// =============================================================================
longint signed watchdog_limit;
int unsigned test_errors;
string test_messages[$];
bit test_done;
longint signed enable_cycle;
string test_phase;

// The interval grid counts from the first cycle in which ENABLE reads 1,
// which is the cycle after the access phase of the CTRL write
localparam int GRID_OFFSET = 1;

// Register values written by dut_setup
bit cfg_refresh;
bit cfg_same_bank;
logic [2:0] cfg_ref_postpone;
logic [2:0] cfg_ref_pullin;
bit cfg_periodic;
logic [31:0] cfg_sched;
logic [31:0] cfg_rdidle;
logic [31:0] cfg_abo;
logic [31:0] cfg_prd_period;
logic [31:0] cfg_prd_cfg;
bit counter_check;
bit cfg_dom_enable[NUM_DOMAINS];
logic [7:0] cfg_weight[NUM_DOMAINS];
logic [6:0] cfg_rd_cap[NUM_DOMAINS];
logic [5:0] cfg_wr_cap[NUM_DOMAINS];
logic [7:0] cfg_budget[NUM_DOMAINS];
logic [15:0] cfg_starve[NUM_DOMAINS];
timing_cfg_t cfg_timing;

// The DRAM model and the monitor bound the first RFMab at the register values
function automatic void alert_bound_setup();
  u_dram.set_alert_bound(int'(cfg_abo[5:0]), cfg_same_bank);
  mon.set_alert_bound(cfg_timing, int'(cfg_abo[5:0]), cfg_same_bank);
endfunction

function automatic void env_init();
  watchdog_limit = 400000;
  test_errors    = 0;
  test_done      = 0;
  enable_cycle   = 0;
  test_phase     = "start";
  cfg_refresh    = 0;
  cfg_same_bank  = 0;
  cfg_ref_postpone = 3'd4;
  cfg_ref_pullin = 3'd4;
  cfg_periodic   = 0;
  cfg_sched      = 32'h0004_0818;
  cfg_rdidle     = 32'h40;
  cfg_abo        = 32'h0008_0010;
  cfg_prd_period = 32'h2AA;
  cfg_prd_cfg    = 32'h0520;
  counter_check  = 1;
  cfg_timing     = TIMING_RESET;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    cfg_dom_enable[d] = DOM_CFG_RESET.enable;
    cfg_weight[d]     = DOM_CFG_RESET.weight;
    cfg_rd_cap[d]     = DOM_CFG_RESET.rd_cap;
    cfg_wr_cap[d]     = DOM_CFG_RESET.wr_cap;
    cfg_budget[d]     = DOM_CFG_RESET.budget;
    cfg_starve[d]     = DOM_CFG_RESET.starve;
  end
  alert_bound_setup();
endfunction

function automatic void test_error(string text);
  test_errors++;
  if (test_messages.size() < 16) test_messages.push_back($sformatf("cycle %0d: %s", cycle, text));
  if (test_errors <= 16) $display("[test] cycle %0d: %s", cycle, text);
endfunction

function automatic void check(bit condition, string text);
  if (!condition) test_error(text);
endfunction

// =============================================================================
// Verdict
// =============================================================================
function automatic void print_summary();
  $display("summary: %0d reads (%0d beats, %0d error beats, %0d older-version hits), %0d writes",
           model.reads_done, model.read_beats, model.error_beats, model.stale_reads,
           model.writes_done);
  $display("summary: RD %0d WR %0d, REF r0 %0d r1 %0d, RFM r0 %0d r1 %0d, ALERT episodes %0d",
           model.rd_cols, model.wr_cols, mon.ref_count[0], mon.ref_count[1], mon.rfm_count[0],
           mon.rfm_count[1], mon.episodes);
  $display(
      "summary: domain status held back %0d picks, %0d AR and %0d AW taken after their bit rose",
      fabric.full_holds, fabric.ar_window_takes, fabric.aw_window_takes);
  if (mon.alert_unbounded != 0) begin
    $display("summary: %0d ALERT falls unchecked, timing outside the range of the bound",
             mon.alert_unbounded);
  end
  u_dram.report();
endfunction

function automatic void test_finish(string reason = "");
  string verdict;
  int unsigned further;
  if (test_done) return;
  test_done = 1;

  // The verdict line names one error and counts the others, so that a known
  // issue never excuses a second failure of its run
  further = model.errors + mon.errors + u_dram.error_count() + test_errors + fabric.errors;
  if (reason == "" && model.errors != 0) begin
    reason = model.messages[0];
    further--;
  end
  if (reason == "" && mon.errors != 0) begin
    reason = mon.messages[0];
    further--;
  end
  if (reason == "" && u_dram.error_count() != 0) begin
    reason = $sformatf("tb_dram reports %0d rule violations", u_dram.error_count());
    further -= u_dram.error_count();
  end
  if (reason == "" && test_errors != 0) begin
    reason = test_messages[0];
    further--;
  end
  if (reason == "" && fabric.errors != 0) begin
    reason = fabric.messages[0];
    further--;
  end
  if (further != 0) reason = $sformatf("%s (further errors: %0d)", reason, further);
  print_summary();
  if (reason == "") $display("PASS %s", test_name);
  else $display("FAIL %s seed=%0d %s", test_name, seed, reason);
  $finish;
endfunction

// =============================================================================
// Common steps
// =============================================================================
task automatic clocks(int unsigned count);
  repeat (count) @(posedge clk);
endtask

task automatic power_on();
  rst_n <= 1'b0;
  clocks(8);
  rst_n <= 1'b1;
  clocks(1);
endtask

task automatic csr_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  bit slverr;
  apb_write(addr, data, slverr);
  if (slverr) test_error($sformatf("APB write %h = %h: expected OKAY, seen PSLVERR", addr, data));
endtask

task automatic csr_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
  bit slverr;
  apb_read(addr, data, slverr);
  if (slverr) test_error($sformatf("APB read %h: expected OKAY, seen PSLVERR", addr));
endtask

task automatic csr_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected,
                          logic [31:0] mask = '1);
  logic [31:0] data;
  csr_read(addr, data);
  if ((data & mask) != (expected & mask)) begin
    test_error($sformatf("APB read %h: expected %h, seen %h", addr, expected & mask, data & mask));
  end
endtask

function automatic logic [APB_ADDR_W-1:0] dom_reg(int unsigned domain, int unsigned offset);
  return REG_DOM_BASE + APB_ADDR_W'(domain) * REG_DOM_STRIDE + APB_ADDR_W'(offset);
endfunction

// Timing register i as a word, in the field order of timing_cfg_t
function automatic logic [31:0] timing_word(timing_cfg_t t, int unsigned index);
  logic [TIM_W-1:0] fields[26];
  fields = '{t.t_rcd, t.t_rp, t.t_ras, t.t_rc, t.t_cl, t.t_cwl, t.t_rrd_s, t.t_rrd_l, t.t_faw,
             t.t_ccd_s, t.t_ccd_l, t.t_ccd_l_wr, t.t_wr, t.t_rtp, t.t_rtw, t.t_wtr_s, t.t_wtr_l,
             t.t_rtrs, t.t_rdrd_dr, t.t_wrwr_dr, t.t_rdwr_dr, t.t_wrrd_dr, t.t_rfc1, t.t_rfcsb,
             t.t_rrefd, t.t_rfm};
  if (index < 26) return 32'(fields[index]);
  if (index == 26) return 32'(t.t_refi);
  if (index == 27) return 32'(t.t_wrdata);
  return 32'(t.t_rddata_en);
endfunction

function automatic logic [31:0] ref_word();
  return {21'd0, cfg_ref_pullin, 1'b0, cfg_ref_postpone, 3'd0, cfg_same_bank};
endfunction

// Write the shadow registers of one domain and note them in cfg_*
task automatic dom_shadow_write(int unsigned domain, bit enable, int unsigned weight,
                                int unsigned rd_cap, int unsigned wr_cap, int unsigned budget,
                                int unsigned starve);
  cfg_dom_enable[domain] = enable;
  cfg_weight[domain]     = 8'(weight);
  cfg_rd_cap[domain]     = 7'(rd_cap);
  cfg_wr_cap[domain]     = 6'(wr_cap);
  cfg_budget[domain]     = 8'(budget);
  cfg_starve[domain]     = 16'(starve);
  csr_write(dom_reg(domain, 'h0), {16'd0, cfg_weight[domain], 7'd0, cfg_dom_enable[domain]});
  csr_write(dom_reg(domain, 'h4), {18'd0, cfg_wr_cap[domain], 1'b0, cfg_rd_cap[domain]});
  csr_write(dom_reg(domain, 'h8), {24'd0, cfg_budget[domain]});
  csr_write(dom_reg(domain, 'hC), {16'd0, cfg_starve[domain]});
endtask

// Live settings that the model and the fabric follow, taken from cfg_*
function automatic void take_live_config(longint signed at);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    model.domain_enabled[d] = cfg_dom_enable[d];
    model.wr_cap[d]         = cfg_wr_cap[d];
    model.set_budget(d, cfg_budget[d], at);
    fabric.dom_enabled[d]   = cfg_dom_enable[d];
    fabric.wr_cap[d]        = cfg_wr_cap[d];
    fabric.stream_cap[d]    = cfg_wr_cap[d];
  end
  model.periodic = cfg_periodic;
endfunction

// Write APPLY and wait until it reads 0. While ENABLE is set the copy is at
// the next interval boundary, predicted from the grid. Until then the fabric
// expects AW acceptance only under the smaller write cap, and a stream only
// past the larger one.
task automatic apply_body(output longint signed apply_cycle, input bit enabled);
  logic [31:0] data;
  longint signed written;
  int unsigned wr_cap_low[NUM_DOMAINS];
  csr_write(REG_APPLY, 32'd1);
  written = apb_access_cycle;
  apply_cycle = enabled ? model.boundary_after(written) : written + 1;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    wr_cap_low[d] = (cfg_wr_cap[d] < fabric.wr_cap[d]) ? cfg_wr_cap[d] : fabric.wr_cap[d];
    fabric.wr_cap[d] = wr_cap_low[d];
    if (cfg_wr_cap[d] > fabric.stream_cap[d]) fabric.stream_cap[d] = cfg_wr_cap[d];
  end
  if (enabled) begin
    for (int d = 0; d < NUM_DOMAINS; d++) model.set_budget(d, cfg_budget[d], apply_cycle);
  end
  do begin
    csr_read(REG_APPLY, data);
    if (enabled && cycle > apply_cycle + 64) begin
      test_error($sformatf("APPLY still reads 1 %0d cycles after the boundary in cycle %0d",
                           cycle - apply_cycle, apply_cycle));
      break;
    end
  end while (data[0] && (enabled || cycle < written + 64));
  check(!data[0], "APPLY still pending 64 cycles after a write with ENABLE clear");
  while (cycle < apply_cycle + 3) @(posedge clk);
  take_live_config(apply_cycle);
endtask

// Program the configuration held in cfg_*, apply it and enable scheduling
task automatic dut_setup_body();
  longint signed applied;

  test_phase = "register setup";
  csr_expect(REG_ID, ID_VALUE);

  for (int i = 0; i < NUM_TIMING_REGS; i++) begin
    if (timing_word(cfg_timing, i) != timing_word(TIMING_RESET, i)) begin
      csr_write(REG_TIMING_BASE + APB_ADDR_W'(4 * i), timing_word(cfg_timing, i));
    end
  end
  csr_write(REG_SCHED, cfg_sched);
  csr_write(REG_RDIDLE, cfg_rdidle);
  csr_write(REG_ABO, cfg_abo);
  csr_write(REG_REF, ref_word());
  csr_write(REG_PRD_PERIOD, cfg_prd_period);
  csr_write(REG_PRD_CFG, cfg_prd_cfg);
  csr_write(REG_MODE, {31'd0, cfg_periodic});

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    dom_shadow_write(d, cfg_dom_enable[d], cfg_weight[d], cfg_rd_cap[d], cfg_wr_cap[d],
                     cfg_budget[d], cfg_starve[d]);
  end
  apply_body(applied, 0);

  model.stop_bound = cfg_abo[5:0];
  model.abo_settle = cfg_abo[23:16];
  model.rfm_cycles = (int'(cfg_timing.t_rfm) + 7) / 8;
  model.rfm_count = (cfg_abo[9:8] == 2'd0) ? 1 : (cfg_abo[9:8] == 2'd1) ? 2 : 4;
  u_dram.set_timing(cfg_timing);
  alert_bound_setup();
  u_dram.set_refresh_check(cfg_refresh, cfg_ref_postpone, cfg_ref_pullin, cfg_same_bank);
  csr_write(REG_CTRL, {30'd0, cfg_refresh, 1'b1});
  enable_cycle = apb_access_cycle;
  model.start_grid(enable_cycle + GRID_OFFSET, cfg_timing.t_refi);
endtask

// Wait until every master is drained and every response has been checked
task automatic wait_quiet(longint signed limit = 200000);
  longint signed start;
  start = cycle;
  test_phase = "waiting for responses";
  while (!(fabric.idle() && model.outstanding() == 0)) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      test_finish($sformatf(
                  "cycle %0d: timeout after %0d cycles, %0d responses outstanding",
                  cycle,
                  limit,
                  model.outstanding()
                  ));
    end
  end
  clocks(2);
endtask

// Hold reset for length cycles; the caller releases it
task automatic controller_reset(int unsigned length);
  rst_n <= 1'b0;
  fabric.flush_req = 1;
  clocks(length);
endtask

function automatic tb_traffic domain_traffic(int unsigned domain);
  tb_traffic t;
  t = new();
  t.base = make_addr(0, 0, 0, 64 * domain, 0);
  t.id_base = domain * 4;
  t.id_count = 4;
  return t;
endfunction

// =============================================================================
// Call servers
// =============================================================================
// The simulator expands a task at every call site, so the APB access and the
// longer common steps each run in one process that callers hand requests to.
// A request made at a clock edge is served in the same time step.
bit                    apb_call_busy;
bit                    apb_call_write;
logic [APB_ADDR_W-1:0] apb_call_addr;
logic [31:0]           apb_call_wdata;
logic [3:0]            apb_call_strb;
logic [31:0]           apb_call_rdata;
bit                    apb_call_err;

initial begin
  apb_call_busy = 0;
  forever begin
    wait (apb_call_busy);
    u_apb.access(apb_call_write, apb_call_addr, apb_call_wdata, apb_call_rdata, apb_call_err,
                 apb_call_strb);
    apb_call_busy = 0;
  end
end

task automatic apb_call(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                        output logic [31:0] rdata, output bit slverr, input logic [3:0] strb = 4'hF);
  wait (!apb_call_busy);
  apb_call_write = write;
  apb_call_addr  = addr;
  apb_call_wdata = wdata;
  apb_call_strb  = strb;
  apb_call_busy  = 1;
  wait (!apb_call_busy);
  rdata  = apb_call_rdata;
  slverr = apb_call_err;
endtask

task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, output bit slverr,
                         input logic [3:0] strb = 4'hF);
  logic [31:0] unused;
  apb_call(1, addr, data, unused, slverr, strb);
endtask

task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                        output bit slverr);
  apb_call(0, addr, '0, data, slverr);
endtask

typedef enum int {
  SVC_NONE,
  SVC_SETUP,
  SVC_APPLY,
  SVC_COUNTERS
} service_e;

service_e      svc_request;
bit            svc_enabled;
longint signed svc_result;

initial begin
  svc_request = SVC_NONE;
  forever begin
    wait (svc_request != SVC_NONE);
    case (svc_request)
      SVC_SETUP:    dut_setup_body();
      SVC_APPLY:    apply_body(svc_result, svc_enabled);
      SVC_COUNTERS: check_counters_body();
      default: ;
    endcase
    svc_request = SVC_NONE;
  end
end

task automatic service(service_e request);
  wait (svc_request == SVC_NONE);
  svc_request = request;
  wait (svc_request == SVC_NONE);
endtask

task automatic dut_setup();
  service(SVC_SETUP);
endtask

task automatic apply_and_wait(output longint signed apply_cycle, input bit enabled = 1);
  svc_enabled = enabled;
  service(SVC_APPLY);
  apply_cycle = svc_result;
endtask

task automatic check_counters();
  service(SVC_COUNTERS);
endtask

// =============================================================================
// Counters
// =============================================================================
localparam int CNT_ACT = 0;
localparam int CNT_ALERT = 1;
localparam int CNT_STALL = 2;
localparam int CNT_RFM = 3;
localparam int CNT_BYTES = 4;
localparam int GCNT_PRD_RFM = 0;
localparam int GCNT_REF = 1;
localparam int GCNT_EPISODE = 2;

function automatic logic [APB_ADDR_W-1:0] cnt_reg(int unsigned domain, int unsigned kind);
  return REG_CNT_BASE + APB_ADDR_W'(domain) * REG_CNT_STRIDE + APB_ADDR_W'(8 * kind);
endfunction

function automatic logic [APB_ADDR_W-1:0] gcnt_reg(int unsigned kind);
  return REG_GCNT_BASE + APB_ADDR_W'(8 * kind);
endfunction

// Low word then high word; setup is the cycle that decided the low word
task automatic counter_read(logic [APB_ADDR_W-1:0] addr, output longint unsigned value,
                            output longint signed setup);
  logic [31:0] low;
  logic [31:0] high;
  csr_read(addr, low);
  setup = apb_setup_cycle;
  csr_read(addr + 4, high);
  value = {high, low};
endtask

// Clear by a write to either word, and tell the model
task automatic counter_clear(int unsigned domain, int unsigned kind, bit high_word = 0);
  logic [APB_ADDR_W-1:0] addr;
  addr = (domain < NUM_DOMAINS) ? cnt_reg(domain, kind) : gcnt_reg(kind);
  csr_write(addr + (high_word ? 4 : 0), 32'hFFFF_FFFF);
  model.cleared_at[domain][kind] = apb_access_cycle;
  if (domain < NUM_DOMAINS) begin
    case (kind)
      CNT_ACT:   model.cnt_act[domain].clear(apb_access_cycle);
      CNT_ALERT: model.cnt_alert[domain].clear(apb_access_cycle);
      CNT_RFM:   model.cnt_rfm[domain].clear(apb_access_cycle);
      CNT_BYTES: model.cnt_bytes[domain].clear(apb_access_cycle);
      default:   ;
    endcase
  end else begin
    case (kind)
      GCNT_PRD_RFM: model.cnt_prd_rfm.clear(apb_access_cycle);
      GCNT_REF:     model.cnt_ref.clear(apb_access_cycle);
      GCNT_EPISODE: model.cnt_episode.clear(apb_access_cycle);
      default:      ;
    endcase
  end
endtask

function automatic void check_exact(string name, longint unsigned seen, longint unsigned expected);
  if (seen != expected) begin
    test_error($sformatf("counter %s: expected %0d, seen %0d", name, expected, seen));
  end
endfunction

// Read every counter and compare with the model. Each value is exact at the
// setup cycle of its low-word read. RFM and PRD_RFM are left out where a test
// cannot tell demand RFMs from periodic ones across a mode change.
task automatic check_counters_body();
  longint unsigned value;
  longint signed setup;
  int errors_before;

  if (!counter_check || !rst_n) return;
  test_phase = "counter check";
  errors_before = test_errors;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    counter_read(cnt_reg(d, CNT_ACT), value, setup);
    check_exact($sformatf("ACT[%0d]", d), value, model.cnt_act[d].value(setup));
    counter_read(cnt_reg(d, CNT_BYTES), value, setup);
    check_exact($sformatf("BYTES[%0d]", d), value, model.cnt_bytes[d].value(setup));
    counter_read(cnt_reg(d, CNT_ALERT), value, setup);
    check_exact($sformatf("ALERT[%0d]", d), value, model.cnt_alert[d].value(setup));
    counter_read(cnt_reg(d, CNT_RFM), value, setup);
    if (!model.rfm_class_unsure) begin
      check_exact($sformatf("RFM[%0d]", d), value, model.cnt_rfm[d].value(setup));
    end
    counter_read(cnt_reg(d, CNT_STALL), value, setup);
    check_exact($sformatf("STALL[%0d]", d), value, model.stall_value(d, setup));
  end
  counter_read(gcnt_reg(GCNT_REF), value, setup);
  check_exact("REF", value, model.cnt_ref.value(setup));
  counter_read(gcnt_reg(GCNT_PRD_RFM), value, setup);
  if (!model.rfm_class_unsure) check_exact("PRD_RFM", value, model.cnt_prd_rfm.value(setup));
  counter_read(gcnt_reg(GCNT_EPISODE), value, setup);
  check_exact("EPISODE", value, model.cnt_episode.value(setup));
  if ((test_errors != errors_before || $test$plusargs("EPISODES")) && model.episodes.size() != 0) begin
    model.dump_episodes();
  end
  $display("counters: %0d episodes, every counter compared exactly%s", model.episodes.size(),
           model.rfm_class_unsure ? " but RFM and PRD_RFM" : "");
endtask

// =============================================================================
// Helpers for tests
// =============================================================================
// Bytes served per domain over the next window, from the command trace
task automatic measure_bytes(int unsigned window, output longint unsigned bytes[NUM_DOMAINS]);
  longint unsigned start[NUM_DOMAINS];
  for (int d = 0; d < NUM_DOMAINS; d++) start[d] = model.bytes_served[d];
  clocks(window);
  for (int d = 0; d < NUM_DOMAINS; d++) bytes[d] = model.bytes_served[d] - start[d];
endtask

// Next interval boundary after the current cycle
function automatic longint signed next_boundary();
  return model.boundary_after(cycle);
endfunction

// Wait until the posedge of cycle target
task automatic wait_cycle(longint signed target);
  while (cycle < target) @(posedge clk);
endtask

// =============================================================================
// single_rw: one read and one write
// =============================================================================
task automatic t_single_rw();
  tb_axi_master m0;
  tb_axi_master m3;
  addr_t a0;
  addr_t a1;

  power_on();
  dut_setup();
  m0 = fabric.master[0];
  m3 = fabric.master[3];
  a0 = make_addr(0, 1, 2, 5, 3);
  a1 = make_addr(1, 6, 1, 9, 40);

  m0.add(0, a0, 1, 6, BURST_INCR, 1);
  wait_quiet();
  m0.add(1, a0, 1, 6, BURST_INCR, 1);
  wait_quiet();
  m0.add(0, a0, 1, 6, BURST_INCR, 1);
  wait_quiet();
  check(model.rd_cols == 2 && model.wr_cols == 1, $sformatf(
        "column commands: expected RD 2 WR 1, seen RD %0d WR %0d", model.rd_cols, model.wr_cols));

  m3.add(1, a1 + 12, 1, 2, BURST_INCR, 7, 0, 0, 0);
  wait_quiet();
  m3.add(0, a1, 1, 6, BURST_INCR, 7);
  m3.add(0, a1 + 12, 1, 2, BURST_INCR, 7);
  wait_quiet();
  check(model.bytes_served[0] == 3 * BLOCK_BYTES && model.bytes_served[3] == 3 * BLOCK_BYTES,
        $sformatf(
        "bytes served: expected d0 192 d3 192, seen d0 %0d d3 %0d",
        model.bytes_served[0],
        model.bytes_served[3]
        ));
endtask

// =============================================================================
// bursts: every burst type, length and size
// =============================================================================
task automatic t_bursts();
  tb_rng       rng;
  tb_axi_burst writes [$];
  int unsigned page;
  int unsigned lengths[7] [$];
  addr_t       base;

  rng = new(seed + 11);
  lengths[6] = '{1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 32, 33, 63, 64};
  lengths[5] = '{1, 2, 3, 8, 16, 31, 64, 127, 128};
  lengths[4] = '{1, 2, 3, 5, 16, 17, 64, 65, 127, 128, 129, 255, 256};
  lengths[3] = '{1, 2, 3, 4, 7, 16, 17, 33};
  lengths[2] = '{1, 2, 3, 4, 7, 16, 17, 33, 256};
  lengths[1] = '{1, 2, 3, 4, 7, 16, 17, 33};
  lengths[0] = '{1, 2, 3, 4, 7, 16, 17, 33};
  base = make_addr(0, 0, 0, 200, 0);
  page = 0;

  power_on();
  dut_setup();
  fabric.set_backpressure(10, 80);

  for (int size = 0; size <= 6; size++) begin
    int unsigned nbytes;
    nbytes = 1 << size;
    foreach (lengths[size][i]) begin
      int unsigned beats;
      int unsigned span;
      int unsigned offset;
      beats  = lengths[size][i];
      span   = beats * nbytes;
      offset = rng.range(0, PAGE_BYTES - span) & ~(nbytes - 1);
      if (rng.chance(30) && offset + span < PAGE_BYTES) offset += rng.range(0, nbytes - 1);
      writes.push_back(fabric.master[page%4].make(
                       1,
                       base + addr_t'(page * PAGE_BYTES + offset),
                       beats,
                       size,
                       BURST_INCR,
                       (page % 4) * 4 + rng.range(
                           0, 3
                       ),
                       rng.range(
                           0, 2
                       ),
                       0,
                       25
                       ));
      page++;
    end
    for (int wrap = 2; wrap <= 16; wrap = wrap * 2) begin
      int unsigned offset;
      offset = rng.range(0, PAGE_BYTES - 1) & ~(nbytes - 1);
      writes.push_back(fabric.master[page%4].make(
                       1,
                       base + addr_t'(page * PAGE_BYTES + offset),
                       wrap,
                       size,
                       BURST_WRAP,
                       (page % 4) * 4 + rng.range(
                           0, 3
                       ),
                       rng.range(
                           0, 2
                       ),
                       0,
                       25
                       ));
      page++;
    end
    foreach (lengths[0][i]) begin
      int unsigned offset;
      if (lengths[0][i] > 16) continue;
      offset = rng.range(0, PAGE_BYTES - nbytes);
      writes.push_back(fabric.master[page%4].make(
                       1,
                       base + addr_t'(page * PAGE_BYTES + offset),
                       lengths[0][i],
                       size,
                       BURST_FIXED,
                       (page % 4) * 4 + rng.range(
                           0, 3
                       ),
                       rng.range(
                           0, 2
                       ),
                       0,
                       25
                       ));
      page++;
    end
  end

  foreach (writes[i]) fabric.master[writes[i].domain].push(writes[i]);
  wait_quiet();

  // Read every burst back with the same shape, then with full-width reads of its blocks
  foreach (writes[i]) begin
    tb_axi_burst w;
    w = writes[i];
    fabric.master[w.domain].add(0, w.addr, w.beats(), w.size, w.burst, w.id, rng.range(0, 2));
  end
  wait_quiet();
  foreach (writes[i]) begin
    tb_axi_burst w;
    addr_t first;
    addr_t last;
    int unsigned blocks;
    w = writes[i];
    first = {w.addr[AXI_ADDR_W-1:6], 6'd0};
    last = beat_addr(w.addr, w.len, w.size, w.burst, w.beats() - 1);
    blocks = 1;
    if (w.burst == BURST_INCR) blocks = int'((last - first) >> 6) + 1;
    if (w.burst == BURST_WRAP) begin
      first  = {w.addr[AXI_ADDR_W-1:6], 6'd0} & ~addr_t'((w.beats() << w.size) - 1);
      blocks = ((w.beats() << w.size) + 63) / 64;
    end
    fabric.master[w.domain].gen_sequential(first, blocks, 16, 0, w.id);
  end
  wait_quiet();
endtask

// =============================================================================
// errors: every error response between good beats of the same ID
// =============================================================================
task automatic t_errors();
  tb_axi_master m0;
  tb_axi_master m5;
  tb_traffic    t;
  addr_t        a;
  addr_t        b;
  int unsigned  id;

  cfg_dom_enable[5] = 0;
  power_on();
  dut_setup();
  m0 = fabric.master[0];
  m5 = fabric.master[5];
  a  = make_addr(0, 2, 1, 33, 7);
  b  = make_addr(1, 5, 3, 34, 9);
  id = 7;

  // Writes: every cause, with good writes of the same ID around them
  m0.add(1, a, 4, 6, BURST_INCR, id);
  m0.add_error(1, ERR_DECODE, a, id);
  m0.add(1, b, 2, 6, BURST_INCR, id);
  m0.add_error(1, ERR_BURST_TYPE, a, id);
  m0.add_error(1, ERR_WRAP_LEN, a, id);
  m0.add(1, b + 128, 1, 3, BURST_INCR, id);
  m0.add_error(1, ERR_SIZE, a, id);
  m0.add_error(1, ERR_EXCLUSIVE, b + 192, id);
  m5.add(1, a, 2, 6, BURST_INCR, id);
  m0.add(1, b + 256, 8, 6, BURST_INCR, id);
  wait_quiet();

  // Reads: the same mix, then read back what the failed writes aimed at
  m0.add(0, a, 4, 6, BURST_INCR, id);
  m0.add_error(0, ERR_DECODE, a, id);
  m5.add(0, a, 3, 6, BURST_INCR, id);
  m0.add(0, b, 2, 6, BURST_INCR, id);
  m0.add_error(0, ERR_BURST_TYPE, a, id);
  m0.add_error(0, ERR_WRAP_LEN, a, id);
  m0.add(0, b + 128, 1, 3, BURST_INCR, id);
  m0.add_error(0, ERR_SIZE, a, id);
  m0.add_error(0, ERR_EXCLUSIVE, b + 192, id);
  m0.add(0, b + 256, 8, 6, BURST_INCR, id);
  wait_quiet();
  m0.add(0, a, 8, 6, BURST_INCR, id + 1);
  wait_quiet();

  // Random mix with a fifth of the bursts in error, IDs shared with domain 5
  fabric.set_backpressure(20, 70);
  for (int d = 0; d < 6; d++) begin
    if (d == 4) continue;
    t = domain_traffic(d);
    t.base = make_addr(0, 0, 0, 500, 0);
    t.rows = 2;
    t.blocks = 256;
    t.id_base = 16;
    t.id_count = 4;
    t.error_pct = 20;
    fabric.master[d].gen_random(150, t);
  end
  wait_quiet();
  check(model.error_beats != 0, "no error beats were returned");
endtask

// =============================================================================
// same_block: read and write races on a few blocks across domains
// =============================================================================
task automatic t_same_block();
  power_on();
  dut_setup();
  fabric.set_backpressure(25, 70);
  for (int d = 0; d < 4; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    t.base = make_addr(0, 0, 0, 900, 0);
    t.rows = 1;
    t.blocks = 8;
    t.long_pct = 0;
    t.narrow_pct = 40;
    t.partial_strb_pct = 50;
    t.max_gap = 4;
    fabric.master[d].gen_random(500, t);
  end
  wait_quiet();
  $display("same_block: %0d reads saw an older legal version", model.stale_reads);
endtask

// =============================================================================
// random_mix: multi-domain traffic with backpressure on every channel
// =============================================================================
task automatic t_random_mix();
  tb_rng rng;
  rng = new(seed + 23);
  power_on();
  dut_setup();
  fabric.set_backpressure(30, 60);
  for (int d = 0; d < 4; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    if (d == 3) t.base = make_addr(0, 0, 0, 0, 0);
    t.max_gap = rng.range(0, 6);
    fabric.master[d].gen_random(400, t);
  end
  wait_quiet();
endtask

// =============================================================================
// reset_traffic: reset under traffic, then accesses in the first cycle after
// =============================================================================
task automatic t_reset_traffic();
  tb_rng        rng;
  logic  [31:0] data;
  bit           slverr;
  bit           held_done;
  addr_t        probe;

  rng = new(seed + 31);
  power_on();
  dut_setup();
  fabric.set_backpressure(20, 70);
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(300, domain_traffic(d));
  test_phase = "traffic before the first reset";
  clocks(rng.range(400, 1500));

  // First reset: AXI requests and a register write are presented throughout.
  // The write must wait for the reset to end and then take effect.
  test_phase = "first reset";
  rst_n <= 1'b0;
  fabric.flush_req = 1;
  clocks(2);
  fabric.honour_full = 0;
  fabric.set_backpressure(0, 70);
  probe = make_addr(0, 3, 2, 64, 5);
  fabric.master[1].add(0, probe, 2, 6, BURST_INCR, 4);
  fabric.master[2].add(1, probe, 1, 6, BURST_INCR, 8);
  held_done = 0;
  fork
    begin
      bit held_err;
      apb_write(REG_CTRL, 32'd1, held_err);
      check(!held_err, "CTRL write held across reset: expected OKAY, seen PSLVERR");
      held_done = 1;
    end
  join_none
  clocks(12);
  rst_n <= 1'b1;
  while (!held_done) @(posedge clk);
  // The held APB access had its setup phase in reset, so it gets one wait state
  check(
      mon.first_apb == mon.release_cycle + 1 && mon.first_ar == mon.release_cycle &&
        mon.first_aw == mon.release_cycle,
      $sformatf(
      "APB, AR and AW held across reset: expected taken in cycles %0d, %0d, %0d, seen %0d %0d %0d",
      mon.release_cycle + 1,
      mon.release_cycle,
      mon.release_cycle,
      mon.first_apb,
      mon.first_ar,
      mon.first_aw
      ));
  fabric.honour_full = 1;
  csr_expect(REG_CTRL, 32'd1, 32'd3);
  csr_write(REG_CTRL, 32'd0);
  dut_setup();
  wait_quiet();

  // Second reset under traffic, released with an APB read and AXI requests
  // already presented, so both start in the first cycle after reset
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(200, domain_traffic(d));
  test_phase = "traffic before the second reset";
  clocks(rng.range(300, 900));
  test_phase = "second reset";
  controller_reset(6);
  fabric.honour_full = 0;
  fabric.set_backpressure(0, 70);
  fabric.master[3].add(0, probe + 64, 1, 6, BURST_INCR, 12);
  fabric.master[0].add(1, probe + 64, 1, 6, BURST_INCR, 0);
  clocks(2);
  rst_n <= 1'b1;
  apb_read(REG_ID, data, slverr);
  check(!slverr && data == ID_VALUE, $sformatf(
        "ID read in the first cycle after reset: expected %h, seen %h", ID_VALUE, data));
  check(mon.first_ar == mon.release_cycle && mon.first_aw == mon.release_cycle, $sformatf(
        "AR and AW presented at reset release: expected taken in cycle %0d, seen %0d %0d",
        mon.release_cycle,
        mon.first_ar,
        mon.first_aw
        ));
  csr_expect(REG_CTRL, 32'd0, 32'd3);
  fabric.honour_full = 1;
  dut_setup();
  wait_quiet();

  for (int d = 0; d < 4; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    t.rows = 6;
    fabric.master[d].gen_random(200, t);
  end
  wait_quiet();
endtask

// =============================================================================
// reset_open_banks: reset with rows open and right after a refresh
// =============================================================================
task automatic t_reset_open_banks();
  longint signed start;

  power_on();
  dut_setup();
  for (int d = 0; d < 4; d++) begin
    fabric.master[d].gen_sequential(make_addr(d % 2, 0, d, 70 + d, 0), 1024, 8, d % 2, d * 4);
  end
  start = cycle;
  while (mon.open_count < 8 && cycle - start < 20000) @(posedge clk);
  $display("reset_open_banks: reset with %0d banks open", mon.open_count);
  check(mon.open_count >= 8, "fewer than 8 banks open before the reset");
  controller_reset(4);
  rst_n <= 1'b1;
  clocks(1);
  dut_setup();
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(100, domain_traffic(d));
  wait_quiet();
  check(mon.first_prea[0] >= 0 && mon.first_prea[1] >= 0, "no PREA to each rank after reset");

  // Now with refresh on, reset in the cycle after a refresh is on the bus
  cfg_refresh = 1;
  controller_reset(4);
  rst_n <= 1'b1;
  clocks(1);
  dut_setup();
  u_dram.set_refresh_check(0, 4, 4, 0);
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(300, domain_traffic(d));
  start = cycle;
  while (mon.last_ref_cycle < start && cycle - start < 20000) @(posedge clk);
  check(mon.last_ref_cycle >= start, "no refresh seen before the second reset");
  controller_reset(3);
  rst_n <= 1'b1;
  clocks(1);
  dut_setup();
  u_dram.set_refresh_check(0, 4, 4, 0);
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(100, domain_traffic(d));
  wait_quiet();
endtask

// =============================================================================
// rand_init: quiet outputs from random initial state, then traffic
// =============================================================================
task automatic t_rand_init();
  power_on();
  clocks(200);
  check(model.rd_cols + model.wr_cols == 0, "column command before ENABLE");
  dut_setup();
  fabric.set_backpressure(20, 70);
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(150, domain_traffic(d));
  wait_quiet();
endtask

// =============================================================================
// throughput: row-hit reads across bank groups, one column per cycle
// =============================================================================
task automatic t_throughput();
  localparam int BEATS = 2048;
  localparam int SKIP = 128;
  longint signed col_span;
  longint signed r_span;
  int unsigned col_count;
  int unsigned r_count;
  real col_util;
  real r_util;

  cfg_rd_cap[0] = 7'd64;
  power_on();
  dut_setup();
  mon.capture = 1;
  fabric.master[0].gen_sequential(make_addr(0, 0, 0, 300, 0), BEATS, 64, 0, 0);
  wait_quiet();
  mon.capture = 0;

  col_count = mon.col_cycles.size();
  r_count = mon.r_cycles.size();
  if (col_count < BEATS || r_count < BEATS) begin
    test_error(
        $sformatf(
        "expected %0d reads, seen %0d column commands and %0d R beats", BEATS, col_count, r_count));
    return;
  end
  col_span = mon.col_cycles[BEATS-SKIP-1] - mon.col_cycles[SKIP];
  r_span   = mon.r_cycles[BEATS-SKIP-1] - mon.r_cycles[SKIP];
  col_util = real'(BEATS - 2 * SKIP - 1) / real'(col_span);
  r_util   = real'(BEATS - 2 * SKIP - 1) / real'(r_span);
  $display(
      "throughput: %0d column commands in %0d cycles (%0.1f%%), %0d R beats in %0d cycles (%0.1f%%)",
      BEATS - 2 * SKIP - 1, col_span, 100.0 * col_util, BEATS - 2 * SKIP - 1, r_span,
      100.0 * r_util);
  check(col_span == BEATS - 2 * SKIP - 1, $sformatf(
        "column commands in steady state: expected one per cycle, seen %0d in %0d cycles",
        BEATS - 2 * SKIP - 1,
        col_span
        ));
  check(r_span == BEATS - 2 * SKIP - 1, $sformatf(
        "R beats in steady state: expected one per cycle, seen %0d in %0d cycles",
        BEATS - 2 * SKIP - 1,
        r_span
        ));
endtask

// =============================================================================
// refresh_long: refresh on for many intervals under traffic
// =============================================================================
task automatic t_refresh_long();
  longint signed active;
  longint unsigned expected;
  int same_bank;
  int limit;

  cfg_refresh = 1;
  if ($value$plusargs("REF_SAME_BANK=%d", same_bank)) cfg_same_bank = (same_bank != 0);
  if ($value$plusargs("REF_POSTPONE=%d", limit)) cfg_ref_postpone = 3'(limit);
  if ($value$plusargs("REF_PULLIN=%d", limit)) cfg_ref_pullin = 3'(limit);
  watchdog_limit = 120000;
  power_on();
  dut_setup();
  fabric.set_backpressure(20, 80);
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(500, domain_traffic(d));
  wait_quiet();
  clocks(3 * int'(cfg_timing.t_refi));

  active   = cycle - enable_cycle;
  expected = longint'(active / int'(cfg_timing.t_refi)) * (cfg_same_bank ? 4 : 1);
  for (int r = 0; r < NUM_RANKS; r++) begin
    check(mon.ref_count[r] + 4 * (cfg_same_bank ? 4 : 1) >= expected, $sformatf(
          "refreshes to rank %0d over %0d cycles: expected at least %0d, seen %0d",
          r,
          active,
          expected - 4 * (cfg_same_bank ? 4 : 1),
          mon.ref_count[r]
          ));
  end
endtask

// =============================================================================
// hammer: demand-mode ALERT episodes at threshold 64
// =============================================================================
task automatic t_hammer();
  addr_t row_a[$];
  addr_t row_b[$];

  watchdog_limit = 150000;
  power_on();
  dut_setup();
  row_a.push_back(make_addr(0, 0, 0, 777, 0));
  row_b.push_back(make_addr(1, 3, 1, 4321, 5));
  fabric.master[0].rd_limit = 1;
  fabric.master[1].rd_limit = 1;
  fabric.master[0].gen_hammer(row_a, 600, 0);
  fabric.master[1].gen_hammer(row_b, 600, 4);
  for (int d = 2; d < 4; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    t.max_gap = 12;
    fabric.master[d].gen_random(200, t);
  end
  wait_quiet();
  $display("hammer: %0d ALERT episodes, longest ALERT to first RFM %0d cycles, DRAM saw %0d falls",
           mon.episodes, mon.max_alert_latency, u_dram.alert_count());
  check(mon.episodes >= 3, $sformatf("expected at least 3 ALERT episodes, seen %0d", mon.episodes));
endtask

// =============================================================================
// domain_full: requests presented on a clear status bit are taken
// =============================================================================
task automatic t_domain_full();
  power_on();
  dut_setup();
  for (int d = 0; d < 4; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    t.write_pct = 60;
    t.max_gap = 0;
    t.long_pct = 0;
    t.incr_pct = 80;
    t.wrap_pct = 20;
    fabric.master[d].gen_random(250, t);
  end
  wait_quiet();
  check(fabric.ar_window_takes != 0 && fabric.full_holds != 0, $sformatf(
        "status window not reached: %0d AR taken after the bit rose, %0d picks held",
        fabric.ar_window_takes,
        fabric.full_holds
        ));
  check(fabric.stream_count != 0, "no write burst longer than the write cap was accepted");
endtask

// =============================================================================
// Register map
// =============================================================================
typedef enum int {
  RK_NONE,
  RK_RW,
  RK_W1S,
  RK_SH,
  RK_STATUS,
  RK_CFG,
  RK_RO,
  RK_CNT
} reg_kind_e;

function automatic reg_kind_e reg_info(logic [APB_ADDR_W-1:0] addr, output logic [31:0] reset,
                                       output logic [31:0] mask);
  int unsigned word;
  int unsigned offset;
  word   = int'(addr) & ~3;
  reset  = '0;
  mask   = '1;
  case (word)
    'h000: begin
      mask = 32'h3;
      return RK_RW;
    end
    'h004: begin
      mask = 32'h1;
      return RK_W1S;
    end
    'h008: begin
      mask = 32'h1;
      return RK_SH;
    end
    'h00C: begin
      mask = 32'hF0F;
      return RK_STATUS;
    end
    'h010: begin
      reset = 32'h0004_0818;
      mask  = 32'h003F_3F3F;
      return RK_CFG;
    end
    'h014: begin
      reset = 32'h40;
      mask  = 32'hFFFF;
      return RK_CFG;
    end
    'h018: begin
      reset = 32'h0008_0010;
      mask  = 32'h00FF_033F;
      return RK_CFG;
    end
    'h01C: begin
      reset = 32'h440;
      mask  = 32'h771;
      return RK_CFG;
    end
    'h020: begin
      reset = 32'h2AA;
      mask  = 32'hFFFF;
      return RK_CFG;
    end
    'h024: begin
      reset = 32'h520;
      mask  = 32'hFFFF;
      return RK_CFG;
    end
    'h028: begin
      reset = 32'h4;
      mask  = 32'hF;
      return RK_SH;
    end
    'h03C: begin
      reset = ID_VALUE;
      return RK_RO;
    end
    default: ;
  endcase
  if (word >= 'h040 && word < 'h040 + 4 * NUM_TIMING_REGS) begin
    int unsigned index;
    index = (word - 'h040) / 4;
    reset = timing_word(TIMING_RESET, index);
    mask  = (index < 26) ? 32'h7FF : (index == 26) ? 32'hFFFF : 32'hF;
    return RK_CFG;
  end
  if (word >= 'h200 && word < 'h400) begin
    offset = word & 'h1F;
    case (offset)
      'h0: begin
        reset = 32'h0101;
        mask  = 32'hFF01;
        return RK_SH;
      end
      'h4: begin
        reset = 32'h0810;
        mask  = 32'h3F7F;
        return RK_SH;
      end
      'h8: begin
        mask = 32'hFF;
        return RK_SH;
      end
      'hC: begin
        reset = 32'h400;
        mask  = 32'hFFFF;
        return RK_SH;
      end
      'h10: begin
        reset = 32'h1 + 32'h1_0000 * ((word - 'h200) / 'h20 % 4);
        mask  = 32'h0007_00FF;
        return RK_SH;
      end
      default: return RK_NONE;
    endcase
  end
  if (word >= 'h400 && word < 'h800) return ((word & 'h3F) < 'h28) ? RK_CNT : RK_NONE;
  if (word >= 'h800 && word < 'h818) return RK_CNT;
  return RK_NONE;
endfunction

task automatic apb_raw(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                       output logic [31:0] rdata, output bit slverr, input logic [3:0] strb = 4'hF);
  if (write) apb_write(addr, wdata, slverr, strb);
  else apb_read(addr, rdata, slverr);
endtask

// Every word of the register space after reset
task automatic reg_sweep_reset();
  for (int a = 0; a < 4096; a += 4) begin
    logic [31:0] reset;
    logic [31:0] mask;
    logic [31:0] data;
    bit slverr;
    reg_kind_e kind;
    kind = reg_info(APB_ADDR_W'(a), reset, mask);
    apb_read(APB_ADDR_W'(a), data, slverr);
    if (kind == RK_NONE) begin
      check(slverr && data == 0, $sformatf(
            "unmapped read %h: expected PSLVERR and 0, seen PSLVERR %0d data %h", a, slverr, data));
    end else begin
      check(!slverr && data == reset, $sformatf(
            "reset value of %h: expected %h, seen %h (PSLVERR %0d)", a, reset, data, slverr));
    end
  end
endtask

// =============================================================================
// reg_reset: reset value of every word, PSLVERR on every unmapped word
// =============================================================================
task automatic t_reg_reset();
  logic [31:0] data;
  bit slverr;
  power_on();
  reg_sweep_reset();
  for (int i = 1; i < 4; i++) begin
    apb_read(REG_ID + APB_ADDR_W'(i), data, slverr);
    check(!slverr && data == ID_VALUE, $sformatf(
          "ID read at %h: expected %h, seen %h", REG_ID + i, ID_VALUE, data));
  end
  apb_read(12'h02F, data, slverr);
  check(slverr && data == 0, "unmapped read 02F: expected PSLVERR and 0");

  // Again after a reset that follows programming
  csr_write(REG_SCHED, 32'h0002_0410);
  csr_write(REG_RDIDLE, 32'h5);
  csr_write(REG_ABO, 32'h0004_0120);
  csr_write(REG_REF, 32'h331);
  csr_write(REG_PRD_PERIOD, 32'd100);
  csr_write(REG_PRD_CFG, 32'h0218);
  csr_write(REG_MODE, 32'h1);
  csr_write(dom_reg(3, 'h4), 32'h0);
  csr_write(REG_CTRL, 32'h3);
  controller_reset(3);
  rst_n <= 1'b1;
  clocks(1);
  reg_sweep_reset();
endtask

// =============================================================================
// reg_access: access type of every register
// =============================================================================
task automatic t_reg_access();
  logic [31:0] data;
  logic [31:0] reset;
  logic [31:0] mask;
  bit slverr;
  longint signed start;
  bit rose;
  int monotonic_from;

  power_on();

  // CFG and SH read and write while ENABLE is clear, reserved bits read 0
  for (int a = 'h008; a < 'h400; a += 4) begin
    reg_kind_e kind;
    logic [31:0] expected;
    kind = reg_info(APB_ADDR_W'(a), reset, mask);
    if (kind != RK_CFG && kind != RK_SH) continue;
    for (int i = 0; i < 3; i++) begin
      logic [31:0] pattern;
      pattern = (i == 0) ? 32'hFFFF_FFFF : (i == 1) ? 32'h0 : 32'hA5A5_5A5A;
      apb_write(APB_ADDR_W'(a), pattern, slverr);
      check(!slverr, $sformatf("write %h while disabled: expected OKAY, seen PSLVERR", a));
      apb_read(APB_ADDR_W'(a), data, slverr);
      expected = pattern & mask;
      // POSTPONE and PULLIN are limited to 4, whether stored so or not
      if (a == 'h01C && data[6:4] == 3'd4 && expected[6:4] > 3'd4) expected[6:4] = 3'd4;
      if (a == 'h01C && data[10:8] == 3'd4 && expected[10:8] > 3'd4) expected[10:8] = 3'd4;
      // A reserved RFM_COUNT of 3 is stored as 2
      if (a == 'h018 && expected[9:8] == 2'd3) expected[9:8] = 2'd2;
      // ROT_LEN keeps 1 to 8 and QUOTA at least 1
      if (a == 'h028 && expected[3:0] == 4'd0) expected[3:0] = 4'd1;
      if (a == 'h028 && expected[3:0] > 4'd8) expected[3:0] = 4'd8;
      if (a >= 'h200 && (a & 'h1F) == 'h10 && expected[7:0] == 8'd0) expected[7:0] = 8'd1;
      check(!slverr && data == expected, $sformatf(
            "read back %h after writing %h: expected %h, seen %h", a, pattern, expected, data));
    end
    csr_write(APB_ADDR_W'(a), reset);
  end

  // Byte strobes and PADDR[1:0]
  apb_write(REG_SCHED, 32'h003F_3F3F, slverr, 4'b0010);
  csr_expect(REG_SCHED, 32'h0004_3F18);
  apb_write(dom_reg(2, 'h0), 32'h0000_FF00, slverr, 4'b0001);
  csr_expect(dom_reg(2, 'h0), 32'h0000_0100);
  csr_write(REG_SCHED, 32'h0004_0818);
  csr_write(dom_reg(2, 'h0), 32'h0101);
  csr_write(REG_RDIDLE + 2, 32'h1234);
  csr_expect(REG_RDIDLE, 32'h1234);
  csr_write(REG_RDIDLE, 32'h40);

  // Read-only words and bits
  csr_write(REG_ID, 32'h0);
  csr_expect(REG_ID, ID_VALUE);
  csr_write(REG_STATUS, 32'hF00);
  csr_expect(REG_STATUS, 32'h0);

  // Unmapped writes
  for (int i = 0; i < 6; i++) begin
    logic [APB_ADDR_W-1:0] addr;
    addr = (i == 0) ? 12'h02C : (i == 1) ? 12'h0B4 : (i == 2) ? 12'h214 : (i == 3) ? 12'h428 :
        (i == 4) ? 12'h818 : 12'hFFC;
    apb_write(addr, 32'hFFFF_FFFF, slverr);
    check(slverr, $sformatf("unmapped write %h: expected PSLVERR", addr));
  end
  csr_expect(REG_CTRL, 32'h0);
  csr_expect(dom_reg(0, 'hC), 32'h400);

  // MODE is a shadow: the live bit follows only at the apply
  csr_write(REG_MODE, 32'h1);
  csr_expect(REG_MODE, 32'h1);
  csr_expect(REG_STATUS, 32'h0, 32'h400);
  csr_write(REG_APPLY, 32'h0);
  clocks(4);
  csr_expect(REG_STATUS, 32'h0, 32'h400);
  csr_write(REG_APPLY, 32'h1);
  clocks(2);
  csr_expect(REG_APPLY, 32'h0);
  csr_expect(REG_STATUS, 32'h400, 32'hC00);
  csr_write(REG_MODE, 32'h0);
  csr_write(REG_APPLY, 32'h1);
  clocks(2);
  csr_expect(REG_STATUS, 32'h0, 32'hC00);

  // APPLY written 0 copies nothing: domain 9's write cap stays 8
  csr_write(dom_reg(9, 'h4), 32'h0210);
  csr_write(REG_APPLY, 32'h0);
  clocks(6);
  check(!wr_domain_full[9], "write status of domain 9 set after APPLY written 0");
  csr_write(REG_APPLY, 32'h1);
  clocks(6);
  check(wr_domain_full[9], "write status of domain 9 clear after applying a write cap of 2");
  csr_write(dom_reg(9, 'h4), 32'h0810);
  csr_write(REG_APPLY, 32'h1);
  clocks(6);
  check(!wr_domain_full[9], "write status of domain 9 still set after restoring the cap");

  // Counter words take writes without error
  csr_write(cnt_reg(4, CNT_ACT), 32'h0);
  csr_write(cnt_reg(4, CNT_ACT) + 4, 32'h0);
  csr_write(gcnt_reg(GCNT_EPISODE), 32'h0);

  // CFG writes while enabled fail and change nothing, SH writes succeed
  csr_write(REG_CTRL, 32'h1);
  enable_cycle = apb_access_cycle;
  model.start_grid(enable_cycle + GRID_OFFSET, cfg_timing.t_refi);
  csr_expect(REG_CTRL, 32'h1);
  for (int a = 'h010; a < 'h0B4; a += 4) begin
    reg_kind_e kind;
    kind = reg_info(APB_ADDR_W'(a), reset, mask);
    if (kind != RK_CFG) continue;
    apb_write(APB_ADDR_W'(a), ~reset, slverr);
    check(slverr, $sformatf("CFG write %h while enabled: expected PSLVERR", a));
    csr_expect(APB_ADDR_W'(a), reset);
  end
  csr_write(dom_reg(7, 'hC), 32'h400);
  csr_write(REG_MODE, 32'h0);

  // RD_UNEXPECTED is write-one-to-clear
  @(posedge clk);
  rddata_inject <= 1'b1;
  @(posedge clk);
  rddata_inject <= 1'b0;
  clocks(6);
  csr_expect(REG_STATUS, 32'h4, 32'h7);
  csr_write(REG_STATUS, 32'h0);
  csr_expect(REG_STATUS, 32'h4, 32'h7);
  csr_write(REG_STATUS, 32'h3);
  csr_expect(REG_STATUS, 32'h4, 32'h7);
  csr_write(REG_STATUS, 32'h4);
  csr_expect(REG_STATUS, 32'h0, 32'h7);

  // Event near the clearing write: it must stay set for an event at or
  // after the access phase, and once set for one offset, for all later ones
  monotonic_from = 99;
  for (int offset = -6; offset <= 3; offset++) begin
    longint signed base;
    logic [31:0] status;
    @(posedge clk);
    base = cycle + 8;
    fork
      begin
        wait_cycle(base - 2);
        apb_write(REG_STATUS, 32'h4, slverr);
      end
      begin
        wait_cycle(base + offset - 1);
        rddata_inject <= 1'b1;
        @(posedge clk);
        rddata_inject <= 1'b0;
      end
    join
    check(apb_access_cycle == base, $sformatf(
          "STATUS write: access phase expected in cycle %0d, seen %0d", base, apb_access_cycle));
    clocks(8);
    csr_read(REG_STATUS, status);
    $display("reg_access: RD_UNEXPECTED event at clear %0d: status %0d", offset, status[2]);
    if (status[2] && monotonic_from == 99) monotonic_from = offset;
    if (offset >= 0) check(status[2], $sformatf(
          "RD_UNEXPECTED event %0d cycles after its clear was lost", offset));
    if (!status[2]) check(monotonic_from == 99, $sformatf(
          "RD_UNEXPECTED event at clear %0d lost although an earlier one was kept", offset));
    if (status[2]) csr_write(REG_STATUS, 32'h4);
  end
  csr_write(REG_CTRL, 32'h0);
endtask

// =============================================================================
// reg_counters: snapshot, clear and clear under traffic
// =============================================================================
task automatic t_reg_counters();
  longint unsigned value;
  longint signed setup;
  logic [31:0] data;

  cfg_refresh = 1;
  power_on();
  dut_setup();
  fabric.set_backpressure(10, 80);
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(120, domain_traffic(d));
  clocks(1500);
  check_counters();
  wait_quiet();
  check_counters();

  // Clear by low and by high word, then read back zero
  counter_clear(0, CNT_ACT);
  counter_clear(1, CNT_BYTES, 1);
  counter_clear(NUM_DOMAINS, GCNT_REF, 1);
  counter_clear(2, CNT_RFM);
  counter_read(cnt_reg(0, CNT_ACT), value, setup);
  check(value == 0, $sformatf("ACT[0] after a clear of its low word: expected 0, seen %0d", value));
  counter_read(cnt_reg(1, CNT_BYTES), value, setup);
  check(value == 0, $sformatf("BYTES[1] after a clear of its high word: expected 0, seen %0d",
                              value));

  // A high word read after another counter's low word returns the live word
  csr_read(cnt_reg(2, CNT_BYTES), data);
  csr_read(cnt_reg(3, CNT_ACT) + 4, data);
  check(data == 0, $sformatf("live high word of ACT[3]: expected 0, seen %h", data));

  // Clears while traffic runs
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(120, domain_traffic(d));
  clocks(600);
  counter_clear(2, CNT_ACT);
  counter_clear(3, CNT_BYTES);
  clocks(300);
  counter_clear(0, CNT_BYTES, 1);
  check_counters();
  wait_quiet();
endtask

// =============================================================================
// reg_apply: apply point on the interval grid
// =============================================================================
// The write cap of domain 9 toggles between 8 and 2. With no writes queued,
// a cap of 2 is below WR_FULL_MARGIN, so o_wr_domain_full[9] shows the cycle
// in which the live set changed.
int apply_delay;

task automatic apply_trial(string name, longint signed write_at, longint signed expected);
  bit target;
  longint signed start;
  longint signed seen;
  logic [31:0] data;
  bit slverr;
  longint signed last_one;
  longint signed first_zero;

  target = !wr_domain_full[9];
  csr_write(dom_reg(9, 'h4), target ? 32'h0210 : 32'h0810);
  if (write_at >= 0) begin
    check(cycle < write_at - 2, $sformatf("%s: APPLY write planned too late", name));
    wait_cycle(write_at - 2);
  end
  apb_write(REG_APPLY, 32'h1, slverr);
  if (write_at >= 0) check(apb_access_cycle == write_at, $sformatf(
        "%s: APPLY access phase expected in cycle %0d, seen %0d", name, write_at, apb_access_cycle));
  if (expected < 0) begin
    expected = (model.grid_start < 0) ? apb_access_cycle + 1 : model.boundary_after(apb_access_cycle);
  end

  // Poll APPLY while watching the status
  seen = -1;
  last_one = -1;
  first_zero = -1;
  start = cycle;
  fork
    begin
      while (seen < 0 && cycle - start < 3000) begin
        @(posedge clk);
        if (wr_domain_full[9] == target) seen = cycle;
      end
    end
    begin
      do begin
        apb_read(REG_APPLY, data, slverr);
        if (data[0]) last_one = apb_setup_cycle;
        else first_zero = apb_setup_cycle;
      end while (data[0] && cycle - start < 3000);
    end
  join
  if (seen < 0) begin
    test_error($sformatf("%s: status of domain 9 never changed", name));
    return;
  end
  $display("reg_access: %s: APPLY at %0d, boundary %0d, status at %0d (+%0d), APPLY read 1 at %0d, 0 at %0d",
           name, apb_access_cycle, expected, seen, seen - expected, last_one, first_zero);
  if (apply_delay < 0) apply_delay = int'(seen - expected);
  check(seen - expected == apply_delay, $sformatf(
        "%s: apply expected at cycle %0d (status %0d cycles later), seen status change at %0d",
        name, expected, apply_delay, seen));
  check(apply_delay >= 0 && apply_delay <= 3, $sformatf(
        "%s: status follows the apply after %0d cycles", name, apply_delay));
  check(last_one < 0 || last_one <= expected, $sformatf(
        "%s: APPLY read 1 in cycle %0d after the apply in cycle %0d", name, last_one, expected));
  check(first_zero >= expected, $sformatf(
        "%s: APPLY read 0 in cycle %0d before the apply in cycle %0d", name, first_zero, expected));
endtask

task automatic t_reg_apply();
  longint signed boundary;
  longint signed period;
  bit slverr;

  cfg_timing.t_refi = 16'd300;
  period = 300;
  apply_delay = -1;
  power_on();

  // Disabled: the copy is in the next cycle
  apply_trial("disabled", -1, -1);
  apply_delay = -1;
  apply_trial("disabled back", -1, -1);

  dut_setup();
  apply_trial("enabled", -1, -1);
  for (int offset = -3; offset <= 2; offset++) begin
    boundary = next_boundary();
    if (boundary - cycle < 40) boundary += period;
    apply_trial($sformatf("APPLY at boundary %0d", offset), boundary + offset,
                (offset < 0) ? boundary : boundary + period);
  end

  // A shadow write while the apply is pending goes with it
  boundary = next_boundary();
  if (boundary - cycle < 80) boundary += period;
  wait_cycle(boundary - 60);
  csr_write(REG_APPLY, 32'h1);
  csr_write(dom_reg(9, 'h4), wr_domain_full[9] ? 32'h0810 : 32'h0210);
  begin
    bit previous;
    previous = wr_domain_full[9];
    wait_cycle(boundary + apply_delay + 1);
    check(wr_domain_full[9] != previous, $sformatf(
          "shadow write made while APPLY was pending not copied at the boundary in cycle %0d",
          boundary));
  end

  // Traffic and refresh cannot move the grid
  csr_write(REG_CTRL, 32'h0);
  cfg_refresh = 1;
  dut_setup();
  for (int d = 0; d < 4; d++) fabric.master[d].gen_random(200, domain_traffic(d));
  for (int i = 0; i < 4; i++) begin
    boundary = next_boundary();
    if (boundary - cycle < 40) boundary += period;
    apply_trial($sformatf("under traffic %0d", i), boundary - 1 - i, boundary);
  end
  wait_quiet();
  if (wr_domain_full[9]) begin
    csr_write(dom_reg(9, 'h4), 32'h0810);
    apply_and_wait(boundary);
  end
endtask

// =============================================================================
// cfg_midtraffic: shares, caps, thresholds and budgets changed under traffic
// =============================================================================
task automatic t_cfg_midtraffic();
  tb_rng rng;
  longint signed applied;
  bit restore;

  rng = new(seed + 41);
  cfg_refresh = 1;
  cfg_timing.t_refi = 16'd700;
  power_on();
  dut_setup();
  fabric.set_backpressure(15, 80);
  for (int d = 0; d < 4; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    t.long_pct = 3;
    fabric.master[d].gen_random(350, t);
  end
  for (int step = 0; step < 6; step++) begin
    clocks(rng.range(200, 700));
    for (int n = 0; n < 2; n++) begin
      int unsigned d;
      d = rng.range(0, 3);
      dom_shadow_write(d, 1, rng.range(1, 8), rng.range(2, 32), rng.range(2, 16),
                       rng.chance(50) ? 0 : rng.range(3, 12), rng.range(200, 3000));
    end
    test_phase = $sformatf("apply %0d", step);
    apply_and_wait(applied);
  end

  // A write cap below WR_FULL_MARGIN keeps the domain's write status set, so
  // the fabric would never present its remaining writes. Such caps go back to
  // the reset value before the drain.
  restore = 0;
  for (int d = 0; d < 4; d++) begin
    if (cfg_wr_cap[d] < cfg_sched[21:16]) begin
      dom_shadow_write(d, cfg_dom_enable[d], cfg_weight[d], cfg_rd_cap[d], DOM_CFG_RESET.wr_cap,
                       cfg_budget[d], cfg_starve[d]);
      restore = 1;
    end
  end
  if (restore) begin
    test_phase = "write caps restored";
    apply_and_wait(applied);
  end
  wait_quiet();
  $display("cfg_midtraffic: %0d (domain, bank) pairs reached their budget", model.budget_hits);
endtask

// =============================================================================
// budget_inflight: budget changes while the domain has throttled requests
// =============================================================================
task automatic t_budget_inflight();
  addr_t targets[$];
  longint signed applied;
  int unsigned budgets[3] = '{8, 2, 0};

  cfg_timing.t_refi = 16'd500;
  cfg_budget[0] = 8'd4;
  cfg_rd_cap[0] = 7'd24;
  power_on();
  dut_setup();
  for (int i = 0; i < 4; i++) begin
    targets.push_back(make_addr(0, 1, 2, 10 + i, i));
    targets.push_back(make_addr(1, 6, 0, 20 + i, i));
  end
  fabric.master[0].rd_limit = 6;
  fabric.master[0].gen_hammer(targets, 240, 0);
  fabric.master[0].add(1, targets[0], 1, 6, BURST_INCR, 1);
  for (int d = 1; d < 3; d++) fabric.master[d].gen_random(150, domain_traffic(d));
  for (int step = 0; step < 3; step++) begin
    clocks(1200);
    test_phase = $sformatf("budget %0d", budgets[step]);
    dom_shadow_write(0, 1, 1, 24, 8, budgets[step], 1024);
    apply_and_wait(applied);
  end
  wait_quiet();
  $display("budget_inflight: %0d (domain, bank) pairs reached their budget", model.budget_hits);
  check(model.budget_hits >= 4, $sformatf(
        "throttling not reached: %0d pairs at budget", model.budget_hits));
endtask

// =============================================================================
// apb_reset: reset in the middle of an APB transfer, access right after
// =============================================================================
task automatic apb_reset_case(string name, int unsigned reset_at, bit write,
                              logic [31:0] value, logic [31:0] expected);
  longint signed base;
  longint signed waits;
  logic [31:0] data;
  bit slverr;
  bit done;

  csr_write(REG_RDIDLE, 32'h0000_0111);
  @(posedge clk);
  base = cycle;
  waits = apb_ready_low;
  done = 0;
  fork
    begin
      apb_raw(write, REG_RDIDLE, value, data, slverr);
      done = 1;
    end
    begin
      // Setup phase in base + 1, access phase in base + 2
      wait_cycle(base + reset_at - 1);
      rst_n <= 1'b0;
      clocks(4);
      rst_n <= 1'b1;
    end
  join
  check(!slverr, $sformatf("%s: expected OKAY, seen PSLVERR", name));
  check(apb_access_cycle == mon.release_cycle + 1, $sformatf(
        "%s: transfer held across reset: expected done in cycle %0d, seen %0d", name,
        mon.release_cycle + 1, apb_access_cycle));
  check(apb_ready_low == waits + 1, $sformatf(
        "%s: expected one wait state, seen %0d", name, apb_ready_low - waits));
  if (!write) check(data == expected, $sformatf(
        "%s: read across reset: expected %h, seen %h", name, expected, data));
  csr_expect(REG_RDIDLE, write ? expected : 32'h40);
endtask

task automatic t_apb_reset();
  longint signed waits;
  logic [31:0] data;
  bit slverr;

  power_on();
  apb_reset_case("write, reset in setup", 1, 1, 32'h222, 32'h222);
  apb_reset_case("write, reset in access", 2, 1, 32'h333, 32'h333);
  apb_reset_case("read, reset in setup", 1, 0, 0, 32'h40);
  apb_reset_case("read, reset in access", 2, 0, 0, 32'h40);

  // Write with its setup phase in the first cycle after reset: no wait state
  rst_n <= 1'b0;
  clocks(3);
  waits = apb_ready_low;
  rst_n <= 1'b1;
  apb_write(REG_RDIDLE, 32'h555, slverr);
  check(!slverr && apb_access_cycle == mon.release_cycle + 1 && apb_ready_low == waits,
        $sformatf("write in the first cycle after reset: access in %0d, expected %0d, %0d waits",
                  apb_access_cycle, mon.release_cycle + 1, apb_ready_low - waits));
  csr_expect(REG_RDIDLE, 32'h555);

  // Read of a counter word in the first cycle after reset
  rst_n <= 1'b0;
  clocks(3);
  rst_n <= 1'b1;
  apb_read(cnt_reg(0, CNT_ACT), data, slverr);
  check(!slverr && data == 0, "counter read in the first cycle after reset");
  csr_expect(REG_RDIDLE, 32'h40);

  // Then traffic, to see that nothing was left half done
  dut_setup();
  for (int d = 0; d < 2; d++) fabric.master[d].gen_random(60, domain_traffic(d));
  wait_quiet();
endtask

// =============================================================================
// r1_maint: refresh and ABO drains right behind ACT, WR and RD
// =============================================================================
task automatic t_r1_maint();
  tb_rng rng;
  int same_bank;
  int unsigned injected;

  rng = new(seed + 53);
  cfg_refresh = 1;
  if ($value$plusargs("REF_SAME_BANK=%d", same_bank)) cfg_same_bank = (same_bank != 0);
  cfg_timing.t_refi = cfg_same_bank ? 16'd600 : 16'd1000;
  power_on();
  dut_setup();
  fabric.set_backpressure(5, 90);
  for (int d = 0; d < 4; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    t.base = make_addr(d % 2, 0, d / 2, 600 + 16 * d, 0);
    t.rows = 8;
    t.blocks = 64;
    t.long_pct = 0;
    t.narrow_pct = 5;
    t.max_gap = 1;
    fabric.master[d].gen_random(450, t);
  end

  // ALERT pulses a few cycles behind a chosen command
  injected = 0;
  while (!fabric.idle()) begin
    cmd_e kind;
    int unsigned offset;
    bit found;
    clocks(rng.range(450, 700));
    kind = (injected % 3 == 0) ? CMD_ACT : (injected % 3 == 1) ? CMD_WR : CMD_RD;
    offset = rng.range(0, 3);
    found = 0;
    for (int i = 0; i < 200 && !found; i++) begin
      @(posedge clk);
      if (kind == CMD_ACT) found = cmd1_valid && cmd1_type == CMD_ACT;
      else if (kind == CMD_WR) found = cmd0_valid && is_write_cmd(cmd_e'(cmd0_type));
      else found = cmd0_valid && is_read_cmd(cmd_e'(cmd0_type));
    end
    if (!found) continue;
    clocks(offset);
    alert_force_n <= 1'b0;
    clocks(5);
    alert_force_n <= 1'b1;
    injected++;
  end
  wait_quiet();
  $display("r1_maint: %0d ALERT pulses, maintenance close behind ACT %0d, WR %0d, RD %0d",
           injected, mon.close_after_act, mon.close_after_wr, mon.close_after_rd);
  check(injected >= 3, $sformatf("only %0d ALERT pulses injected", injected));
  check(mon.close_after_act != 0 && mon.close_after_wr != 0 && mon.close_after_rd != 0,
        "maintenance never followed an ACT, a WR and an RD closely");
endtask

// =============================================================================
// r2_rank_alt: rank-alternating reads, writes and both
// =============================================================================
task automatic r2_phase(bit rank0_write, bit rank1_write, int unsigned count);
  for (int k = 0; k < count; k++) begin
    int unsigned rank;
    addr_t addr;
    rank = k % 2;
    addr = make_addr(rank, (k / 2) % 8, rank, 40 + rank, (k / 16) % 64);
    fabric.master[rank].add(rank ? rank1_write : rank0_write, addr, 1, 6, BURST_INCR, rank * 4);
  end
  wait_quiet();
endtask

task automatic t_r2_rank_alt();
  cfg_rd_cap[0] = 7'd32;
  cfg_rd_cap[1] = 7'd32;
  cfg_wr_cap[0] = 6'd16;
  cfg_wr_cap[1] = 6'd16;
  power_on();
  dut_setup();
  test_phase = "reads";
  r2_phase(0, 0, 512);
  test_phase = "writes";
  r2_phase(1, 1, 512);
  test_phase = "reads on rank 0, writes on rank 1";
  r2_phase(0, 1, 512);
  test_phase = "writes on rank 0, reads on rank 1";
  r2_phase(1, 0, 512);
  test_phase = "mixed";
  for (int d = 0; d < 2; d++) begin
    tb_traffic t;
    t = domain_traffic(d);
    t.base = make_addr(d, 0, 0, 50, 0);
    t.rows = 1;
    t.blocks = 512;
    t.long_pct = 0;
    t.narrow_pct = 0;
    t.max_gap = 0;
    fabric.master[d].gen_random(250, t);
  end
  wait_quiet();
  $display("r2_rank_alt: rank switches RD-RD %0d (gap %0d), RD-WR %0d (gap %0d), WR-RD %0d (gap %0d), WR-WR %0d (gap %0d)",
           mon.rank_switches[0], mon.min_switch_gap[0], mon.rank_switches[1],
           mon.min_switch_gap[1], mon.rank_switches[2], mon.min_switch_gap[2],
           mon.rank_switches[3], mon.min_switch_gap[3]);
  for (int i = 0; i < 4; i++) begin
    check(mon.rank_switches[i] != 0, $sformatf("no rank switch of kind %0d seen", i));
  end
endtask

// =============================================================================
// r5_reuse: read enqueued as its older write issues, entry reused by a write
// =============================================================================
// Domain 1 fills 31 write entries that its budget of one ACT per bank holds
// back, so the write W1 of domain 0 takes the last free entry and the next
// write W2 to the same block can only get the entry that W1 frees.
task automatic t_r5_reuse();
  addr_t stuck_bank;
  int unsigned domain1_writes;

  cfg_timing.t_refi = 16'd12000;
  cfg_budget[1] = 8'd1;
  cfg_wr_cap[1] = 6'd31;
  cfg_starve[1] = 16'hFFFF;
  power_on();
  dut_setup();
  fabric.honour_full = 0;
  fabric.aw_take_beats = 0;
  fabric.check_ar_take = 0;

  test_phase = "filling the write queue";
  fabric.master[1].add(1, make_addr(0, 5, 3, 100, 0), 1, 6, BURST_INCR, 5);
  wait_quiet();
  while (model.wr_cols == 0) @(posedge clk);
  clocks(4);
  for (int c = 1; c < 32; c++) begin
    fabric.master[1].add(1, make_addr(0, 5, 3, 101, c), 1, 6, BURST_INCR, 5);
  end
  wait_quiet();
  domain1_writes = model.act_count[1];

  for (int k = 0; k < 28; k++) begin
    addr_t x;
    longint unsigned beats;
    test_phase = $sformatf("round %0d", k);
    x = make_addr(1, 2, 1, 300 + k, k % 64);
    beats = model.write_beats;
    fabric.master[0].add(1, x, 1, 6, BURST_INCR, 0);
    fabric.master[0].add(1, x, 1, 6, BURST_INCR, 0);
    while (model.write_beats == beats) @(posedge clk);
    clocks(k);
    fabric.master[2].add(0, x, 1, 6, BURST_INCR, 9);
    wait_quiet(3000);
  end

  // The held writes go once the budget restarts
  test_phase = "draining domain 1";
  wait_cycle(next_boundary());
  while (model.wr_cols < 31 + 2 * 28 + 1 && cycle < next_boundary() - 100) @(posedge clk);
  check(model.wr_cols >= 31 + 2 * 28 + 1, $sformatf(
        "writes performed: expected %0d, seen %0d", 31 + 2 * 28 + 1, model.wr_cols));
  check(model.act_count[1] > domain1_writes, "domain 1 made no ACT after the boundary");
endtask

`include "tb_tests_perf.svh"
`include "tb_tests_maint.svh"
`include "tb_tests_prd.svh"
`include "tb_tests_mix.svh"
`include "tb_tests_dep.svh"
`include "tb_tests_head.svh"
`include "tb_tests_order.svh"
`include "tb_tests_limits.svh"

// =============================================================================
// Dispatch
// =============================================================================
task automatic run_test(string name);
  bit handled;
  case (name)
    "single_rw":        t_single_rw();
    "bursts":           t_bursts();
    "errors":           t_errors();
    "same_block":       t_same_block();
    "random_mix":       t_random_mix();
    "reset_traffic":    t_reset_traffic();
    "reset_open_banks": t_reset_open_banks();
    "rand_init":        t_rand_init();
    "throughput":       t_throughput();
    "refresh_long":     t_refresh_long();
    "hammer":           t_hammer();
    "domain_full":      t_domain_full();
    "reg_reset":        t_reg_reset();
    "reg_access":       t_reg_access();
    "reg_counters":     t_reg_counters();
    "reg_apply":        t_reg_apply();
    "cfg_midtraffic":   t_cfg_midtraffic();
    "budget_inflight":  t_budget_inflight();
    "apb_reset":        t_apb_reset();
    "r1_maint":         t_r1_maint();
    "r2_rank_alt":      t_r2_rank_alt();
    "r5_reuse":         t_r5_reuse();
    default: begin
      run_perf_test(name, handled);
      if (!handled) run_maint_test(name, handled);
      if (!handled) run_prd_test(name, handled);
      if (!handled) run_mix_test(name, handled);
      if (!handled) run_dep_test(name, handled);
      if (!handled) run_head_test(name, handled);
      if (!handled) run_order_test(name, handled);
      if (!handled) run_limits_test(name, handled);
      if (!handled) test_error($sformatf("unknown test %s", name));
    end
  endcase
  clocks(4);
  if (rst_n) csr_expect(REG_STATUS, 32'd0, 32'h7);
  check_counters();
  test_finish();
endtask
