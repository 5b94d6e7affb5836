// =============================================================================
// tb_hz_axi_front.sv : unit testbench for the AXI front end
// =============================================================================

module tb_hz_axi_front;

  import hz_pkg::*;

  // ===========================================================================
  // Constants and types
  // ===========================================================================
  localparam int CLK_HIGH = 1429;  // ps, 350 MHz
  localparam int CLK_LOW = 1428;
  localparam int NUM_IDS = 256;
  localparam int DRAIN_LIMIT = 40000;
  localparam longint MEM_LIMIT = 64'h4_0000_0000;
  localparam int AW_SLOTS = 8;  // AWs held from acceptance to B
  localparam int AW_FULL_FREE = 3;  // write status set below this many free

  // Rank bit of the address map, above block offset, bank group, column and bank
  localparam int RANK_BIT = 6 + $clog2(NUM_BG) + 6 + $clog2(BANKS_PER_BG);

  typedef struct {
    int     id;
    longint addr;
    int     len;
    int     size;
    int     burst;
    bit     lock;
    int     dom;
    bit     flip_enable;  // domain enable toggles in the cycle after the AR handshake
  } req_t;

  // Beat expected at the read enqueue and on R
  typedef struct {
    longint blk;
    int     dom;
    int     resp;
    bit     last;
    int     id;
  } rd_beat_t;

  // Accepted AW as the testbench tracks it
  typedef struct {
    req_t req;
    int   resp;
    bit   long_burst;
  } aw_t;

  // Beat expected at the write enqueue and in the data buffer
  typedef struct {
    longint                blk;
    int                    dom;
    bit                    exempt;
    bit                    last_of_long;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wr_beat_t;

  // Read and write queue entries of the model
  typedef struct {
    bit     valid;
    longint blk;
    int     dom;
    bit     err;
    bit     data_written;
  } rq_entry_t;

  typedef struct {
    bit       valid;
    wr_beat_t beat;
    bit       launched;
    longint   due;
  } wq_entry_t;

  typedef struct {
    int     entry;
    longint due;
  } due_t;

  // ===========================================================================
  // DUT signals
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;

  logic                         awvalid;
  logic                         awready;
  logic      [    AXI_ID_W-1:0] awid;
  logic      [  AXI_ADDR_W-1:0] awaddr;
  logic      [   AXI_LEN_W-1:0] awlen;
  logic      [             2:0] awsize;
  logic      [             1:0] awburst;
  logic                         awlock;
  logic      [  AXI_USER_W-1:0] awuser;
  logic                         wvalid;
  logic                         wready;
  logic      [  AXI_DATA_W-1:0] wdata;
  logic      [  AXI_STRB_W-1:0] wstrb;
  logic                         wlast;
  logic                         bvalid;
  logic                         bready;
  logic      [    AXI_ID_W-1:0] bid;
  logic      [             1:0] bresp;
  logic                         arvalid;
  logic                         arready;
  logic      [    AXI_ID_W-1:0] arid;
  logic      [  AXI_ADDR_W-1:0] araddr;
  logic      [   AXI_LEN_W-1:0] arlen;
  logic      [             2:0] arsize;
  logic      [             1:0] arburst;
  logic                         arlock;
  logic      [  AXI_USER_W-1:0] aruser;
  logic                         rvalid;
  logic                         rready;
  logic      [    AXI_ID_W-1:0] rid;
  logic      [  AXI_DATA_W-1:0] rdata;
  logic      [             1:0] rresp;
  logic                         rlast;

  logic      [ NUM_DOMAINS-1:0] rd_domain_full;
  logic      [ NUM_DOMAINS-1:0] wr_domain_full;
  ctrl_cfg_t                    ctrl;
  dom_cfg_t                     dom_cfg         [NUM_DOMAINS];
  logic      [ NUM_DOMAINS-1:0] dom_at_budget;
  logic      [NUM_DOMAINS*NUM_BANKS-1:0] at_quota;
  logic      [NUM_DOMAINS*NUM_BANKS-1:0] at_quota_prev;
  logic      [NUM_RANKS*NUM_DOMAINS-1:0] off_phase;
  ctrl_cfg_t                    ctrl_dut;
  logic                         enable_r;
  logic      [   NUM_RANKS-1:0] quota_clear;

  logic                         rd_enq_valid;
  logic      [BLOCK_ADDR_W-1:0] rd_enq_addr;
  domain_t                      rd_enq_domain;
  logic                         rd_enq_err;
  logic                         rd_enq_ready;
  logic      [    RQ_IDX_W-1:0] rd_enq_entry;
  logic      [ NUM_DOMAINS-1:0] rd_dom_room;
  logic                         wr_enq_valid;
  logic      [BLOCK_ADDR_W-1:0] wr_enq_addr;
  domain_t                      wr_enq_domain;
  logic                         wr_enq_exempt;
  logic                         wr_exempt_clear;
  logic                         wr_enq_ready;
  logic      [    WQ_IDX_W-1:0] wr_enq_entry;
  logic                         rd_free_valid;
  logic      [    RQ_IDX_W-1:0] rd_free_entry;
  logic                         rdb_wr_valid;
  logic      [    RQ_IDX_W-1:0] rdb_wr_entry;
  logic      [  AXI_DATA_W-1:0] rdb_wr_data;
  logic                         wdb_rd_valid;
  logic      [    WQ_IDX_W-1:0] wdb_rd_entry;
  logic      [  AXI_DATA_W-1:0] wdb_rd_data;
  logic      [  AXI_STRB_W-1:0] wdb_rd_mask;
  logic                         wr_free_valid;
  domain_t                      wr_free_domain;

  hz_axi_front u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axi_awvalid    (awvalid),
      .o_axi_awready    (awready),
      .i_axi_awid       (awid),
      .i_axi_awaddr     (awaddr),
      .i_axi_awlen      (awlen),
      .i_axi_awsize     (awsize),
      .i_axi_awburst    (awburst),
      .i_axi_awlock     (awlock),
      .i_axi_awuser     (awuser),
      .i_axi_wvalid     (wvalid),
      .o_axi_wready     (wready),
      .i_axi_wdata      (wdata),
      .i_axi_wstrb      (wstrb),
      .i_axi_wlast      (wlast),
      .o_axi_bvalid     (bvalid),
      .i_axi_bready     (bready),
      .o_axi_bid        (bid),
      .o_axi_bresp      (bresp),
      .i_axi_arvalid    (arvalid),
      .o_axi_arready    (arready),
      .i_axi_arid       (arid),
      .i_axi_araddr     (araddr),
      .i_axi_arlen      (arlen),
      .i_axi_arsize     (arsize),
      .i_axi_arburst    (arburst),
      .i_axi_arlock     (arlock),
      .i_axi_aruser     (aruser),
      .o_axi_rvalid     (rvalid),
      .i_axi_rready     (rready),
      .o_axi_rid        (rid),
      .o_axi_rdata      (rdata),
      .o_axi_rresp      (rresp),
      .o_axi_rlast      (rlast),
      .o_rd_domain_full (rd_domain_full),
      .o_wr_domain_full (wr_domain_full),
      .i_ctrl           (ctrl_dut),
      .i_dom_cfg        (dom_cfg),
      .i_dom_at_budget  (dom_at_budget),
      .i_at_quota       (at_quota),
      .i_off_phase      (off_phase),
      .i_quota_clear    (quota_clear),
      .o_rd_enq_valid   (rd_enq_valid),
      .o_rd_enq_addr    (rd_enq_addr),
      .o_rd_enq_domain  (rd_enq_domain),
      .o_rd_enq_err     (rd_enq_err),
      .i_rd_enq_ready   (rd_enq_ready),
      .i_rd_enq_entry   (rd_enq_entry),
      .i_rd_dom_room    (rd_dom_room),
      .o_wr_enq_valid   (wr_enq_valid),
      .o_wr_enq_addr    (wr_enq_addr),
      .o_wr_enq_domain  (wr_enq_domain),
      .o_wr_enq_exempt  (wr_enq_exempt),
      .o_wr_exempt_clear(wr_exempt_clear),
      .i_wr_enq_ready   (wr_enq_ready),
      .i_wr_enq_entry   (wr_enq_entry),
      .o_rd_free_valid  (rd_free_valid),
      .o_rd_free_entry  (rd_free_entry),
      .i_rdb_wr_valid   (rdb_wr_valid),
      .i_rdb_wr_entry   (rdb_wr_entry),
      .i_rdb_wr_data    (rdb_wr_data),
      .i_wdb_rd_valid   (wdb_rd_valid),
      .i_wdb_rd_entry   (wdb_rd_entry),
      .o_wdb_rd_data    (wdb_rd_data),
      .o_wdb_rd_mask    (wdb_rd_mask),
      .i_wr_free_valid  (wr_free_valid),
      .i_wr_free_domain (wr_free_domain)
  );

  // ENABLE follows enable_req one cycle later, so that the grid origin is known
  always_comb begin
    ctrl_dut        = ctrl;
    ctrl_dut.enable = enable_r;
  end

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HIGH) clk = 1'b1;
      #(CLK_LOW) clk = 1'b0;
    end
  end

  // ===========================================================================
  // Knobs, set by the tests
  // ===========================================================================
  int p_ar = 100;  // chance per cycle to present the next AR, percent
  int p_aw = 100;
  int p_w = 100;
  int p_rready = 100;
  int p_bready = 100;
  int p_rq_ready = 100;
  int p_room = 100;
  int rd_cap = 16;  // read occupancy cap of the queue model per domain
  int rd_delay_max = 20;
  int wr_delay_max = 20;
  bit obey_rd_full = 1'b0;  // fabric holds ARs of domains flagged full
  bit obey_wr_full = 1'b0;  // fabric prefers AWs of domains whose write flag is clear
  bit aw_promised = 1'b0;  // the presented AW must be taken at once
  int room_off_dom = -1;  // domain whose room stays low
  int reset_cycles = 4;
  logic [NUM_DOMAINS-1:0] budget_doms = '0;  // domains whose at-budget flag toggles
  logic [NUM_DOMAINS-1:0] periodic_doms = '0;  // domains whose quota and phase bits toggle
  bit check_first = 1'b0;
  logic [NUM_RANKS*NUM_DOMAINS-1:0] off_phase_hold = '0;  // phase bits held set
  bit enable_req = 1'b0;  // ENABLE from the next cycle on
  longint grid_origin;  // first cycle with ENABLE set
  longint aw_shown = -1;  // cycle in which the AW on the port was first presented
  longint aw_taken;  // cycle of the last AW handshake

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  req_t ar_q[$];
  req_t aw_q[$];
  req_t ar_cur;
  req_t aw_cur;
  aw_t w_bursts[$];
  int w_beat;

  rd_beat_t rd_enq_exp[NUM_DOMAINS][$];
  rd_beat_t r_exp[NUM_IDS][$];
  wr_beat_t wr_enq_exp[$];
  int b_exp_id[$];
  int b_exp_resp[$];
  int b_ready_count;

  int ar_slots_used[NUM_DOMAINS];
  int aw_slots_used;
  int wr_reserved[NUM_DOMAINS];
  int wr_queued[NUM_DOMAINS];
  int wr_reserved_total;
  int wr_queued_total;
  bit exp_rd_full[NUM_DOMAINS];
  bit exp_wr_full[NUM_DOMAINS];
  bit full_known;
  int clear_pending;

  rq_entry_t rq[RQ_DEPTH];
  wq_entry_t wq[WQ_DEPTH];
  int rq_free[$];
  int wq_free[$];
  int rq_occ[NUM_DOMAINS];
  due_t rdb_due[$];
  int wq_launch_check;
  int wr_free_q[$];
  int w_enq_left[$];

  `include "tb_unit_report.svh"

  int stat_r_beats;
  int stat_w_beats;
  int stat_err_beats;
  int stat_long;
  int stat_promised;
  int stat_flips;
  int stat_room_trials;
  longint aw_shown_last;
  int flip_count;
  bit first_ar_seen;
  bit first_aw_seen;
  bit in_first_cycle;

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================
  function automatic int resp_of(req_t r);
    longint nbytes;
    longint aligned;
    nbytes  = longint'(1) << r.size;
    aligned = (r.addr / nbytes) * nbytes;
    if ((r.addr >> 34) != 0) begin
      return 3;
    end
    if ((r.burst == 1) && (aligned + longint'(r.len) * nbytes >= MEM_LIMIT)) begin
      return 3;
    end
    if (!dom_cfg[r.dom].enable || (r.burst == 3) || (r.size > 6) ||
        ((r.burst == 2) && !(r.len inside {1, 3, 7, 15}))) begin
      return 2;
    end
    return 0;
  endfunction

  function automatic longint beat_addr(req_t r, int n);
    longint nbytes;
    longint aligned;
    longint total;
    longint lower;
    longint a;
    nbytes  = longint'(1) << r.size;
    aligned = (r.addr / nbytes) * nbytes;
    if ((r.burst == 0) || (n == 0)) begin
      return r.addr;
    end
    a = aligned + longint'(n) * nbytes;
    if (r.burst == 2) begin
      total = nbytes * longint'(r.len + 1);
      lower = (r.addr / total) * total;
      if (a >= lower + total) begin
        a = a - total;
      end
    end
    return a;
  endfunction

  function automatic logic [AXI_STRB_W-1:0] lanes_of(req_t r, longint a);
    longint                  nbytes;
    int                      lo;
    int                      hi;
    logic   [AXI_STRB_W-1:0] m;
    nbytes = longint'(1) << r.size;
    lo     = int'(a % 64);
    hi     = int'(((a / nbytes) * nbytes) % 64 + nbytes - 1);
    m      = '0;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      m[i] = (i >= lo) && (i <= hi);
    end
    return m;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] rd_pattern(longint blk, int dom);
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < 16; k++) begin
      d[k*32+:32] = 32'(blk) * 32'h9E37_79B9 + 32'(k * 16 + dom);
    end
    return d;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] rand_data();
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < 16; k++) begin
      d[k*32+:32] = $urandom();
    end
    return d;
  endfunction

  // An AW chosen on a clear write flag must be taken, unless a burst of its
  // domain taken in the cycle the flag did not show uses up the margin, the
  // shared write queue lacks entries, or a long burst streams.
  function automatic bit aw_promise(req_t r, int taken_dom, int taken_beats);
    int beats;
    beats = r.len + 1;
    if (resp_of(r) != 0) begin
      return 1'b1;
    end
    if ((beats > int'(dom_cfg[r.dom].wr_cap)) || (beats > WQ_DEPTH)) begin
      return 1'b0;
    end
    for (int i = 0; i < w_bursts.size(); i++) begin
      if (w_bursts[i].long_burst) begin
        return 1'b0;
      end
    end
    if (beats + ((taken_dom == r.dom) ? taken_beats : 0) > int'(ctrl.wr_full_margin)) begin
      return 1'b0;
    end
    return beats <= WQ_DEPTH - wr_reserved_total - wr_queued_total;
  endfunction

  function automatic int wr_free_allow(int d);
    int f;
    f = int'(dom_cfg[d].wr_cap) - wr_reserved[d] - wr_queued[d];
    return (f < 0) ? 0 : f;
  endfunction

  // ===========================================================================
  // Periodic grid
  // ===========================================================================
  function automatic longint first_start(int k);
    return grid_origin + ((k == 0) ? longint'(ctrl.prd_period) : longint'(ctrl.prd_period / 2));
  endfunction

  function automatic bit period_start(int k, longint c);
    longint since;
    since = c - first_start(k);
    return (since >= 0) && ((since % longint'(ctrl.prd_period)) == 0);
  endfunction

  // Next period start of rank k at or after cycle c
  function automatic longint next_start(int k, longint c);
    longint n;
    n = first_start(k);
    while (n < c) n += longint'(ctrl.prd_period);
    return n;
  endfunction

  // A long burst may start in the first cycle of a period, the cycle after its
  // start or the enable cycle for period 0, and otherwise when the cycles from
  // c up to the next start, both counted, hold two cycles a beat and QUIET
  function automatic bit room_ok(int k, longint c, int beats);
    longint prev;
    longint first;
    prev  = next_start(k, c) - longint'(ctrl.prd_period);
    first = (prev >= first_start(k)) ? prev + 1 : grid_origin;
    if (c == first) begin
      return 1'b1;
    end
    return longint'(2 * beats + int'(ctrl.prd_quiet)) <= next_start(k, c) - c + 1;
  endfunction

  // Live caps saturate at the largest value of the build's field
  function automatic logic [WQ_CNT_W-1:0] wr_cap_of(int value);
    int top;
    top = (1 << WQ_CNT_W) - 1;
    return WQ_CNT_W'((value > top) ? top : value);
  endfunction

  // ===========================================================================
  // Acceptance bookkeeping
  // ===========================================================================
  task automatic ar_accepted(req_t r);
    int       resp;
    rd_beat_t b;
    resp = resp_of(r);
    ar_slots_used[r.dom]++;
    for (int n = 0; n <= r.len; n++) begin
      b.blk  = (beat_addr(r, n) >> 6) & ((longint'(1) << BLOCK_ADDR_W) - 1);
      b.dom  = r.dom;
      b.resp = resp;
      b.last = (n == r.len);
      b.id   = r.id;
      rd_enq_exp[r.dom].push_back(b);
      r_exp[r.id].push_back(b);
    end
  endtask

  // Rank of the first byte and of the first byte plus len beats of size
  function automatic bit rank_touched(req_t r, int k);
    longint unsigned first;
    longint unsigned last;
    first = r.addr & ~((longint'(1) << r.size) - 1);
    last  = first + (longint'(r.len) << r.size);
    return (((first >> RANK_BIT) & 1) == k) || (((last >> RANK_BIT) & 1) == k);
  endfunction

  task automatic aw_accepted(req_t r);
    aw_t a;
    int  beats;
    a.req        = r;
    a.resp       = resp_of(r);
    beats        = r.len + 1;
    a.long_burst = (a.resp == 0) && ((beats > int'(dom_cfg[r.dom].wr_cap)) || (beats > WQ_DEPTH));
    if (a.resp == 0) begin
      if (a.long_burst) begin
        if ((wr_reserved[r.dom] + wr_queued[r.dom]) != 0) begin
          fail($sformatf(
               "long AW of domain %0d taken with %0d writes held",
               r.dom,
               wr_reserved[r.dom] + wr_queued[r.dom]
               ));
        end
        if (dom_at_budget[r.dom]) begin
          fail($sformatf("long AW of domain %0d taken at budget", r.dom));
        end
        for (int k = 0; k < NUM_RANKS; k++) begin
          if (!rank_touched(r, k)) continue;
          if (off_phase[k*NUM_DOMAINS+r.dom]) begin
            fail($sformatf("long AW of domain %0d taken off phase in rank %0d", r.dom, k));
          end
          if (|at_quota_prev[r.dom*NUM_BANKS+k*BANKS_PER_RANK+:BANKS_PER_RANK]) begin
            fail($sformatf("long AW of domain %0d taken with a pair at quota in rank %0d", r.dom,
                           k));
          end
        end
        stat_long++;
      end else begin
        if (beats > wr_free_allow(r.dom)) begin
          fail($sformatf(
               "AW of %0d beats over the allowance %0d of domain %0d",
               beats,
               wr_free_allow(
                   r.dom
               ),
               r.dom
               ));
        end
        if (beats > WQ_DEPTH - wr_reserved_total - wr_queued_total) begin
          fail($sformatf("AW of %0d beats over the free write queue", beats));
        end
        wr_reserved[r.dom] += beats;
        wr_reserved_total += beats;
      end
    end
    w_bursts.push_back(a);
    b_exp_id.push_back(r.id);
    b_exp_resp.push_back(a.resp);
  endtask

  // ===========================================================================
  // Model of the bus and the queues
  // ===========================================================================
  task automatic clear_model();
    ar_q.delete();
    aw_q.delete();
    w_bursts.delete();
    w_beat = 0;
    aw_slots_used = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rd_enq_exp[d].delete();
      ar_slots_used[d] = 0;
      wr_reserved[d]   = 0;
      wr_queued[d]     = 0;
      rq_occ[d]        = 0;
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      r_exp[i].delete();
    end
    wr_enq_exp.delete();
    b_exp_id.delete();
    b_exp_resp.delete();
    b_ready_count     = 0;
    wr_reserved_total = 0;
    wr_queued_total   = 0;
    clear_pending     = 0;
    full_known        = 1'b0;
    rq_free.delete();
    wq_free.delete();
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq[e] = '{default: 0};
      rq_free.push_back(e);
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wq[e].valid    = 1'b0;
      wq[e].launched = 1'b0;
      wq_free.push_back(e);
    end
    rq_free.shuffle();
    wq_free.shuffle();
    rdb_due.delete();
    wr_free_q.delete();
    wq_launch_check = -1;
  endtask

  function automatic bit idle();
    if ((ar_q.size() != 0) || (aw_q.size() != 0) || arvalid || awvalid ||
        (w_bursts.size() != 0) || (wr_enq_exp.size() != 0) || (b_exp_id.size() != 0)) begin
      return 1'b0;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rd_enq_exp[d].size() != 0) begin
        return 1'b0;
      end
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      if (r_exp[i].size() != 0) begin
        return 1'b0;
      end
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq[e].valid) begin
        return 1'b0;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq[e].valid) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit       rst_n_nxt;
    rd_beat_t rb;
    wr_beat_t wb;
    aw_t      a;
    req_t     r;
    longint   addr;
    int       e;
    int       idx;

    cycle++;

    // Reset sequencing, owned here so the first cycle after reset is known
    rst_n_nxt = (reset_cycles == 0);
    if (reset_cycles > 0) begin
      reset_cycles--;
    end
    rst_n <= rst_n_nxt;
    in_first_cycle <= rst_n_nxt && !rst_n;

    if (!rst_n) begin
      if (awready || wready || arready || rvalid || bvalid) begin
        fail("port active during reset");
      end
      clear_model_keep_stimulus();
      aw_shown = -1;
    end else begin
      // ---------------------------------------------------------------------
      // Monitors
      // ---------------------------------------------------------------------
      if (in_first_cycle && check_first) begin
        first_ar_seen = arvalid && arready;
        first_aw_seen = awvalid && awready;
      end

      // Domain-full flags follow the counts of the previous cycle
      if (full_known) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (rd_domain_full[d] !== exp_rd_full[d]) begin
            fail($sformatf("rd_domain_full[%0d] is %0b", d, rd_domain_full[d]));
          end
          if (wr_domain_full[d] !== exp_wr_full[d]) begin
            fail($sformatf("wr_domain_full[%0d] is %0b", d, wr_domain_full[d]));
          end
        end
      end

      if (awvalid && !awready && aw_promised) begin
        fail($sformatf("AW of domain %0d refused with its write flag clear", aw_cur.dom));
      end
      if (arvalid && !arready && obey_rd_full) begin
        fail($sformatf("AR of domain %0d refused with the flag clear", ar_cur.dom));
      end
      if (arvalid && arready) begin
        ar_accepted(ar_cur);

        // The new enable is live from the cycle after the handshake, as after an apply point
        if (ar_cur.flip_enable) begin
          dom_cfg[ar_cur.dom].enable <= !dom_cfg[ar_cur.dom].enable;
          stat_flips++;
        end
      end
      if (awvalid && (aw_shown < 0)) begin
        aw_shown = cycle;
      end
      if (awvalid && awready) begin
        aw_accepted(aw_cur);
        aw_slots_used++;
        aw_taken = cycle;
        aw_shown_last = aw_shown;
        aw_shown = -1;
      end

      // W beat
      if (wvalid && wready) begin
        if (w_bursts.size() == 0) begin
          fail("W accepted with no AW");
        end else begin
          a    = w_bursts[0];
          addr = beat_addr(a.req, w_beat);
          if (a.resp == 0) begin
            wb.blk          = (addr >> 6) & ((longint'(1) << BLOCK_ADDR_W) - 1);
            wb.dom          = a.req.dom;
            wb.exempt       = a.long_burst;
            wb.last_of_long = a.long_burst && (w_beat == a.req.len);
            wb.data         = wdata;
            wb.strb         = wstrb & lanes_of(a.req, addr);
            wr_enq_exp.push_back(wb);
            if (a.long_burst) begin
              if (WQ_DEPTH - wr_reserved_total - wr_queued_total <= 0) begin
                fail("streaming W beat taken with no free entry");
              end
            end else begin
              wr_reserved[a.req.dom]--;
              wr_reserved_total--;
            end
            wr_queued[a.req.dom]++;
            wr_queued_total++;
          end else begin
            stat_err_beats++;
          end
          stat_w_beats++;
          if (w_beat == a.req.len) begin
            if (a.resp != 0) begin
              b_ready_count++;
            end
            void'(w_bursts.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // Read enqueue
      if (rd_enq_valid) begin
        if (!rd_enq_ready) begin
          fail("read enqueue while not ready");
        end
        if (!rd_dom_room[rd_enq_domain]) begin
          fail("read enqueue of a domain without room");
        end
        e = int'(rd_enq_entry);
        if (rd_enq_exp[rd_enq_domain].size() == 0) begin
          fail($sformatf("unexpected read enqueue for domain %0d", rd_enq_domain));
        end else begin
          rb = rd_enq_exp[rd_enq_domain].pop_front();
          if (rd_enq_err !== (rb.resp != 0)) begin
            fail($sformatf("read enqueue err %0b, expected resp %0d", rd_enq_err, rb.resp));
          end
          if ((rb.resp == 0) && (longint'(rd_enq_addr) != rb.blk)) begin
            fail($sformatf("read enqueue block %h, expected %h", rd_enq_addr, rb.blk));
          end
          if (rb.last) begin
            ar_slots_used[rb.dom]--;
          end
        end
        idx = -1;
        foreach (rq_free[i]) begin
          if (rq_free[i] == e) begin
            idx = i;
          end
        end
        if (idx < 0) begin
          fail($sformatf("read enqueue into busy entry %0d", e));
        end else begin
          rq_free.delete(idx);
        end
        rq[e].valid        = 1'b1;
        rq[e].blk          = longint'(rd_enq_addr);
        rq[e].dom          = int'(rd_enq_domain);
        rq[e].err          = rd_enq_err;
        rq[e].data_written = 1'b0;
        rq_occ[rd_enq_domain]++;
        if (!rd_enq_err) begin
          rdb_due.push_back('{entry: e, due: cycle + 2 + $urandom_range(rd_delay_max)});
        end
      end

      // Read entry release
      if (rd_free_valid) begin
        e = int'(rd_free_entry);
        if (!rq[e].valid) begin
          fail($sformatf("free of read entry %0d not allocated", e));
        end else if (!rq[e].err && !rq[e].data_written) begin
          fail($sformatf("free of read entry %0d before its data", e));
        end
        rq[e].valid = 1'b0;
        rq_occ[rq[e].dom]--;
        rq_free.push_back(e);
      end

      // R beat
      if (rvalid && rready) begin
        if (r_exp[rid].size() == 0) begin
          fail($sformatf("unexpected R beat of ID %0d", rid));
        end else begin
          rb = r_exp[rid].pop_front();
          if (rresp !== 2'(rb.resp)) begin
            fail($sformatf("RRESP %0d for ID %0d, expected %0d", rresp, rid, rb.resp));
          end
          if (rlast !== rb.last) begin
            fail($sformatf("RLAST %0b for ID %0d", rlast, rid));
          end
          if ((rb.resp == 0) && (rdata !== rd_pattern(rb.blk, rb.dom))) begin
            fail($sformatf("RDATA mismatch for ID %0d block %h", rid, rb.blk));
          end
          if ((rb.resp != 0) && (rdata !== '0)) begin
            fail($sformatf("RDATA not zero on error beat of ID %0d", rid));
          end
        end
        stat_r_beats++;
      end

      // Write enqueue
      if (wr_enq_valid) begin
        if (!wr_enq_ready) begin
          fail("write enqueue while not ready");
        end
        e = int'(wr_enq_entry);
        if (wr_enq_exp.size() == 0) begin
          fail("unexpected write enqueue");
        end else begin
          wb = wr_enq_exp.pop_front();
          if ((longint'(wr_enq_addr) != wb.blk) || (int'(wr_enq_domain) != wb.dom) ||
              (wr_enq_exempt !== wb.exempt)) begin
            fail($sformatf(
                 "write enqueue %h/%0d/%0b, expected %h/%0d/%0b",
                 wr_enq_addr,
                 wr_enq_domain,
                 wr_enq_exempt,
                 wb.blk,
                 wb.dom,
                 wb.exempt
                 ));
          end
          if (wb.last_of_long) begin
            clear_pending++;
          end
          idx = -1;
          for (int i = 0; i < wq_free.size(); i++) begin
            if (wq_free[i] == e) begin
              idx = i;
            end
          end
          if (idx >= 0) begin
            wq_free.delete(idx);
          end else begin
            fail($sformatf("write enqueue into busy entry %0d", e));
          end
          wq[e].valid    = 1'b1;
          wq[e].beat     = wb;
          wq[e].launched = 1'b0;
          wq[e].due      = cycle + 1 + $urandom_range(wr_delay_max);
        end
      end

      if (wr_exempt_clear) begin
        if (clear_pending == 0) begin
          fail("exempt clear with no long burst finished");
        end else begin
          clear_pending--;
        end
      end

      // Write data launch check, one cycle after the buffer read
      if (wq_launch_check >= 0) begin
        wb = wq[wq_launch_check].beat;
        if ((wdb_rd_data !== wb.data) || (wdb_rd_mask !== ~wb.strb)) begin
          fail($sformatf("write data buffer entry %0d mismatch", wq_launch_check));
        end
        wr_free_q.push_back(wq_launch_check);
        wq_launch_check = -1;
      end
      if (wdb_rd_valid) begin
        wq_launch_check = int'(wdb_rd_entry);
      end

      if (wr_free_valid) begin
        wr_queued[wr_free_domain]--;
        wr_queued_total--;
      end

      // B response
      if (bvalid && bready) begin
        aw_slots_used--;
        if (b_exp_id.size() == 0) begin
          fail("unexpected B");
        end else begin
          if ((int'(bid) != b_exp_id[0]) || (int'(bresp) != b_exp_resp[0])) begin
            fail($sformatf("B %0d/%0d, expected %0d/%0d", bid, bresp, b_exp_id[0], b_exp_resp[0]));
          end
          if (b_ready_count == 0) begin
            fail("B before the burst was in the write queue");
          end else begin
            b_ready_count--;
          end
          void'(b_exp_id.pop_front());
          void'(b_exp_resp.pop_front());
        end
      end
    end

    // A good burst is complete for B once its last beat is in the queue
    if (rst_n && wr_enq_valid && last_enq_of_burst()) begin
      b_ready_count++;
    end

    // Next cycle's flags, from the counts after this cycle
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      exp_rd_full[d] = ar_slots_used[d] >= AR_SLOTS_PER_DOMAIN - 2;
      exp_wr_full[d] = (wr_free_allow(d) < int'(ctrl.wr_full_margin)) || dom_at_budget[d] ||
          (AW_SLOTS - aw_slots_used < AW_FULL_FREE);
    end
    full_known = rst_n;
    at_quota_prev = at_quota;

    // -----------------------------------------------------------------------
    // Drivers
    // -----------------------------------------------------------------------
    if (!rst_n_nxt) begin
      arvalid       <= 1'b0;
      awvalid       <= 1'b0;
      wvalid        <= 1'b0;
      rready        <= 1'b0;
      bready        <= 1'b0;
      rd_enq_ready  <= 1'b0;
      wr_enq_ready  <= 1'b0;
      rd_dom_room   <= '0;
      rdb_wr_valid  <= 1'b0;
      wdb_rd_valid  <= 1'b0;
      wr_free_valid <= 1'b0;
      dom_at_budget <= '0;
      at_quota      <= '0;
      off_phase     <= '0;
      enable_r      <= 1'b0;
      quota_clear   <= '0;
    end else begin
      // AR
      if (!arvalid || (arready && rst_n)) begin
        arvalid <= 1'b0;
        idx = -1;
        if ((ar_q.size() != 0) && ($urandom_range(99) < p_ar)) begin
          if (!obey_rd_full) begin
            idx = 0;
          end else begin
            // Hold back the ARs of a domain flagged full
            for (int i = 0; i < ar_q.size(); i++) begin
              if (!rd_domain_full[ar_q[i].dom] && (idx < 0)) begin
                idx = i;
              end
            end
          end
        end
        if (idx >= 0) begin
          ar_cur = ar_q[idx];
          ar_q.delete(idx);
          arvalid <= 1'b1;
          arid    <= AXI_ID_W'(ar_cur.id);
          araddr  <= AXI_ADDR_W'(ar_cur.addr);
          arlen   <= AXI_LEN_W'(ar_cur.len);
          arsize  <= 3'(ar_cur.size);
          arburst <= 2'(ar_cur.burst);
          arlock  <= ar_cur.lock;
          aruser  <= AXI_USER_W'(ar_cur.dom);
        end
      end

      // AW
      if (!awvalid || (awready && rst_n)) begin
        int taken_dom;
        int taken_beats;
        taken_dom   = (awvalid && awready && rst_n) ? aw_cur.dom : -1;
        taken_beats = aw_cur.len + 1;
        awvalid <= 1'b0;
        aw_promised = 1'b0;
        idx         = -1;
        if ((aw_q.size() != 0) && ($urandom_range(99) < p_aw)) begin
          if (!obey_wr_full) begin
            idx = 0;
          end else begin
            for (int i = 0; i < aw_q.size(); i++) begin
              if (!wr_domain_full[aw_q[i].dom] && (idx < 0)) begin
                idx = i;
              end
            end
            // A domain whose flag stays set still gets its AWs out now and then
            if ((idx < 0) && ($urandom_range(99) < 10)) begin
              idx = -2;
            end
          end
        end
        if (idx != -1) begin
          if (idx == -2) begin
            aw_cur = aw_q.pop_front();
          end else begin
            aw_cur = aw_q[idx];
            aw_q.delete(idx);
            aw_promised = obey_wr_full && aw_promise(aw_cur, taken_dom, taken_beats);
            stat_promised += int'(aw_promised);
          end
          awvalid <= 1'b1;
          awid    <= AXI_ID_W'(aw_cur.id);
          awaddr  <= AXI_ADDR_W'(aw_cur.addr);
          awlen   <= AXI_LEN_W'(aw_cur.len);
          awsize  <= 3'(aw_cur.size);
          awburst <= 2'(aw_cur.burst);
          awlock  <= aw_cur.lock;
          awuser  <= AXI_USER_W'(aw_cur.dom);
        end
      end

      // W, for accepted AWs only
      if (!wvalid || (wready && rst_n)) begin
        wvalid <= 1'b0;
        if ((w_bursts.size() != 0) && ($urandom_range(99) < p_w)) begin
          wvalid <= 1'b1;
          wdata  <= rand_data();
          wstrb  <= {$urandom(), $urandom()};
          wlast  <= (w_beat == w_bursts[0].req.len);
        end
      end

      rready <= ($urandom_range(99) < p_rready);
      bready <= ($urandom_range(99) < p_bready);

      // Read queue side
      rd_enq_ready <= (rq_free.size() != 0) && ($urandom_range(99) < p_rq_ready);
      if (rq_free.size() != 0) begin
        rd_enq_entry <= RQ_IDX_W'(rq_free[$urandom_range(rq_free.size()-1)]);
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        rd_dom_room[d] <= (rq_occ[d] < rd_cap) && ($urandom_range(99) < p_room) &&
            (d != room_off_dom);
      end
      rdb_wr_valid <= 1'b0;
      idx = -1;
      for (int i = 0; i < rdb_due.size(); i++) begin
        if ((rdb_due[i].due <= cycle) && (idx < 0)) begin
          idx = i;
        end
      end
      if (idx >= 0) begin
        e = rdb_due[idx].entry;
        rdb_wr_valid <= 1'b1;
        rdb_wr_entry <= RQ_IDX_W'(e);
        rdb_wr_data  <= rd_pattern(rq[e].blk, rq[e].dom);
        rq[e].data_written = 1'b1;
        rdb_due.delete(idx);
      end

      // Activation budget, quota and phase flags
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        dom_at_budget[d] <= budget_doms[d] && ($urandom_range(3) == 0);
        for (int k = 0; k < NUM_RANKS; k++) begin
          off_phase[k*NUM_DOMAINS+d] <= (periodic_doms[d] && ($urandom_range(3) == 0)) ||
                                        off_phase_hold[k*NUM_DOMAINS+d];
          for (int b = 0; b < BANKS_PER_RANK; b++) begin
            at_quota[d*NUM_BANKS+k*BANKS_PER_RANK+b] <=
                periodic_doms[d] && ($urandom_range(255) == 0);
          end
        end
      end

      // Enable and the quota clears of the periodic grid for the next cycle.
      // Every disabled cycle clears, then each rank clears at its period
      // starts, e + k x P for rank 0 and e + P / 2 + k x P for rank 1.
      enable_r <= enable_req;
      if (enable_req && !enable_r) begin
        grid_origin = cycle + 1;
      end
      for (int k = 0; k < NUM_RANKS; k++) begin
        quota_clear[k] <= ctrl.periodic && (!enable_req || period_start(k, cycle + 1));
      end

      // Write queue side
      // The write queue is ready whenever an entry is free
      wr_enq_ready <= (wq_free.size() != 0);
      if (wq_free.size() != 0) begin
        wr_enq_entry <= WQ_IDX_W'(wq_free[$urandom_range(wq_free.size()-1)]);
      end
      wdb_rd_valid <= 1'b0;
      for (int k = 0; k < WQ_DEPTH; k++) begin
        if (wq[k].valid && !wq[k].launched && (wq[k].due <= cycle)) begin
          wdb_rd_valid <= 1'b1;
          wdb_rd_entry <= WQ_IDX_W'(k);
          wq[k].launched = 1'b1;
          break;
        end
      end
      wr_free_valid <= 1'b0;
      if (wr_free_q.size() != 0) begin
        e = wr_free_q.pop_front();
        wr_free_valid  <= 1'b1;
        wr_free_domain <= domain_t'(wq[e].beat.dom);
        wq[e].valid = 1'b0;
        wq_free.push_back(e);
      end
    end
  end

  function automatic bit last_enq_of_burst();
    if (w_enq_left.size() == 0) begin
      return 1'b0;
    end
    w_enq_left[0]--;
    if (w_enq_left[0] == 0) begin
      void'(w_enq_left.pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_model_keep_stimulus();
    req_t keep_ar[$];
    req_t keep_aw[$];
    keep_ar = ar_q;
    keep_aw = aw_q;
    clear_model();
    ar_q = keep_ar;
    aw_q = keep_aw;
    w_enq_left.delete();
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic req_t make_req(int dom, int id, longint addr, int len, int size, int burst);
    req_t r;
    r.dom   = dom;
    r.id    = id;
    r.addr  = addr;
    r.len   = len;
    r.size  = size;
    r.burst = burst;
    r.lock  = ($urandom_range(9) == 0);
    r.flip_enable = 1'b0;
    return r;
  endfunction

  function automatic req_t rand_req(int doms, int ids, int max_len, int err_pct);
    req_t   r;
    int     dom;
    int     size;
    int     burst;
    int     len;
    longint addr;
    dom   = $urandom_range(doms - 1);
    size  = ($urandom_range(3) == 0) ? $urandom_range(6) : 6;
    burst = $urandom_range(2);
    case (burst)
      0: len = $urandom_range(max_len - 1);
      1: len = ($urandom_range(3) == 0) ? $urandom_range(max_len - 1) : $urandom_range(3);
      default: len = (1 << $urandom_range(1, 4)) - 1;
    endcase
    addr = {$urandom(), $urandom()} & (MEM_LIMIT - 1);
    addr = addr & ~longint'(32'h0003_F000);
    if (burst == 2) begin
      addr = addr & ~((longint'(1) << size) - 1);
    end
    if ($urandom_range(99) < err_pct) begin
      case ($urandom_range(
          5
      ))
        0: addr = addr | (longint'(1) << (34 + $urandom_range(5)));
        1: begin
          burst = 1;
          addr  = MEM_LIMIT - 64 * ($urandom_range(3) + 1);
          size  = 6;
          len   = $urandom_range(4, 7);
        end
        2: burst = 3;
        3: begin
          burst = 2;
          len   = $urandom_range(1) ? 2 : 5;
        end
        4: size = 7;
        default: dom = 5;
      endcase
    end
    r = make_req(dom, $urandom_range(ids - 1), addr, len, size, burst);
    return r;
  endfunction

  task automatic queue_random(int n_rd, int n_wr, int doms, int ids, int max_len, int err_pct);
    for (int i = 0; i < n_rd; i++) begin
      ar_q.push_back(rand_req(doms, ids, max_len, err_pct));
    end
    for (int i = 0; i < n_wr; i++) begin
      aw_q.push_back(rand_req(doms, ids, max_len, err_pct));
    end
  endtask

  // Every good write burst adds its beat count to the completion tracker
  always @(posedge clk) begin
    if (rst_n && awvalid && awready && (resp_of(aw_cur) == 0)) begin
      w_enq_left.push_back(aw_cur.len + 1);
    end
  end

  task automatic wait_idle(string what);
    int n;
    n = 0;
    while (!idle() && (n < DRAIN_LIMIT)) begin
      @(posedge clk);
      n++;
    end
    if (!idle()) begin
      fail($sformatf("hang while draining %s", what));
    end
    repeat (20) @(posedge clk);
    if (clear_pending != 0) begin
      fail("exempt clear missing");
    end
  endtask

  task automatic apply_reset(int n);
    reset_cycles = n;
    @(posedge clk);
    while (reset_cycles != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic default_config();
    ctrl = '0;
    ctrl.wr_full_margin = 6'd4;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d] = DOM_CFG_RESET;
    end
    budget_doms  = '0;
    periodic_doms = '0;
    p_ar         = 100;
    p_aw         = 100;
    p_w          = 100;
    p_rready     = 100;
    p_bready     = 100;
    p_rq_ready   = 100;
    p_room       = 100;
    rd_cap       = 16;
    obey_rd_full = 1'b0;
    obey_wr_full = 1'b0;
    aw_promised  = 1'b0;
    room_off_dom = -1;
  endtask

  task automatic random_backpressure();
    p_ar       = 30 + $urandom_range(70);
    p_aw       = 30 + $urandom_range(70);
    p_w        = 30 + $urandom_range(70);
    p_rready   = 30 + $urandom_range(70);
    p_bready   = 30 + $urandom_range(70);
    p_rq_ready = 50 + $urandom_range(50);
    p_room     = 50 + $urandom_range(50);
    rd_cap     = 2 + $urandom_range(14);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic t_basic();
    for (int i = 0; i < 40; i++) begin
      ar_q.push_back(make_req(i % 4, i % 3, 64 * longint'(i * 97), 0, 6, 1));
      aw_q.push_back(make_req(i % 4, i % 3, 64 * longint'(i * 89), i % 4, 6, 1));
    end
    wait_idle("basic");
  endtask

  // Every burst type, size and length corner
  task automatic t_bursts();
    int lens[] = '{0, 1, 3, 7, 15, 16, 63, 255};
    for (int burst = 0; burst < 3; burst++) begin
      for (int size = 0; size <= 6; size++) begin
        foreach (lens[k]) begin
          int     len;
          longint addr;
          len = lens[k];
          if ((burst == 2) && !(len inside {1, 3, 7, 15})) begin
            continue;
          end
          if ((size == 6) && (len > 31) && (burst == 1)) begin
            len = 31;
          end
          addr = 64'h1_2345_6000 + longint'(size * 1024 + k * 64);
          if (burst != 2) begin
            addr = addr + longint'($urandom_range(63));
          end else begin
            addr = addr + (longint'($urandom_range(15)) << size);
          end
          ar_q.push_back(make_req(size % 3, burst * 8 + size, addr, len, size, burst));
          aw_q.push_back(make_req(size % 3, burst * 8 + size, addr, len, size, burst));
        end
      end
      wait_idle("bursts");
    end
    dom_cfg[1].wr_cap = wr_cap_of(32);
    dom_cfg[2].wr_cap = wr_cap_of(32);
    p_rready          = 60;
    p_w               = 70;
    queue_random(150, 150, 3, 4, 64, 0);
    wait_idle("random bursts");
  endtask

  // Each error type mixed with good beats of the same ID
  task automatic t_errors();
    dom_cfg[5].enable = 1'b0;
    for (int i = 0; i < 6; i++) begin
      int id;
      id = 7;
      ar_q.push_back(make_req(1, id, 64'h100, 3, 6, 1));
      aw_q.push_back(make_req(1, id, 64'h100, 3, 6, 1));
      case (i)
        0: begin
          ar_q.push_back(make_req(2, id, 64'h40_0000_0000, 3, 6, 1));
          aw_q.push_back(make_req(2, id, 64'h40_0000_0000, 3, 6, 1));
        end
        1: begin
          ar_q.push_back(make_req(2, id, MEM_LIMIT - 128, 3, 6, 1));
          aw_q.push_back(make_req(2, id, MEM_LIMIT - 128, 3, 6, 1));
        end
        2: begin
          ar_q.push_back(make_req(5, id, 64'h200, 1, 6, 1));
          aw_q.push_back(make_req(5, id, 64'h200, 1, 6, 1));
        end
        3: begin
          ar_q.push_back(make_req(2, id, 64'h300, 2, 6, 3));
          aw_q.push_back(make_req(2, id, 64'h300, 2, 6, 3));
        end
        4: begin
          ar_q.push_back(make_req(3, id, 64'h400, 4, 6, 2));
          aw_q.push_back(make_req(3, id, 64'h400, 4, 6, 2));
        end
        default: begin
          ar_q.push_back(make_req(3, id, 64'h500, 1, 7, 1));
          aw_q.push_back(make_req(3, id, 64'h500, 1, 7, 1));
        end
      endcase
      ar_q.push_back(make_req(3, id, 64'h140, 2, 6, 1));
      aw_q.push_back(make_req(3, id, 64'h140, 2, 6, 1));
    end
    // The last INCR beat just below the limit is fine, one more is DECERR
    ar_q.push_back(make_req(0, 9, MEM_LIMIT - 256, 3, 6, 1));
    ar_q.push_back(make_req(0, 9, MEM_LIMIT - 256, 4, 6, 1));
    aw_q.push_back(make_req(0, 9, MEM_LIMIT - 256, 3, 6, 1));
    aw_q.push_back(make_req(0, 9, MEM_LIMIT - 256, 4, 6, 1));
    wait_idle("directed errors");
    random_backpressure();
    queue_random(300, 300, 6, 4, 16, 30);
    wait_idle("random errors");
  endtask

  task automatic t_random();
    for (int round = 0; round < 4; round++) begin
      random_backpressure();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        dom_cfg[d].wr_cap = wr_cap_of(4 + $urandom_range(12));
      end
      queue_random(400, 400, NUM_DOMAINS, 16, 16, 5);
      wait_idle("random");
    end
  endtask

  // Reset in mid-traffic, then an AR and an AW in the first cycle after it
  task automatic t_reset();
    for (int round = 0; round < 6; round++) begin
      random_backpressure();
      queue_random(200, 200, 8, 8, 16, 10);
      repeat (50 + $urandom_range(300)) @(posedge clk);
      ar_q.delete();
      aw_q.delete();
      ar_q.push_back(make_req(3, 1, 64'h4000, 0, 6, 1));
      aw_q.push_back(make_req(3, 1, 64'h4000, 0, 6, 1));
      p_ar = 100;
      p_aw = 100;
      check_first = 1'b1;
      first_ar_seen = 1'b0;
      first_aw_seen = 1'b0;
      apply_reset(1 + $urandom_range(4));
      repeat (2) @(posedge clk);
      if (!first_ar_seen || !first_aw_seen) begin
        fail("AR or AW not taken in the first cycle after reset");
      end
      check_first = 1'b0;
      wait_idle("after reset");
    end
  endtask

  // Same ID across domains while one domain has no room
  task automatic t_id_order();
    room_off_dom = 2;
    for (int i = 0; i < 12; i++) begin
      ar_q.push_back(make_req(2, 5, 64'h1000 + 64 * longint'(i), 3, 6, 1));
      ar_q.push_back(make_req(i % 2, 5, 64'h8000 + 64 * longint'(i), 1, 6, 1));
      ar_q.push_back(make_req(i % 2, 6, 64'h9000 + 64 * longint'(i), 1, 6, 1));
    end
    repeat (300) @(posedge clk);
    room_off_dom = -1;
    wait_idle("id order");
    for (int round = 0; round < 3; round++) begin
      random_backpressure();
      p_rready = 20;
      queue_random(300, 0, 4, 2, 8, 10);
      wait_idle("id order random");
    end
  endtask

  // Domain-full flags, and a fabric that obeys the read flag is never refused
  task automatic t_domain_full();
    obey_rd_full        = 1'b1;
    obey_wr_full        = 1'b1;
    p_rq_ready          = 30;
    rd_cap              = 2;
    ctrl.wr_full_margin = 6'd3;
    for (int d = 0; d < 4; d++) begin
      dom_cfg[d].wr_cap = WQ_CNT_W'(2 + 2 * d);
    end
    budget_doms = 16'h000F;
    queue_random(400, 300, 4, 8, 4, 5);
    repeat (600) @(posedge clk);
    budget_doms = '0;
    wait_idle("domain full");
  endtask

  // Bursts longer than the write cap stream with exempt entries
  task automatic t_long_burst();
    dom_cfg[1].wr_cap = 6'd4;
    dom_cfg[2].wr_cap = 6'd8;
    for (int i = 0; i < 6; i++) begin
      aw_q.push_back(make_req(2, 3, 64'h2000, 3, 6, 1));
      aw_q.push_back(make_req(1, 4, 64'h10000 * longint'(i), 15 + 16 * i, 6, 1));
      aw_q.push_back(make_req(1, 4, 64'h3000, 2, 6, 1));
      aw_q.push_back(make_req(1, 4, 64'h3000, 99, 0, 0));
    end
    wr_delay_max = 60;
    budget_doms  = 16'h0002;
    wait_idle("long bursts");
    budget_doms  = '0;

    // The same bursts against quota and phase bits of both ranks
    for (int i = 0; i < 6; i++) begin
      aw_q.push_back(make_req(2, 3, 64'h2000, 3, 6, 1));
      aw_q.push_back(make_req(1, 4, 64'h1FE00 + 64'h20000 * longint'(i), 15 + 16 * i, 6, 1));
      aw_q.push_back(make_req(1, 4, 64'h3000, 2, 6, 1));
    end
    periodic_doms = 16'h0002;
    wait_idle("long bursts in periodic mode");
    periodic_doms = '0;
    wr_delay_max = 20;
    random_backpressure();
    queue_random(0, 200, 3, 4, 40, 5);
    wait_idle("long random");
  endtask

  // Domain enable toggled in the cycle after an AR handshake
  task automatic flip_ar(int dom, int id, longint addr, int len);
    req_t r;
    r = make_req(dom, id, addr, len, 6, 1);
    r.flip_enable = 1'b1;
    ar_q.push_back(r);
    flip_count++;
  endtask

  task automatic t_enable_change();
    req_t r;

    // Enabled at the handshake and disabled after it, then the reverse
    flip_ar(2, 1, 64'h1000, 3);
    wait_idle("enable drop after AR");
    if (dom_cfg[2].enable) begin
      fail("enable of domain 2 not dropped");
    end
    flip_ar(2, 1, 64'h1100, 3);
    wait_idle("enable rise after AR");
    if (!dom_cfg[2].enable) begin
      fail("enable of domain 2 not raised");
    end

    // Back to back, so each AR is taken in the cycle its predecessor toggled
    for (int i = 0; i < 4; i++) begin
      flip_ar(3, 2, 64'h2000 + 64 * longint'(i), i);
    end
    ar_q.push_back(make_req(3, 2, 64'h2400, 1, 6, 1));
    wait_idle("back-to-back toggles");

    // Another domain between toggles
    flip_ar(4, 3, 64'h3000, 1);
    ar_q.push_back(make_req(5, 3, 64'h3100, 1, 6, 1));
    ar_q.push_back(make_req(4, 3, 64'h3200, 0, 6, 1));
    flip_ar(4, 3, 64'h3300, 0);
    ar_q.push_back(make_req(4, 3, 64'h3400, 2, 6, 1));
    wait_idle("toggles between domains");

    // DECERR outranks the enable either way
    flip_ar(6, 4, 64'h40_0000_0000, 1);
    flip_ar(6, 4, 64'h80_0000_1000, 1);
    wait_idle("toggles on DECERR");

    // Random traffic with toggles on a third of the ARs
    for (int round = 0; round < 3; round++) begin
      random_backpressure();
      for (int i = 0; i < 300; i++) begin
        r = rand_req(4, 4, 8, 5);
        if ($urandom_range(2) == 0) begin
          r.flip_enable = 1'b1;
          flip_count++;
        end
        ar_q.push_back(r);
      end
      queue_random(0, 150, 4, 4, 8, 5);
      wait_idle("random toggles");
    end

    if (stat_flips != flip_count) begin
      fail($sformatf("%0d enable toggles for %0d marked ARs", stat_flips, flip_count));
    end
    $display("STATS %s enable_toggles=%0d", test_name, stat_flips);
  endtask

  // Time left in the RFM period before a long burst in periodic mode. Each
  // trial restarts the grid, presents one long AW of domain 0 at a chosen
  // cycle and expects it taken in the first cycle from then on in which every
  // rank it covers has room.
  task automatic period_trial(int period, int quiet, int beats, longint addr, int start_rank,
                              int start_period, int lead);
    req_t   r;
    longint target;
    longint expected;
    bit     ok;

    @(negedge clk);
    enable_req      = 1'b0;
    ctrl.prd_period = CYC_W'(period);
    ctrl.prd_quiet  = 8'(quiet);
    repeat (3) @(negedge clk);
    enable_req = 1'b1;
    repeat (2) @(negedge clk);

    // Presented in cycle target, lead cycles ahead of the rank's period
    // start, and no earlier than three cycles after enable
    target = first_start(start_rank) + longint'(start_period) * longint'(period) - longint'(lead);
    if (target < grid_origin + 3) begin
      target = grid_origin + 3;
    end
    while (cycle < target - 2) @(negedge clk);
    r = make_req(0, 1, addr, beats - 1, 6, 1);
    r.lock = 1'b0;
    aw_q.push_back(r);
    aw_taken = -1;
    wait_idle("period trial");

    expected = aw_shown_last;
    ok       = 1'b0;
    while (!ok && (expected < aw_shown_last + 4 * longint'(period))) begin
      ok = 1'b1;
      for (int k = 0; k < NUM_RANKS; k++) begin
        if (rank_touched(r, k) && !room_ok(k, expected, beats)) ok = 1'b0;
      end
      if (!ok) expected++;
    end
    if (!ok) begin
      fail($sformatf("trial of %0d beats at %h has no cycle with room", beats, addr));
    end
    if (aw_shown_last != target) begin
      fail($sformatf("AW presented in cycle %0d, planned %0d", aw_shown_last, target));
    end
    if (aw_taken != expected) begin
      fail($sformatf(
           "%0d-beat AW at %h presented %0d cycles after enable taken after %0d, expected after %0d (period %0d, quiet %0d)",
           beats, addr, target - grid_origin, aw_taken - grid_origin, expected - grid_origin,
           period, quiet));
    end
    stat_room_trials++;
  endtask

  task automatic t_period_room();
    longint rank_base[NUM_RANKS];
    longint straddle;

    for (int k = 0; k < NUM_RANKS; k++) begin
      rank_base[k] = (longint'(k) << RANK_BIT) + 64'h1_0000_0000;
    end
    straddle = (longint'(1) << RANK_BIT) - 64'h100;
    ctrl.periodic = 1'b1;
    dom_cfg[0].wr_cap = wr_cap_of(2);

    // 8 beats in period 0 of rank 1, 20 cycles before its first start
    period_trial(682, 32, 8, rank_base[1], 1, 0, 20);

    // Around the last cycle with room, in periods 0 and 1 of each rank
    for (int k = 0; k < NUM_RANKS; k++) begin
      for (int n = 0; n < 2; n++) begin
        for (int delta = -2; delta <= 2; delta++) begin
          int beats;
          beats = 3 + $urandom_range(40);
          period_trial(682, 32, beats, rank_base[k], k, n, 2 * beats + 32 - 1 + delta);
        end
      end
    end

    // Other periods and quiet windows, bursts over both ranks, and bursts
    // longer than the period, which start only in a period's first cycle
    for (int i = 0; i < 12; i++) begin
      int period;
      int quiet;
      int beats;
      int k;
      period = 100 + $urandom_range(900);
      quiet  = $urandom_range(255);
      beats  = 3 + $urandom_range(60);
      k      = $urandom_range(NUM_RANKS - 1);

      // A burst over both ranks needs room in each, which the grids offer
      // together only within half a period
      if (i % 3 == 0) begin
        quiet = $urandom_range(period / 4);
        beats = 3 + $urandom_range((period / 2 - quiet) / 2 - 4);
      end
      period_trial(period, quiet, beats, (i % 3 == 0) ? straddle : rank_base[k], k,
                   $urandom_range(2), $urandom_range(2 * beats + quiet + 10));
    end
    period_trial(200, 40, 100, rank_base[1], 1, 0, 30);
    period_trial(200, 40, 100, rank_base[0], 0, 1, 1);
    enable_req = 1'b0;
    ctrl.periodic = 1'b0;
    $display("STATS %s trials=%0d", test_name, stat_room_trials);
  endtask

  // Long bursts are placed in ranks by the rank bit of the build's map. The
  // other candidate bit is set in the opposite way, so that a wrong bit
  // places every burst in the other rank.
  task automatic t_rank_bit();
    longint rank_addr[NUM_RANKS];
    int     other_bit;

    other_bit = (RANK_BIT == 17) ? 14 : 17;
    for (int k = 0; k < NUM_RANKS; k++) begin
      rank_addr[k] = (longint'(k) << RANK_BIT) | (longint'(1 - k) << other_bit) | 64'h2_0000_0000;
    end
    dom_cfg[1].wr_cap = wr_cap_of(4);
    for (int k = 0; k < NUM_RANKS; k++) begin
      off_phase_hold = '0;
      off_phase_hold[(1-k)*NUM_DOMAINS+1] = 1'b1;
      for (int i = 0; i < 4; i++) begin
        aw_q.push_back(make_req(1, 2, rank_addr[k] + 64 * longint'(i), 15 + 8 * i, 6, 1));
      end
      wait_idle($sformatf("long bursts to rank %0d with rank %0d off phase", k, 1 - k));
      stat_room_trials++;

      // Off phase in its own rank, a burst waits until the phase returns
      off_phase_hold = '0;
      off_phase_hold[k*NUM_DOMAINS+1] = 1'b1;
      aw_q.push_back(make_req(1, 2, rank_addr[k], 15, 6, 1));
      repeat (200) @(posedge clk);
      off_phase_hold = '0;
      wait_idle("long burst after its phase returns");
      stat_room_trials++;
    end
    $display("STATS %s rank_bit=%0d trials=%0d", test_name, RANK_BIT, stat_room_trials);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "t_basic";
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end

    errors = 0;
    cycle  = 0;
    default_config();
    clear_model();
    while (reset_cycles != 0) begin
      @(posedge clk);
    end

    case (test_name)
      "t_basic":         t_basic();
      "t_bursts":        t_bursts();
      "t_errors":        t_errors();
      "t_random":        t_random();
      "t_reset":         t_reset();
      "t_id_order":      t_id_order();
      "t_domain_full":   t_domain_full();
      "t_long_burst":    t_long_burst();
      "t_enable_change": t_enable_change();
      "t_period_room":   t_period_room();
      "t_rank_bit":      t_rank_bit();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase

    $display("STATS %s r_beats=%0d w_beats=%0d err_w_beats=%0d long=%0d promised_aw=%0d cycles=%0d",
             test_name, stat_r_beats, stat_w_beats, stat_err_beats, stat_long, stat_promised, cycle);
    report();
    $finish;
  end

endmodule
