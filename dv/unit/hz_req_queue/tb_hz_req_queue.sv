// =============================================================================
// tb_hz_req_queue.sv : request queue unit testbench
// =============================================================================

module tb_hz_req_queue;

  import hz_pkg::*;

  localparam int BLK_W = BLOCK_ADDR_W;
  localparam int PAIRS = NUM_DOMAINS * NUM_BANKS;
  localparam int PHASES = NUM_RANKS * NUM_DOMAINS;
  localparam int TICK_SLACK = 33;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                        clk;
  logic                        rst_n;
  dom_cfg_t                    dom_cfg             [NUM_DOMAINS];
  int                          rd_cap_seen         [NUM_DOMAINS];

  logic                        rd_enq_valid;
  logic      [      BLK_W-1:0] rd_enq_addr;
  domain_t                     rd_enq_domain;
  logic                        rd_enq_err;
  logic                        rd_enq_ready;
  logic      [   RQ_IDX_W-1:0] rd_enq_entry;
  logic      [NUM_DOMAINS-1:0] rd_dom_room;

  logic                        wr_enq_valid;
  logic      [      BLK_W-1:0] wr_enq_addr;
  domain_t                     wr_enq_domain;
  logic                        wr_enq_exempt;
  logic                        wr_exempt_clear;
  logic                        wr_enq_ready;
  logic      [   WQ_IDX_W-1:0] wr_enq_entry;

  logic                        rd_free_valid;
  logic      [   RQ_IDX_W-1:0] rd_free_entry;
  logic                        wr_free_valid;
  logic      [   WQ_IDX_W-1:0] wr_free_entry;

  issued_t                     issued0;
  issued_t                     issued1;

  logic      [      PAIRS-1:0] at_budget;
  logic                        throttle_set_valid;
  domain_t                     throttle_set_domain;
  bank_idx_t                   throttle_set_bank;
  logic                        interval_start;
  logic      [      PAIRS-1:0] at_quota;
  logic                        quota_set_valid;
  domain_t                     quota_set_domain;
  bank_idx_t                   quota_set_bank;
  logic      [  NUM_RANKS-1:0] quota_clear;
  logic      [     PHASES-1:0] off_phase;

  entry_t                      rq_entry            [   RQ_DEPTH];
  entry_t                      wq_entry            [   WQ_DEPTH];
  logic      [   RQ_DEPTH-1:0] rq_older            [   RQ_DEPTH];
  logic      [   WQ_DEPTH-1:0] wq_older            [   WQ_DEPTH];
  logic      [   RQ_CNT_W-1:0] rq_count;
  logic      [   WQ_CNT_W-1:0] wq_count;
  logic      [NUM_DOMAINS-1:0] wr_dom_at_cap;
  logic      [  NUM_RANKS-1:0] rank_pending;

  hz_req_queue u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_dom_cfg            (dom_cfg),
      .i_rd_enq_valid       (rd_enq_valid),
      .i_rd_enq_addr        (rd_enq_addr),
      .i_rd_enq_domain      (rd_enq_domain),
      .i_rd_enq_err         (rd_enq_err),
      .o_rd_enq_ready       (rd_enq_ready),
      .o_rd_enq_entry       (rd_enq_entry),
      .o_rd_dom_room        (rd_dom_room),
      .i_wr_enq_valid       (wr_enq_valid),
      .i_wr_enq_addr        (wr_enq_addr),
      .i_wr_enq_domain      (wr_enq_domain),
      .i_wr_enq_exempt      (wr_enq_exempt),
      .i_wr_exempt_clear    (wr_exempt_clear),
      .o_wr_enq_ready       (wr_enq_ready),
      .o_wr_enq_entry       (wr_enq_entry),
      .i_rd_free_valid      (rd_free_valid),
      .i_rd_free_entry      (rd_free_entry),
      .i_wr_free_valid      (wr_free_valid),
      .i_wr_free_entry      (wr_free_entry),
      .i_issued0            (issued0),
      .i_issued1            (issued1),
      .i_at_budget          (at_budget),
      .i_throttle_set_valid (throttle_set_valid),
      .i_throttle_set_domain(throttle_set_domain),
      .i_throttle_set_bank  (throttle_set_bank),
      .i_interval_start     (interval_start),
      .i_at_quota           (at_quota),
      .i_quota_set_valid    (quota_set_valid),
      .i_quota_set_domain   (quota_set_domain),
      .i_quota_set_bank     (quota_set_bank),
      .i_quota_clear        (quota_clear),
      .i_off_phase          (off_phase),
      .o_rq_entry           (rq_entry),
      .o_wq_entry           (wq_entry),
      .o_rq_older           (rq_older),
      .o_wq_older           (wq_older),
      .o_rq_count           (rq_count),
      .o_wq_count           (wq_count),
      .o_wr_dom_at_cap      (wr_dom_at_cap),
      .o_rank_pending       (rank_pending)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Address map (AXI address [33:6])
  // ===========================================================================
  function automatic logic [BLK_W-1:0] make_addr(int rank, int bg, int ba, int row, int col);
    logic [BLK_W-1:0] addr;
    addr        = '0;
    addr[2:0]   = 3'(bg);
    addr[8:3]   = 6'(col);
    addr[10:9]  = 2'(ba);
    addr[11]    = 1'(rank);
    addr[27:12] = 16'(row);
    return addr;
  endfunction

  function automatic int bank_of(logic [BLK_W-1:0] addr);
    return {addr[11], addr[2:0], addr[10:9]};
  endfunction

  function automatic int row_of(logic [BLK_W-1:0] addr);
    return int'(addr[27:12]);
  endfunction

  function automatic int col_of(logic [BLK_W-1:0] addr);
    return int'(addr[8:3]);
  endfunction

  function automatic int rank_of_bank(int bank);
    return bank >> 5;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================
  typedef struct {
    bit               valid;
    bit               err;
    bit               issued;
    bit               exempt;
    logic [BLK_W-1:0] addr;
    int               domain;
    longint           seq;
    longint           enq_cycle;
    longint           deadline;
    bit               dep_valid;
    int               dep_domain;
    int               seen_count;
    int               seen_domain_0;
    int               seen_domain_1;
    int               weigh_count;
    int               weigh_domain_0;
    int               weigh_domain_1;
  } model_entry_t;

  model_entry_t              rq_m        [ RQ_DEPTH];
  model_entry_t              wq_m        [ WQ_DEPTH];
  bit                        bank_open_m [NUM_BANKS];
  int                        bank_row_m  [NUM_BANKS];
  logic         [ PAIRS-1:0] at_budget_m;
  logic         [ PAIRS-1:0] at_quota_m;
  logic         [PHASES-1:0] off_m;
  longint                    seq_count;

  // Stimulus of one cycle
  typedef struct {
    bit               rd_v;
    logic [BLK_W-1:0] rd_a;
    int               rd_d;
    bit               rd_err;
    bit               wr_v;
    logic [BLK_W-1:0] wr_a;
    int               wr_d;
    bit               wr_exempt;
    bit               exempt_clear;
    bit               rf_v;
    int               rf_e;
    bit               wf_v;
    int               wf_e;
    bit               c_v;
    int               c_cmd;
    bit               c_w;
    int               c_e;
    bit               r_v;
    int               r_cmd;
    int               r_bank;
    int               r_row;
    bit               ts_v;
    int               ts_d;
    int               ts_b;
    bit               interval;
    bit               qs_v;
    int               qs_d;
    int               qs_b;
    bit [1:0]         q_clear;
    bit               off_v;
    int               off_idx;
  } stim_t;

  stim_t st;
  stim_t st_idle;
  int    seed;
  int    taken_rd;
  int    taken_wr;

  `include "tb_unit_report.svh"

  function automatic void model_reset();
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_m[e].valid = 1'b0;
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wq_m[e].valid = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open_m[b] = 1'b0;
      bank_row_m[b]  = 0;
    end
    at_budget_m = '0;
    at_quota_m  = '0;
    off_m       = '0;
  endfunction

  function automatic model_entry_t get_entry(bit is_write, int e);
    return is_write ? wq_m[e] : rq_m[e];
  endfunction

  // True when x precedes y in the order of entry into the queues
  function automatic bit same_block_older(model_entry_t x, model_entry_t y);
    return x.valid && !x.err && (x.addr == y.addr) && (x.seq < y.seq);
  endfunction

  // Rules: a read waits for older writes, a write for older reads and writes
  function automatic bit required_wait(bit is_write, model_entry_t y);
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (same_block_older(wq_m[e], y) && !wq_m[e].issued) begin
        return 1'b1;
      end
    end
    if (is_write) begin
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (same_block_older(rq_m[e], y) && !rq_m[e].issued) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // The queue also keeps reads to one block in order, which the rules allow
  function automatic bit any_older_waiting(model_entry_t y);
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (same_block_older(rq_m[e], y) && !rq_m[e].issued) begin
        return 1'b1;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (same_block_older(wq_m[e], y) && !wq_m[e].issued) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A write is urgent when a waiting read names it as its youngest older write
  function automatic bit expect_urgent(int w);
    model_entry_t write_entry;
    write_entry = wq_m[w];
    if (!write_entry.valid || write_entry.issued) begin
      return 1'b0;
    end
    for (int r = 0; r < RQ_DEPTH; r++) begin
      if (rq_m[r].valid && !rq_m[r].err && !rq_m[r].issued && (rq_m[r].addr == write_entry.addr) &&
          (rq_m[r].seq > write_entry.seq)) begin
        bit between;
        between = 1'b0;
        for (int x = 0; x < WQ_DEPTH; x++) begin
          if (wq_m[x].valid && (wq_m[x].addr == write_entry.addr) &&
              (wq_m[x].seq > write_entry.seq) && (wq_m[x].seq < rq_m[r].seq)) begin
            between = 1'b1;
          end
        end
        if (!between) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Throttle causes of one (domain, bank) pair, the budget one unless exempt
  function automatic bit pair_held(int domain, int bank, bit exempt);
    return (!exempt && at_budget_m[domain*NUM_BANKS+bank]) || at_quota_m[domain*NUM_BANKS+bank] ||
        off_m[rank_of_bank(bank)*NUM_DOMAINS+domain];
  endfunction

  // A held entry activates on its dependant's pair while that pair is free
  function automatic bit expect_borrow(model_entry_t m);
    int bank;
    bank = bank_of(m.addr);
    return pair_held(m.domain, bank, m.exempt) && m.dep_valid && !pair_held(m.dep_domain, bank, 0);
  endfunction

  function automatic bit expect_throttle(model_entry_t m);
    return pair_held(m.domain, bank_of(m.addr), m.exempt) && !expect_borrow(m);
  endfunction

  function automatic int expect_charge(model_entry_t m);
    return expect_borrow(m) ? m.dep_domain : m.domain;
  endfunction

  // ===========================================================================
  // Checks against the model
  // ===========================================================================
  function automatic void check_entry(bit is_write, int e, entry_t dut);
    model_entry_t m;
    string        name;
    bit           exp_pending;
    int           bank;
    int           thr;
    longint       wait_cycles;
    m           = get_entry(is_write, e);
    name        = $sformatf("%s[%0d]", is_write ? "wq" : "rq", e);
    exp_pending = m.valid && !m.err && !m.issued;
    if (dut.pending !== exp_pending) begin
      fail($sformatf("%s pending %0b, expected %0b", name, dut.pending, exp_pending));
    end
    if (!m.valid) begin
      return;
    end
    bank = bank_of(m.addr);
    if ((int'(dut.domain) != m.domain) || (int'(dut.bank) != bank) || (int'(dut.row) != row_of(
            m.addr
        )) || (int'(dut.col) != col_of(
            m.addr
        ))) begin
      fail($sformatf("%s fields differ from the enqueued address", name));
    end
    if ((dut.row_hit !== (bank_open_m[bank] && (bank_row_m[bank] == row_of(
            m.addr
        )))) || (dut.row_miss !== (bank_open_m[bank] && (bank_row_m[bank] != row_of(
            m.addr
        ))))) begin
      fail($sformatf(
           "%s row_hit/row_miss %0b%0b, bank %0d open %0b row %0h entry row %0h",
           name,
           dut.row_hit,
           dut.row_miss,
           bank,
           bank_open_m[bank],
           bank_row_m[bank],
           row_of(
               m.addr
           )
           ));
    end
    if (dut.throttle !== expect_throttle(m)) begin
      fail($sformatf("%s throttle %0b, expected %0b", name, dut.throttle, expect_throttle(m)));
    end
    if (int'(dut.charge) != expect_charge(m)) begin
      fail($sformatf("%s charge %0d, expected %0d", name, dut.charge, expect_charge(m)));
    end
    if (exp_pending) begin
      if (dut.order_ok && required_wait(is_write, m)) begin
        fail($sformatf("%s order_ok while an older conflicting request waits", name));
      end else if (dut.order_ok && any_older_waiting(m)) begin
        fail($sformatf("%s order_ok while an older read to its block waits", name));
      end else if (!dut.order_ok && !any_older_waiting(m)) begin
        fail($sformatf("%s held with no older request to its block waiting", name));
      end
    end
    if (dut.urgent !== (is_write && expect_urgent(e))) begin
      fail($sformatf("%s urgent %0b, expected %0b", name, dut.urgent, is_write && expect_urgent(e)
           ));
    end
    thr         = int'(m.deadline - m.enq_cycle);
    wait_cycles = cycle - m.enq_cycle;
    if (dut.starving && (!exp_pending || expect_throttle(m) || (wait_cycles <= thr))) begin
      fail($sformatf(
           "%s starving after %0d cycles (threshold %0d, throttle %0b)",
           name,
           wait_cycles,
           thr,
           expect_throttle(
               m
           )
           ));
    end
    if (!dut.starving && exp_pending && !expect_throttle(
            m
        ) && (wait_cycles >= thr + TICK_SLACK)) begin
      fail($sformatf("%s not starving after %0d cycles (threshold %0d)", name, wait_cycles, thr));
    end
  endfunction

  function automatic void check_all();
    int rd_dom[NUM_DOMAINS];
    int wr_dom[NUM_DOMAINS];
    int rd_valid;
    int wr_valid;
    bit rank_busy[NUM_RANKS];
    rd_valid = 0;
    wr_valid = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rd_dom[d] = 0;
      wr_dom[d] = 0;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_busy[r] = 1'b0;
    end

    // Entries
    for (int e = 0; e < RQ_DEPTH; e++) begin
      check_entry(1'b0, e, rq_entry[e]);
      if (rq_m[e].valid) begin
        rd_valid++;
        rd_dom[rq_m[e].domain]++;
        if (!rq_m[e].err && !rq_m[e].issued) begin
          rank_busy[rank_of_bank(bank_of(rq_m[e].addr))] = 1'b1;
        end
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      check_entry(1'b1, e, wq_entry[e]);
      if (wq_m[e].valid) begin
        wr_valid++;
        wr_dom[wq_m[e].domain]++;
        if (!wq_m[e].issued) begin
          rank_busy[rank_of_bank(bank_of(wq_m[e].addr))] = 1'b1;
        end
      end
    end

    // Age order
    for (int i = 0; i < RQ_DEPTH; i++) begin
      for (int j = 0; j < RQ_DEPTH; j++) begin
        if (rq_m[i].valid && rq_m[j].valid && (i != j) &&
            (rq_older[i][j] !== (rq_m[j].seq < rq_m[i].seq))) begin
          fail($sformatf("rq_older[%0d][%0d] = %0b", i, j, rq_older[i][j]));
        end
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      for (int j = 0; j < WQ_DEPTH; j++) begin
        if (wq_m[i].valid && wq_m[j].valid && (i != j) &&
            (wq_older[i][j] !== (wq_m[j].seq < wq_m[i].seq))) begin
          fail($sformatf("wq_older[%0d][%0d] = %0b", i, j, wq_older[i][j]));
        end
      end
    end

    // Occupancy and caps
    if ((int'(rq_count) != rd_valid) || (int'(wq_count) != wr_valid)) begin
      fail($sformatf("counts %0d/%0d, expected %0d/%0d", rq_count, wq_count, rd_valid, wr_valid));
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rd_dom_room[d] !== (rd_dom[d] < rd_cap_seen[d])) begin
        fail($sformatf(
             "rd_dom_room[%0d] %0b with %0d reads, cap %0d",
             d,
             rd_dom_room[d],
             rd_dom[d],
             rd_cap_seen[d]
             ));
      end
      if (wr_dom_at_cap[d] !== ((wr_dom[d] != 0) && (wr_dom[d] >= int'(dom_cfg[d].wr_cap)))) begin
        fail($sformatf(
             "wr_dom_at_cap[%0d] %0b with %0d writes, cap %0d",
             d,
             wr_dom_at_cap[d],
             wr_dom[d],
             dom_cfg[d].wr_cap
             ));
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rank_pending[r] !== rank_busy[r]) begin
        fail($sformatf("rank_pending[%0d] %0b", r, rank_pending[r]));
      end
    end

    // Allocation
    if (rd_enq_ready !== (rd_valid < RQ_DEPTH)) begin
      fail("rd_enq_ready wrong");
    end
    if (wr_enq_ready !== (wr_valid < WQ_DEPTH)) begin
      fail("wr_enq_ready wrong");
    end
    if (rd_enq_ready && rq_m[rd_enq_entry].valid) begin
      fail($sformatf("rd_enq_entry %0d is in use", rd_enq_entry));
    end
    if (wr_enq_ready && wq_m[wr_enq_entry].valid) begin
      fail($sformatf("wr_enq_entry %0d is in use", wr_enq_entry));
    end
  endfunction

  // ===========================================================================
  // Cycle step
  // ===========================================================================
  function automatic issued_t make_slot(bit valid, int cmd, int bank, int row, int col, int phase,
                                        bit from_queue, bit is_write, int entry, int domain);
    issued_t slot;
    slot                   = '0;
    slot.slot.valid        = valid;
    slot.slot.cmd          = cmd_e'(cmd);
    slot.slot.rank         = 1'(bank >> 5);
    slot.slot.bg           = 3'(bank >> 2);
    slot.slot.ba           = 2'(bank);
    slot.slot.row          = 16'(row);
    slot.slot.col          = 10'(col << 4);
    slot.slot.phase        = 3'(phase);
    slot.slot.trace.valid  = from_queue;
    slot.slot.trace.domain = 4'(domain);
    slot.from_queue        = from_queue;
    slot.is_write          = is_write;
    slot.entry             = 6'(entry);
    return slot;
  endfunction

  task automatic drive();
    model_entry_t m;
    rd_enq_valid        = st.rd_v;
    rd_enq_addr         = st.rd_a;
    rd_enq_domain       = domain_t'(st.rd_d);
    rd_enq_err          = st.rd_err;
    wr_enq_valid        = st.wr_v;
    wr_enq_addr         = st.wr_a;
    wr_enq_domain       = domain_t'(st.wr_d);
    wr_enq_exempt       = st.wr_exempt;
    wr_exempt_clear     = st.exempt_clear;
    rd_free_valid       = st.rf_v;
    rd_free_entry       = RQ_IDX_W'(st.rf_e);
    wr_free_valid       = st.wf_v;
    wr_free_entry       = WQ_IDX_W'(st.wf_e);
    throttle_set_valid  = st.ts_v;
    throttle_set_domain = domain_t'(st.ts_d);
    throttle_set_bank   = bank_idx_t'(st.ts_b);
    interval_start      = st.interval;
    at_budget           = at_budget_m;
    at_quota            = at_quota_m;
    quota_set_valid     = st.qs_v;
    quota_set_domain    = domain_t'(st.qs_d);
    quota_set_bank      = bank_idx_t'(st.qs_b);
    quota_clear         = st.q_clear;
    off_phase           = off_m ^ (st.off_v ? (PHASES'(1) << st.off_idx) : '0);
    if (st.c_v) begin
      m = get_entry(st.c_w, st.c_e);
      issued0 = make_slot(
          1'b1,
          st.c_cmd,
          bank_of(
              m.addr
          ),
          row_of(
              m.addr
          ),
          col_of(
              m.addr
          ),
          0,
          1'b1,
          st.c_w,
          st.c_e,
          m.domain
      );
    end else begin
      issued0 = '0;
    end
    if (st.r_v) begin
      issued1 = make_slot(1'b1, st.r_cmd, st.r_bank, st.r_row, 0, 4, 1'b0, 1'b0, 0, 0);
    end else begin
      issued1 = '0;
    end
  endtask

  function automatic void close_matching(int cmd, int bank);
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit same_rank;
      bit same_set;
      same_rank = (rank_of_bank(b) == rank_of_bank(bank));
      same_set  = same_rank && ((b & 3) == (bank & 3));
      case (cmd_e'(cmd))
        CMD_PRE:                        if (b == bank) bank_open_m[b] = 1'b0;
        CMD_PREA, CMD_REFAB, CMD_RFMAB: if (same_rank) bank_open_m[b] = 1'b0;
        CMD_PRESB, CMD_REFSB:           if (same_set) bank_open_m[b] = 1'b0;
        default:                        ;
      endcase
    end
  endfunction

  // Older pending entries of the new entry's block note it as a candidate
  // dependant if it is of another domain, and starve no later than it
  function automatic void note_entry(ref model_entry_t e, model_entry_t n);
    if (e.valid && !e.err && !e.issued && (e.addr == n.addr) && (e.seq < n.seq)) begin
      if (e.domain != n.domain) begin
        if (e.seen_count == 0) begin
          e.seen_domain_0 = n.domain;
        end else begin
          e.seen_domain_1 = n.domain;
        end
        e.seen_count++;
      end
      if (n.deadline < e.deadline) begin
        e.deadline = n.deadline;
      end
    end
  endfunction

  function automatic void note_newcomer(model_entry_t n);
    for (int e = 0; e < RQ_DEPTH; e++) begin
      note_entry(rq_m[e], n);
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      note_entry(wq_m[e], n);
    end
  endfunction

  // Candidates noted last cycle are weighed in queue order against the pair
  // states that follow this cycle's broadcasts. A candidate replaces a
  // dependant whose pair is held when its own pair is free.
  function automatic model_entry_t weigh_candidate(model_entry_t e, int domain);
    int bank;
    bank = bank_of(e.addr);
    if (!e.dep_valid || (pair_held(e.dep_domain, bank, 0) && !pair_held(domain, bank, 0))) begin
      e.dep_valid  = 1'b1;
      e.dep_domain = domain;
    end
    return e;
  endfunction

  function automatic model_entry_t weigh_candidates(model_entry_t e);
    if (e.valid) begin
      if (e.weigh_count > 0) begin
        e = weigh_candidate(e, e.weigh_domain_0);
      end
      if (e.weigh_count > 1) begin
        e = weigh_candidate(e, e.weigh_domain_1);
      end
    end
    e.weigh_count = 0;
    return e;
  endfunction

  function automatic void hold_candidates(ref model_entry_t e);
    e.weigh_count    = e.seen_count;
    e.weigh_domain_0 = e.seen_domain_0;
    e.weigh_domain_1 = e.seen_domain_1;
    e.seen_count     = 0;
  endfunction

  function automatic model_entry_t new_entry(bit err, bit exempt, logic [BLK_W-1:0] addr,
                                             int domain);
    model_entry_t entry;
    entry           = '{default: 0};
    entry.valid     = 1'b1;
    entry.err       = err;
    entry.exempt    = exempt;
    entry.addr      = addr;
    entry.domain    = domain;
    entry.seq       = seq_count;
    entry.enq_cycle = cycle;
    entry.deadline  = cycle + longint'(dom_cfg[domain].starve);
    return entry;
  endfunction

  function automatic void model_update();
    for (int e = 0; e < RQ_DEPTH; e++) begin
      hold_candidates(rq_m[e]);
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      hold_candidates(wq_m[e]);
    end
    if (st.wr_v) begin
      wq_m[taken_wr] = new_entry(1'b0, st.wr_exempt && !st.exempt_clear, st.wr_a, st.wr_d);
      seq_count++;
      note_newcomer(wq_m[taken_wr]);
    end
    if (st.rd_v) begin
      rq_m[taken_rd] = new_entry(st.rd_err, 1'b0, st.rd_a, st.rd_d);
      seq_count++;
      if (!st.rd_err) begin
        note_newcomer(rq_m[taken_rd]);
      end
    end
    if (st.exempt_clear) begin
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (!(st.wr_v && (e == taken_wr))) begin
          wq_m[e].exempt = 1'b0;
        end
      end
    end
    if (st.rf_v) begin
      rq_m[st.rf_e].valid = 1'b0;
    end
    if (st.wf_v) begin
      wq_m[st.wf_e].valid = 1'b0;
    end
    if (st.c_v) begin
      if (st.c_w) begin
        wq_m[st.c_e].issued = 1'b1;
      end else begin
        rq_m[st.c_e].issued = 1'b1;
      end
      if ((cmd_e'(st.c_cmd) == CMD_RDA) || (cmd_e'(st.c_cmd) == CMD_WRA)) begin
        bank_open_m[bank_of(get_entry(st.c_w, st.c_e).addr)] = 1'b0;
      end
    end
    if (st.r_v) begin
      if (cmd_e'(st.r_cmd) == CMD_ACT) begin
        bank_open_m[st.r_bank] = 1'b1;
        bank_row_m[st.r_bank]  = st.r_row;
      end else begin
        close_matching(st.r_cmd, st.r_bank);
      end
    end
    // The budget unit sends a set four cycles after its ACT, so a set in the
    // boundary cycle is of an ACT that counts in the old interval
    if (st.interval) begin
      at_budget_m = '0;
    end else if (st.ts_v) begin
      at_budget_m[st.ts_d*NUM_BANKS+st.ts_b] = 1'b1;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (st.q_clear[r]) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (rank_of_bank(b) == r) at_quota_m[d*NUM_BANKS+b] = 1'b0;
          end
        end
      end
    end
    if (st.qs_v) begin
      at_quota_m[st.qs_d*NUM_BANKS+st.qs_b] = 1'b1;
    end
    if (st.off_v) begin
      off_m[st.off_idx] = !off_m[st.off_idx];
    end

    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_m[e] = weigh_candidates(rq_m[e]);
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wq_m[e] = weigh_candidates(wq_m[e]);
    end
  endfunction

  // The model follows the clock edge and the checks run at the falling edge,
  // each from one process, so that the tests only set the stimulus.
  event checked;

  // The read room is registered, so it follows the cap of the cycle before
  always @(posedge clk) begin
    taken_rd = int'(rd_enq_entry);
    taken_wr = int'(wr_enq_entry);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rd_cap_seen[d] = int'(dom_cfg[d].rd_cap);
    end
    if (rst_n) begin
      model_update();
    end
  end

  // Activity counts, printed at the end to show what a run exercised
  int seen_held;
  int seen_urgent;
  int seen_starving;
  int seen_throttle;
  int seen_hit;
  int seen_issue;
  int seen_borrow;

  // A held entry's wait starts again after each cycle in which it is held,
  // as a new entry's does after its enqueue cycle
  function automatic void restart_held();
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq_m[e].valid && expect_throttle(rq_m[e])) begin
        rq_m[e].enq_cycle = cycle;
        rq_m[e].deadline  = cycle + longint'(dom_cfg[rq_m[e].domain].starve);
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq_m[e].valid && expect_throttle(wq_m[e])) begin
        wq_m[e].enq_cycle = cycle;
        wq_m[e].deadline  = cycle + longint'(dom_cfg[wq_m[e].domain].starve);
      end
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      check_all();
      restart_held();
      for (int e = 0; e < WQ_DEPTH; e++) begin
        seen_held += int'(wq_entry[e].pending && !wq_entry[e].order_ok);
        seen_urgent += int'(wq_entry[e].urgent);
        seen_starving += int'(wq_entry[e].starving);
        seen_throttle += int'(wq_entry[e].throttle);
        seen_hit += int'(wq_entry[e].pending && wq_entry[e].row_hit);
        seen_borrow += int'(wq_entry[e].pending && (wq_entry[e].charge != wq_entry[e].domain));
      end
      for (int e = 0; e < RQ_DEPTH; e++) begin
        seen_held += int'(rq_entry[e].pending && !rq_entry[e].order_ok);
        seen_starving += int'(rq_entry[e].starving);
        seen_throttle += int'(rq_entry[e].throttle);
        seen_hit += int'(rq_entry[e].pending && rq_entry[e].row_hit);
        seen_borrow += int'(rq_entry[e].pending && (rq_entry[e].charge != rq_entry[e].domain));
      end
      seen_issue += int'(issued0.slot.valid);
    end
    ->checked;
  end

  task automatic step();
    drive();
    @(checked);
    st = st_idle;
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    st    = st_idle;
    for (int i = 0; i < cycles; i++) begin
      step();
    end
    model_reset();
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Directed helpers
  // ===========================================================================
  function automatic void expect_true(bit cond, string msg);
    if (!cond) begin
      fail(msg);
    end
  endfunction

  // Enqueues of the next step, returning the entry they will take
  function automatic int stage_read(logic [BLK_W-1:0] addr, int domain);
    st.rd_v = 1'b1;
    st.rd_a = addr;
    st.rd_d = domain;
    return int'(rd_enq_entry);
  endfunction

  function automatic int stage_write(logic [BLK_W-1:0] addr, int domain, bit exempt = 1'b0);
    st.wr_v      = 1'b1;
    st.wr_a      = addr;
    st.wr_d      = domain;
    st.wr_exempt = exempt;
    return int'(wr_enq_entry);
  endfunction

  // Budget and quota set broadcasts of the next step
  function automatic void stage_throttle(int domain, int bank);
    st.ts_v = 1'b1;
    st.ts_d = domain;
    st.ts_b = bank;
  endfunction

  function automatic void stage_quota(int domain, int bank);
    st.qs_v = 1'b1;
    st.qs_d = domain;
    st.qs_b = bank;
  endfunction

  task automatic enq_read(logic [BLK_W-1:0] addr, int domain, output int entry);
    entry = stage_read(addr, domain);
    step();
  endtask

  task automatic enq_write(logic [BLK_W-1:0] addr, int domain, output int entry);
    entry = stage_write(addr, domain);
    step();
  endtask

  task automatic row_cmd(cmd_e cmd, int bank, int row);
    st.r_v    = 1'b1;
    st.r_cmd  = int'(cmd);
    st.r_bank = bank;
    st.r_row  = row;
    step();
  endtask

  task automatic col_cmd(bit is_write, int entry, bit auto_pre);
    st.c_v   = 1'b1;
    st.c_w   = is_write;
    st.c_e   = entry;
    st.c_cmd = is_write ? int'(auto_pre ? CMD_WRA : CMD_WR) : int'(auto_pre ? CMD_RDA : CMD_RD);
    step();
  endtask

  task automatic idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      step();
    end
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  int pool_bank    [4];
  int pool_row     [3];
  int pct_rd;
  int pct_wr;
  int pct_err;
  int pct_col;
  int pct_row;
  int pct_free;
  int pct_throttle;
  int pct_exempt;
  int pct_quota;
  int pct_off;
  int interval_len;
  int domains;
  bit honor_caps;

  // Traffic mix of run_random, each knob kept at its current value unless given
  function automatic void set_traffic(int rd = pct_rd, int wr = pct_wr, int err = pct_err,
                                      int col = pct_col, int row = pct_row, int free = pct_free,
                                      int throttle = pct_throttle, int exempt = pct_exempt,
                                      int quota = pct_quota, int off = pct_off,
                                      int interval = interval_len, int domain_count = domains);
    pct_rd       = rd;
    pct_wr       = wr;
    pct_err      = err;
    pct_col      = col;
    pct_row      = row;
    pct_free     = free;
    pct_throttle = throttle;
    pct_exempt   = exempt;
    pct_quota    = quota;
    pct_off      = off;
    interval_len = interval;
    domains      = domain_count;
  endfunction

  function automatic logic [BLK_W-1:0] pool_addr();
    int bank;
    bank = pool_bank[$urandom_range(3)];
    return make_addr(
        rank_of_bank(
            bank
        ),
        (bank >> 2) & 7,
        bank & 3,
        pool_row[$urandom_range(
            2
        )],
        $urandom_range(
            1)
    );
  endfunction

  function automatic int pick_domain();
    return $urandom_range(domains - 1);
  endfunction

  function automatic int count_domain(bit is_write, int domain);
    int total;
    total = 0;
    if (is_write) begin
      for (int e = 0; e < WQ_DEPTH; e++) total += (wq_m[e].valid && wq_m[e].domain == domain);
    end else begin
      for (int e = 0; e < RQ_DEPTH; e++) total += (rq_m[e].valid && rq_m[e].domain == domain);
    end
    return total;
  endfunction

  function automatic void random_stimulus(bit enqueue);
    int cands  [$];
    int choice;
    int bank;

    // Enqueues
    if (enqueue && rd_enq_ready && ($urandom_range(99) < pct_rd)) begin
      st.rd_d = pick_domain();
      if (!honor_caps || rd_dom_room[st.rd_d]) begin
        st.rd_v   = 1'b1;
        st.rd_a   = pool_addr();
        st.rd_err = ($urandom_range(99) < pct_err);
      end
    end
    if (enqueue && wr_enq_ready && ($urandom_range(99) < pct_wr)) begin
      st.wr_d = pick_domain();
      if (!honor_caps || (count_domain(1'b1, st.wr_d) < int'(dom_cfg[st.wr_d].wr_cap))) begin
        st.wr_v      = 1'b1;
        st.wr_a      = ($urandom_range(3) == 0 && st.rd_v) ? st.rd_a : pool_addr();
        st.wr_exempt = ($urandom_range(99) < pct_exempt);
      end
    end
    if ($urandom_range(99) < 3) begin
      st.exempt_clear = 1'b1;
    end

    // Releases
    if ($urandom_range(99) < pct_free) begin
      cands.delete();
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (rq_m[e].valid && (rq_m[e].err || rq_m[e].issued)) cands.push_back(e);
      end
      if (cands.size() > 0) begin
        st.rf_v = 1'b1;
        st.rf_e = cands[$urandom_range(cands.size()-1)];
      end
    end
    if ($urandom_range(99) < pct_free) begin
      cands.delete();
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (wq_m[e].valid && wq_m[e].issued) cands.push_back(e);
      end
      if (cands.size() > 0) begin
        st.wf_v = 1'b1;
        st.wf_e = cands[$urandom_range(cands.size()-1)];
      end
    end

    // Column command: the queue says ordered and the model says the row is open
    if ($urandom_range(99) < pct_col) begin
      cands.delete();
      for (int e = 0; e < RQ_DEPTH + WQ_DEPTH; e++) begin
        bit           is_write;
        int           index;
        entry_t       dut;
        model_entry_t m;
        is_write = (e >= RQ_DEPTH);
        index    = is_write ? e - RQ_DEPTH : e;
        dut      = is_write ? wq_entry[index] : rq_entry[index];
        m        = get_entry(is_write, index);
        if (m.valid && !m.err && !m.issued && dut.pending && dut.order_ok && bank_open_m[bank_of(
                m.addr
            )] && (bank_row_m[bank_of(
                m.addr
            )] == row_of(
                m.addr
            ))) begin
          cands.push_back(e);
        end
      end
      if (cands.size() > 0) begin
        choice = cands[$urandom_range(cands.size()-1)];
        st.c_v = 1'b1;
        st.c_w = (choice >= RQ_DEPTH);
        st.c_e = st.c_w ? choice - RQ_DEPTH : choice;
        st.c_cmd = st.c_w ? int'($urandom_range(1) ? CMD_WRA : CMD_WR) :
            int'($urandom_range(1) ? CMD_RDA : CMD_RD);
      end
    end

    // Row command, never to the column command's bank
    if ($urandom_range(99) < pct_row) begin
      int col_bank;
      col_bank = st.c_v ? bank_of(get_entry(st.c_w, st.c_e).addr) : -1;
      choice   = $urandom_range(99);
      if (choice < 55) begin
        cands.delete();
        for (int e = 0; e < RQ_DEPTH + WQ_DEPTH; e++) begin
          model_entry_t m;
          m = get_entry(e >= RQ_DEPTH, (e >= RQ_DEPTH) ? e - RQ_DEPTH : e);
          if (m.valid && !m.err && !m.issued && !bank_open_m[bank_of(
                  m.addr
              )] && (bank_of(
                  m.addr
              ) != col_bank)) begin
            cands.push_back(e);
          end
        end
        if (cands.size() > 0) begin
          model_entry_t m;
          choice = cands[$urandom_range(cands.size()-1)];
          m = get_entry(choice >= RQ_DEPTH, (choice >= RQ_DEPTH) ? choice - RQ_DEPTH : choice);
          st.r_v = 1'b1;
          st.r_cmd = int'(CMD_ACT);
          st.r_bank = bank_of(m.addr);
          st.r_row = row_of(m.addr);
        end
      end else if (choice < 85) begin
        bank = pool_bank[$urandom_range(3)];
        if (bank_open_m[bank] && (bank != col_bank)) begin
          st.r_v    = 1'b1;
          st.r_cmd  = int'(CMD_PRE);
          st.r_bank = bank;
        end
      end else begin
        cmd_e maint[6];
        maint     = '{CMD_PREA, CMD_PRESB, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_PREA};
        bank      = pool_bank[$urandom_range(3)];
        st.r_v    = 1'b1;
        st.r_cmd  = int'(maint[$urandom_range(5)]);
        st.r_bank = bank;
        // Keep a same-cycle column command off the banks being closed
        if (st.c_v && (rank_of_bank(col_bank) == rank_of_bank(bank))) begin
          st.r_v = 1'b0;
        end
      end
    end

    // Budgets
    if ($urandom_range(99) < pct_throttle) begin
      st.ts_v = 1'b1;
      st.ts_d = pick_domain();
      st.ts_b = pool_bank[$urandom_range(3)];
    end
    if ((interval_len > 0) && ((cycle % interval_len) == 0)) begin
      st.interval = 1'b1;
    end

    // Periodic quotas and phases
    if ($urandom_range(99) < pct_quota) begin
      st.qs_v = 1'b1;
      st.qs_d = pick_domain();
      st.qs_b = pool_bank[$urandom_range(3)];
    end
    if ($urandom_range(999) < 3 * pct_quota) begin
      st.q_clear = 2'($urandom_range(1, 3));
    end
    if ($urandom_range(99) < pct_off) begin
      st.off_v   = 1'b1;
      st.off_idx = $urandom_range(NUM_RANKS - 1) * NUM_DOMAINS + pick_domain();
    end
  endfunction

  task automatic run_random(int cycles);
    for (int i = 0; i < cycles; i++) begin
      random_stimulus(1'b1);
      step();
    end
  endtask

  // Stop enqueues and check that every entry leaves
  task automatic drain(int limit);
    int left;
    for (int i = 0; i < limit; i++) begin
      left = 0;
      for (int e = 0; e < RQ_DEPTH; e++) left += rq_m[e].valid;
      for (int e = 0; e < WQ_DEPTH; e++) left += wq_m[e].valid;
      if (left == 0) begin
        return;
      end
      random_stimulus(1'b0);
      step();
    end
    fail($sformatf("queues did not drain in %0d cycles, %0d entries left", limit, left));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  localparam int BANK_A = 0;  // rank 0, bg 0, ba 0
  localparam int BANK_B = 6;  // rank 0, bg 1, ba 2
  localparam int BANK_C = 32;  // rank 1, bg 0, ba 0

  task automatic test_links_raw();
    logic [BLK_W-1:0] addr;
    int               w;
    int               r;
    int               r2;
    addr = make_addr(0, 0, 0, 16'h12, 5);
    enq_write(addr, 1, w);
    enq_read(addr, 2, r);
    expect_true(!rq_entry[r].order_ok, "read behind a queued write is ordered");
    expect_true(wq_entry[w].urgent, "write with a read behind it is not urgent");
    row_cmd(CMD_ACT, BANK_A, 16'h12);
    idle(2);
    expect_true(!rq_entry[r].order_ok, "read released before its write issued");
    col_cmd(1'b1, w, 1'b0);
    expect_true(rq_entry[r].order_ok, "read still held after its write issued");
    expect_true(!wq_entry[w].urgent, "urgent stays after the write issued");
    col_cmd(1'b0, r, 1'b1);
    enq_read(addr, 2, r2);
    expect_true(rq_entry[r2].order_ok, "read held with nothing waiting");
    idle(3);
  endtask

  task automatic test_links_war_waw();
    logic [BLK_W-1:0] addr;
    int               r1;
    int               r2;
    int               w1;
    int               w2;
    addr = make_addr(1, 3, 1, 16'h400, 9);
    enq_read(addr, 0, r1);
    enq_read(addr, 0, r2);
    enq_write(addr, 0, w1);
    enq_write(addr, 0, w2);
    expect_true(!wq_entry[w1].order_ok && !wq_entry[w2].order_ok, "write passed older reads");
    row_cmd(CMD_ACT, {1'b1, 3'd3, 2'd1}, 16'h400);
    col_cmd(1'b0, r1, 1'b0);
    expect_true(!wq_entry[w1].order_ok, "write passed a waiting read");
    col_cmd(1'b0, r2, 1'b0);
    expect_true(wq_entry[w1].order_ok, "write held after every older read issued");
    expect_true(!wq_entry[w2].order_ok, "write passed an older write");
    col_cmd(1'b1, w1, 1'b0);
    expect_true(wq_entry[w2].order_ok, "write held after the older write issued");
    col_cmd(1'b1, w2, 1'b1);
    st.rf_v = 1'b1;
    st.rf_e = r1;
    st.wf_v = 1'b1;
    st.wf_e = w1;
    step();
    idle(2);
  endtask

  task automatic test_links_same_cycle();
    logic [BLK_W-1:0] addr;
    int               w0;
    int               w;
    int               r;
    addr = make_addr(0, 1, 2, 16'h77, 1);
    enq_write(addr, 3, w0);
    w = stage_write(addr, 5);
    r = stage_read(addr, 4);
    step();
    expect_true(!wq_entry[w].order_ok, "new write passed the queued write");
    expect_true(!rq_entry[r].order_ok, "same-cycle read passed the write");
    expect_true(wq_entry[w].urgent && !wq_entry[w0].urgent, "urgent not on the youngest write");
    row_cmd(CMD_ACT, BANK_B, 16'h77);
    col_cmd(1'b1, w0, 1'b0);
    expect_true(wq_entry[w].order_ok && !rq_entry[r].order_ok, "order after first write wrong");
    col_cmd(1'b1, w, 1'b0);
    expect_true(rq_entry[r].order_ok, "read held after both writes issued");
    idle(2);
  endtask

  // A read enters in the cycle its older write is on the bus, the write's
  // entry is freed and reused by a new write to the same block.
  task automatic test_r5_reuse();
    logic [BLK_W-1:0] addr;
    int               w;
    int               r;
    int               w_new;
    int               fillers;
    addr = make_addr(1, 0, 0, 16'h5, 3);
    enq_write(addr, 2, w);
    row_cmd(CMD_ACT, BANK_C, 16'h5);
    st.c_v = 1'b1;
    st.c_w = 1'b1;
    st.c_e = w;
    st.c_cmd = int'(CMD_WR);
    r = stage_read(addr, 2);
    step();
    expect_true(rq_entry[r].order_ok, "read linked to the write issuing in its enqueue cycle");
    step();
    st.wf_v = 1'b1;
    st.wf_e = w;
    step();

    // Take the freed entry again
    fillers = 0;
    while (int'(wr_enq_entry) != w && fillers < WQ_DEPTH) begin
      int filler;
      enq_write(make_addr(0, 7, 3, 16'h100 + fillers, 0), 6, filler);
      fillers++;
    end
    expect_true(int'(wr_enq_entry) == w, "freed write entry never came back");
    enq_write(addr, 2, w_new);
    expect_true(!wq_entry[w_new].order_ok, "reused write passed the waiting read");
    col_cmd(1'b0, r, 1'b0);
    expect_true(wq_entry[w_new].order_ok, "reused write deadlocked behind the read");
    col_cmd(1'b1, w_new, 1'b0);
    idle(2);
    drain(2000);
  endtask

  task automatic test_row_state();
    logic [BLK_W-1:0] hit_addr;
    logic [BLK_W-1:0] miss_addr;
    int               hit_r;
    int               miss_r;
    int               other;
    int               w;
    hit_addr  = make_addr(0, 0, 0, 16'hA, 0);
    miss_addr = make_addr(0, 0, 0, 16'hB, 1);
    enq_read(hit_addr, 0, hit_r);
    enq_read(miss_addr, 0, miss_r);
    enq_write(make_addr(0, 1, 2, 16'hA, 0), 0, w);
    row_cmd(CMD_ACT, BANK_A, 16'hA);
    expect_true(rq_entry[hit_r].row_hit && rq_entry[miss_r].row_miss, "ACT did not set hit/miss");
    expect_true(!wq_entry[w].row_hit && !wq_entry[w].row_miss, "ACT touched another bank");

    // Enqueue with the open row, then in the cycle of a PRE and of an ACT
    enq_read(hit_addr, 1, other);
    expect_true(rq_entry[other].row_hit, "new entry missed the open row");
    st.r_v = 1'b1;
    st.r_cmd = int'(CMD_PRE);
    st.r_bank = BANK_A;
    other = stage_read(hit_addr, 1);
    step();
    expect_true(!rq_entry[other].row_hit && !rq_entry[hit_r].row_hit, "PRE did not close");
    st.r_v = 1'b1;
    st.r_cmd = int'(CMD_ACT);
    st.r_bank = BANK_A;
    st.r_row = 16'hB;
    other = stage_read(miss_addr, 1);
    step();
    expect_true(rq_entry[other].row_hit, "ACT bypass missed at enqueue");

    // PREA, RDA, PREsb, REFab
    row_cmd(CMD_PREA, BANK_A, 0);
    expect_true(!rq_entry[miss_r].row_hit, "PREA did not close");
    row_cmd(CMD_ACT, BANK_A, 16'hB);
    col_cmd(1'b0, miss_r, 1'b1);
    expect_true(!rq_entry[hit_r].row_miss && !rq_entry[hit_r].row_hit, "RDA did not close");
    row_cmd(CMD_ACT, BANK_B, 16'hA);
    expect_true(wq_entry[w].row_hit, "ACT of the write's bank missed");
    row_cmd(CMD_PRESB, 32'(BANK_A) | 2, 0);
    expect_true(!wq_entry[w].row_hit, "PREsb did not close its bank set");
    row_cmd(CMD_ACT, BANK_B, 16'hA);
    row_cmd(CMD_REFSB, BANK_C | 2, 0);
    expect_true(wq_entry[w].row_hit, "REFsb of the other rank closed a bank");
    row_cmd(CMD_RFMAB, BANK_A, 0);
    expect_true(!wq_entry[w].row_hit, "RFMab did not close");

    // Random commands with the model check every cycle
    set_traffic(.rd(30), .wr(20), .col(40), .row(70), .free(30));
    run_random(3000);
    drain(3000);
  endtask

  task automatic test_throttle();
    logic [BLK_W-1:0] addr_a;
    logic [BLK_W-1:0] addr_b;
    int               r_a;
    int               r_b;
    int               w_x;
    int               w_y;
    addr_a = make_addr(0, 0, 0, 16'h1, 0);
    addr_b = make_addr(0, 1, 2, 16'h1, 0);
    at_budget_m[3*NUM_BANKS+BANK_A] = 1'b1;
    enq_read(addr_a, 3, r_a);
    expect_true(rq_entry[r_a].throttle, "entry missed the at-budget bit at enqueue");
    enq_read(addr_b, 3, r_b);
    expect_true(!rq_entry[r_b].throttle, "entry of another bank throttled");

    // Same-cycle broadcast and enqueue
    stage_throttle(3, BANK_B);
    w_x = stage_write(addr_b, 3);
    step();
    expect_true(rq_entry[r_b].throttle && wq_entry[w_x].throttle, "broadcast set missed");

    // Exempt write ignores sets until the clear
    w_y = stage_write(addr_a, 3, 1'b1);
    step();
    expect_true(!wq_entry[w_y].throttle, "exempt write throttled");
    st.exempt_clear = 1'b1;
    step();
    expect_true(wq_entry[w_y].throttle, "cleared exemption did not take the at-budget bit");

    // New interval
    st.interval = 1'b1;
    step();
    expect_true(!rq_entry[r_a].throttle && !wq_entry[w_x].throttle, "interval did not clear");
    idle(2);

    // Random budget traffic with exemptions
    set_traffic(.rd(25), .wr(25), .col(30), .row(40), .free(30), .throttle(10), .exempt(30),
                .interval(200));
    run_random(4000);
    drain(3000);
  endtask

  // Periodic quota and rotation phase throttles beside the budget one
  task automatic test_quota();
    logic [BLK_W-1:0] addr_a;
    logic [BLK_W-1:0] addr_c;
    int               r_a;
    int               r_b;
    int               r_c;
    int               w_a;
    addr_a = make_addr(0, 0, 0, 16'h1, 0);
    addr_c = make_addr(1, 0, 0, 16'h1, 0);

    // At-quota bit at enqueue, and a broadcast set
    at_quota_m[4*NUM_BANKS+BANK_A] = 1'b1;
    enq_read(addr_a, 4, r_a);
    expect_true(rq_entry[r_a].throttle, "entry missed the at-quota bit at enqueue");
    enq_read(addr_c, 4, r_c);
    expect_true(!rq_entry[r_c].throttle, "entry of the other rank took the quota bit");
    stage_quota(4, BANK_C);
    step();
    expect_true(rq_entry[r_c].throttle, "quota set missed");

    // A quota clear of rank 1 leaves rank 0 and the budget throttle alone
    stage_throttle(4, BANK_C);
    step();
    st.q_clear = 2'b10;
    step();
    expect_true(rq_entry[r_a].throttle, "quota clear of rank 1 cleared rank 0");
    expect_true(rq_entry[r_c].throttle, "quota clear removed a budget throttle");
    st.interval = 1'b1;
    step();
    expect_true(!rq_entry[r_c].throttle, "entry held after budget and quota cleared");

    // Quota set in the cycle of the clear is the new period's
    st.q_clear = 2'b01;
    stage_quota(4, BANK_A);
    step();
    expect_true(rq_entry[r_a].throttle, "quota set lost in the cycle of the clear");
    st.q_clear = 2'b01;
    step();
    expect_true(!rq_entry[r_a].throttle, "quota clear missed");

    // Outside the phase, at enqueue and as a level afterwards
    st.off_v = 1'b1;
    st.off_idx = 0 * NUM_DOMAINS + 5;
    w_a = stage_write(addr_a, 5);
    step();
    expect_true(wq_entry[w_a].throttle, "write of an off-phase domain not throttled");
    enq_read(make_addr(0, 1, 2, 16'h7, 1), 5, r_b);
    expect_true(rq_entry[r_b].throttle, "read of an off-phase domain not throttled");
    st.off_v   = 1'b1;
    st.off_idx = 0 * NUM_DOMAINS + 5;
    step();
    expect_true(!wq_entry[w_a].throttle && !rq_entry[r_b].throttle, "phase start missed");

    // Exemption covers the budget only
    stage_quota(4, BANK_C);
    w_a = stage_write(addr_c, 4, 1'b1);
    step();
    expect_true(wq_entry[w_a].throttle, "exempt write escaped its quota");
    idle(2);

    // Random traffic with every cause
    set_traffic(.rd(30), .wr(25), .col(30), .row(40), .free(30), .throttle(6), .exempt(20),
                .quota(6), .off(4), .interval(300));
    run_random(5000);
    drain(3000);
  endtask

  // A held entry with a dependant of another domain activates on the
  // dependant's pair, for a write followed by a read and the reverse
  task automatic test_borrow();
    logic [BLK_W-1:0] addr_x;
    logic [BLK_W-1:0] addr_y;
    int               w_a;
    int               r_v;
    int               r_a;
    int               w_v;
    int               r_w;
    addr_x = make_addr(0, 0, 0, 16'h3, 1);
    addr_y = make_addr(0, 1, 2, 16'h3, 2);
    at_budget_m[2*NUM_BANKS+BANK_A] = 1'b1;
    at_budget_m[2*NUM_BANKS+BANK_B] = 1'b1;

    // Throttled write of domain 2, then domain 7 reads the block. The write
    // takes its dependant one cycle after the read has entered.
    enq_write(addr_x, 2, w_a);
    expect_true(wq_entry[w_a].throttle, "write of an at-budget pair not throttled");
    enq_read(addr_x, 7, r_v);
    expect_true(wq_entry[w_a].throttle && (int'(wq_entry[w_a].charge) == 2),
                "write borrowed before its dependant was taken");
    idle(1);
    expect_true(!wq_entry[w_a].throttle, "write held although its dependant's pair is free");
    expect_true(int'(wq_entry[w_a].charge) == 7, "write not charged to its dependant");
    expect_true(!rq_entry[r_v].order_ok, "dependant read passed the write");

    // The dependant's pair reaches its budget, then a new interval
    stage_throttle(7, BANK_A);
    step();
    expect_true(wq_entry[w_a].throttle && (int'(wq_entry[w_a].charge) == 2),
                "write still borrows from a held pair");
    st.interval = 1'b1;
    step();
    expect_true(!wq_entry[w_a].throttle && (int'(wq_entry[w_a].charge) == 2),
                "write not on its own budget after the interval");
    stage_throttle(2, BANK_A);
    step();
    expect_true(!wq_entry[w_a].throttle && (int'(wq_entry[w_a].charge) == 7),
                "write does not borrow again once its own pair is held");

    // Activation and column, the link is satisfied and the read goes
    row_cmd(CMD_ACT, BANK_A, 16'h3);
    col_cmd(1'b1, w_a, 1'b0);
    expect_true(rq_entry[r_v].order_ok, "dependant still held after the write issued");

    // Throttled read of domain 2, then a write of domain 7 and one of 9. The
    // boundary frees domain 7's pair in the cycle in which the write of 9 is
    // weighed, so 7 stays the dependant.
    at_budget_m[2*NUM_BANKS+BANK_B] = 1'b1;
    at_budget_m[7*NUM_BANKS+BANK_B] = 1'b1;
    enq_read(addr_y, 2, r_a);
    enq_write(addr_y, 2, r_w);
    enq_write(addr_y, 7, w_v);
    expect_true(rq_entry[r_a].throttle && (int'(rq_entry[r_a].charge) == 2),
                "read borrowed from a held pair");
    enq_write(addr_y, 9, w_v);
    expect_true(rq_entry[r_a].throttle, "read borrowed from a candidate before it was weighed");
    st.interval = 1'b1;
    step();
    expect_true(!rq_entry[r_a].throttle && !wq_entry[r_w].throttle, "interval did not clear");
    stage_throttle(2, BANK_B);
    step();
    expect_true(!rq_entry[r_a].throttle && (int'(rq_entry[r_a].charge) == 7),
                "read does not borrow from its first dependant");
    expect_true(!wq_entry[r_w].throttle && (int'(wq_entry[r_w].charge) == 7),
                "same-domain entry between does not borrow");
    row_cmd(CMD_ACT, BANK_B, 16'h3);
    col_cmd(1'b0, r_a, 1'b0);
    col_cmd(1'b1, r_w, 1'b0);
    at_budget_m[3*NUM_BANKS+BANK_C] = 1'b1;
    idle(2);

    // Write and read of one block entering together
    w_a = stage_write(make_addr(1, 0, 0, 16'h9, 3), 3);
    r_a = stage_read(make_addr(1, 0, 0, 16'h9, 3), 11);
    step();
    expect_true(wq_entry[w_a].throttle, "write borrowed before its dependant was taken");
    idle(1);
    expect_true(!wq_entry[w_a].throttle && (int'(wq_entry[w_a].charge) == 11),
                "write does not borrow from a read of the same cycle");
    idle(2);

    // Random traffic over few blocks and budgets
    pool_row = '{16'h1, 16'h1, 16'h2};
    set_traffic(.rd(35), .wr(35), .err(5), .col(25), .row(40), .free(30), .throttle(15),
                .exempt(10), .quota(5), .off(2), .interval(250), .domain_count(5));
    run_random(6000);
    drain(4000);
  endtask

  // Throttled write of domain 0 and two candidates of domains 1 and 2, the
  // first of them held. The second replaces it two cycles after it enters.
  task automatic test_dep_first_held();
    logic [BLK_W-1:0] addr_x;
    logic [BLK_W-1:0] addr_y;
    int               w_h;
    int               r_a;
    int               r_b;
    int               r_h;
    int               w_c;
    int               r_d;
    addr_x = make_addr(0, 0, 0, 16'h21, 4);
    addr_y = make_addr(0, 1, 2, 16'h22, 5);
    at_budget_m[0*NUM_BANKS+BANK_A] = 1'b1;
    at_budget_m[1*NUM_BANKS+BANK_A] = 1'b1;

    // Candidates in separate cycles
    enq_write(addr_x, 0, w_h);
    enq_read(addr_x, 1, r_a);
    expect_true(wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 0),
                "write borrowed before any candidate was weighed");
    enq_read(addr_x, 2, r_b);
    expect_true(wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 0),
                "write borrowed from a held dependant");
    idle(1);
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 2),
                "held dependant not replaced by a free candidate");
    expect_true(!rq_entry[r_a].order_ok && !rq_entry[r_b].order_ok,
                "candidates passed the throttled write");

    // The replacement's pair reaches its budget, and the first candidate is
    // not recalled when its pair is released at the boundary
    stage_throttle(2, BANK_A);
    step();
    expect_true(wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 0),
                "write borrows from a held replacement");
    st.interval = 1'b1;
    step();
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 0),
                "write not on its own budget after the boundary");
    stage_throttle(0, BANK_A);
    step();
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 2),
                "write does not borrow from its replacement after the boundary");
    row_cmd(CMD_ACT, BANK_A, 16'h21);
    col_cmd(1'b1, w_h, 1'b0);
    expect_true(rq_entry[r_a].order_ok, "first candidate still held after the write issued");
    col_cmd(1'b0, r_a, 1'b0);
    col_cmd(1'b0, r_b, 1'b0);

    // Write and read entering together, the write's pair held. The read is
    // weighed after the write, in the same cycle.
    at_budget_m[0*NUM_BANKS+BANK_B] = 1'b1;
    at_budget_m[5*NUM_BANKS+BANK_B] = 1'b1;
    enq_read(addr_y, 0, r_h);
    w_c = stage_write(addr_y, 5);
    r_d = stage_read(addr_y, 6);
    step();
    expect_true(rq_entry[r_h].throttle, "read borrowed before its candidates were weighed");
    idle(1);
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 6),
                "read of the same cycle did not replace a held write");
    expect_true(!rq_entry[r_d].order_ok && !wq_entry[w_c].order_ok,
                "candidates passed the throttled read");
    idle(2);

    // Random traffic with many domains on few blocks
    pool_row = '{16'h1, 16'h1, 16'h2};
    set_traffic(.rd(35), .wr(35), .err(5), .col(20), .row(40), .free(30), .throttle(20),
                .exempt(10), .quota(5), .off(2), .interval(200), .domain_count(8));
    run_random(6000);
    drain(4000);
  endtask

  // Throttled read of domain 0 and two candidates of domains 1 and 2, the
  // second of them held by its phase. The first stays the dependant.
  task automatic test_dep_second_held();
    logic [BLK_W-1:0] addr_x;
    logic [BLK_W-1:0] addr_y;
    int               r_h;
    int               w_a;
    int               w_b;
    int               w_h;
    int               w_c;
    int               r_d;
    addr_x                          = make_addr(0, 1, 2, 16'h31, 6);
    addr_y                          = make_addr(1, 0, 0, 16'h32, 7);
    at_budget_m[0*NUM_BANKS+BANK_B] = 1'b1;
    off_m[2]                        = 1'b1;

    // Candidates in separate cycles
    enq_read(addr_x, 0, r_h);
    enq_write(addr_x, 1, w_a);
    enq_write(addr_x, 2, w_b);
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 1),
                "read does not borrow from its first candidate");
    idle(1);
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 1),
                "free dependant replaced by a held candidate");

    // Both candidates' pairs held, then the second one's released. The
    // second was dropped, so the read stays held.
    stage_throttle(1, BANK_B);
    step();
    expect_true(rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 0),
                "read borrows from a held dependant");
    st.off_v   = 1'b1;
    st.off_idx = 2;
    step();
    idle(3);
    expect_true(rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 0),
                "read borrows from a dropped candidate");
    st.interval = 1'b1;
    step();
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 0),
                "read not on its own budget after the boundary");
    row_cmd(CMD_ACT, BANK_B, 16'h31);
    col_cmd(1'b0, r_h, 1'b0);
    col_cmd(1'b1, w_a, 1'b0);
    col_cmd(1'b1, w_b, 1'b0);

    // Write and read entering together, the read's pair held
    at_budget_m[0*NUM_BANKS+BANK_C] = 1'b1;
    at_budget_m[6*NUM_BANKS+BANK_C] = 1'b1;
    enq_write(addr_y, 0, w_h);
    w_c = stage_write(addr_y, 5);
    r_d = stage_read(addr_y, 6);
    step();
    idle(1);
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 5),
                "write of the same cycle lost its place to a held read");
    idle(2);

    // Random traffic with many domains and long intervals
    pool_row = '{16'h1, 16'h2, 16'h2};
    set_traffic(.rd(40), .wr(30), .err(5), .col(20), .row(40), .free(30), .throttle(10),
                .exempt(10), .quota(8), .off(3), .interval(600), .domain_count(10));
    run_random(6000);
    drain(4000);
  endtask

  // A dependant whose pair reaches its budget while the held entry waits
  task automatic test_dep_late_hold();
    logic [BLK_W-1:0] addr_x;
    int               r_h;
    int               w_a;
    int               r_b;
    int               w_c;
    int               r_d;
    int               w_e;
    addr_x = make_addr(1, 0, 0, 16'h41, 9);
    at_budget_m[0*NUM_BANKS+BANK_C] = 1'b1;

    // Borrow from the first candidate, the second is dropped
    enq_read(addr_x, 0, r_h);
    enq_write(addr_x, 1, w_a);
    enq_read(addr_x, 2, r_b);
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 1),
                "read does not borrow from its first candidate");
    idle(1);

    // The dependant's pair reaches its budget. The dropped candidate's pair
    // is free, but it is not recalled.
    stage_throttle(1, BANK_C);
    step();
    expect_true(rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 0),
                "read borrows from a held dependant");
    idle(4);
    expect_true(rq_entry[r_h].throttle, "read recalled a dropped candidate");

    // A free candidate replaces the held dependant two cycles after it enters
    enq_write(addr_x, 3, w_c);
    expect_true(rq_entry[r_h].throttle, "read borrowed before the candidate was weighed");
    idle(1);
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 3),
                "held dependant not replaced by a free candidate");

    // The replacement's pair is held too. A candidate whose pair is held in
    // the cycle it is weighed is not taken.
    stage_quota(3, BANK_C);
    step();
    expect_true(rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 0),
                "read borrows from a dependant at its quota");
    enq_read(addr_x, 4, r_d);
    stage_throttle(4, BANK_C);
    step();
    idle(1);
    expect_true(rq_entry[r_h].throttle, "read took a candidate held in its weighing cycle");

    // A candidate of the own domain is never taken, a phase hold counts
    enq_write(addr_x, 0, w_e);
    idle(1);
    expect_true(rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 0),
                "read borrows from its own domain");
    st.q_clear = 2'b10;
    step();
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 3),
                "read does not borrow after the quota clear");
    st.off_v   = 1'b1;
    st.off_idx = NUM_DOMAINS + 3;
    step();
    expect_true(rq_entry[r_h].throttle, "read borrows from a domain out of phase");
    st.off_v   = 1'b1;
    st.off_idx = NUM_DOMAINS + 3;
    step();
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 3),
                "read does not borrow back in phase");

    // The boundary frees every pair
    st.interval = 1'b1;
    step();
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 0),
                "read not on its own budget after the boundary");
    row_cmd(CMD_ACT, BANK_C, 16'h41);
    col_cmd(1'b0, r_h, 1'b0);
    col_cmd(1'b1, w_a, 1'b0);
    col_cmd(1'b0, r_b, 1'b0);
    col_cmd(1'b1, w_c, 1'b0);
    col_cmd(1'b0, r_d, 1'b0);
    col_cmd(1'b1, w_e, 1'b0);
    idle(2);

    // Random traffic with frequent budget sets and a short interval
    pool_row = '{16'h1, 16'h1, 16'h1};
    set_traffic(.rd(30), .wr(30), .err(0), .col(15), .row(35), .free(30), .throttle(25), .exempt(5),
                .quota(4), .off(2), .interval(150), .domain_count(6));
    run_random(6000);
    drain(4000);
  endtask

  // Budget sets in the cycle of an interval boundary and just after it. The
  // budget unit sends a set four cycles after its ACT, so a set in the
  // boundary cycle is of an ACT that counts in the old interval (interface
  // specification 6.7), and the new interval's first set comes two cycles
  // after the boundary at the earliest. The at-budget vector shows a pair in
  // the cycle of its set, which the tests below copy where it matters.
  task automatic test_boundary();
    logic [BLK_W-1:0] addr_a;
    int               r_0;
    int               r_1;
    int               r_2;
    addr_a = make_addr(0, 0, 0, 16'h5, 0);
    at_budget_m[6*NUM_BANKS+BANK_A] = 1'b1;
    enq_read(addr_a, 6, r_0);
    expect_true(rq_entry[r_0].throttle, "old interval's throttle missed");

    // Set and enqueue in the boundary cycle
    st.interval = 1'b1;
    stage_throttle(6, BANK_A);
    r_1 = stage_read(addr_a, 6);
    step();
    expect_true(!rq_entry[r_0].throttle, "old interval's set in the boundary cycle kept");
    expect_true(!rq_entry[r_1].throttle, "entry of the boundary cycle took the old interval's set");
    enq_read(addr_a, 6, r_2);
    expect_true(!rq_entry[r_2].throttle, "entry after the boundary took the old interval's set");

    // Boundary with no set, then sets one and two cycles after it
    for (int lag = 1; lag <= 2; lag++) begin
      stage_throttle(6, BANK_A);
      step();
      st.interval = 1'b1;
      r_1 = stage_read(addr_a, 6);
      step();
      expect_true(!rq_entry[r_0].throttle && !rq_entry[r_1].throttle,
                  "boundary did not clear, or an enqueue took the old bit");
      if (lag == 2) begin
        step();
      end
      stage_throttle(6, BANK_A);
      r_2 = stage_read(addr_a, 6);
      step();
      expect_true(rq_entry[r_0].throttle && rq_entry[r_1].throttle && rq_entry[r_2].throttle,
                  $sformatf("set %0d cycles after the boundary missed", lag));
    end

    // Random boundaries and sets
    set_traffic(.rd(30), .wr(25), .col(30), .row(40), .free(30), .throttle(30), .interval(7));
    run_random(3000);
    drain(3000);
  endtask

  // A set of a dependant's pair in the boundary cycle, for a dependant taken
  // before the boundary, a candidate weighed in the boundary cycle and one
  // that enters in it. Each held entry's own pair is set again two cycles
  // after the boundary, so it must then activate on its dependant's pair.
  task automatic test_boundary_dep();
    logic [BLK_W-1:0] addr_x;
    logic [BLK_W-1:0] addr_y;
    logic [BLK_W-1:0] addr_z;
    int               w_h;
    int               r_d;
    int               r_n;
    int               r_h;
    int               w_c;
    int               w_z;
    int               r_c;
    addr_x = make_addr(0, 1, 2, 16'h6, 1);
    addr_y = make_addr(1, 0, 0, 16'h7, 2);
    addr_z = make_addr(0, 0, 0, 16'h8, 3);

    // Dependant taken before the boundary
    at_budget_m[1*NUM_BANKS+BANK_B] = 1'b1;
    enq_write(addr_x, 1, w_h);
    enq_read(addr_x, 2, r_d);
    idle(1);
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 2),
                "write does not borrow from its dependant");
    at_budget_m[2*NUM_BANKS+BANK_B] = 1'b1;
    st.interval = 1'b1;
    stage_throttle(2, BANK_B);
    step();
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 1),
                "write not on its own budget after the boundary");

    // A new entry of the dependant's domain is weighed against the record
    r_n = stage_read(addr_x, 2);
    step();
    stage_throttle(1, BANK_B);
    step();
    expect_true(!rq_entry[r_n].throttle, "new entry of the dependant's pair throttled");
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 2),
                "write held by the old interval's set of its dependant's pair");
    row_cmd(CMD_ACT, BANK_B, 16'h6);
    col_cmd(1'b1, w_h, 1'b0);
    col_cmd(1'b0, r_d, 1'b0);
    col_cmd(1'b0, r_n, 1'b0);

    // Candidate that enters in the cycle before the boundary
    at_budget_m[3*NUM_BANKS+BANK_C] = 1'b1;
    enq_read(addr_y, 3, r_h);
    idle(2);
    enq_write(addr_y, 4, w_c);
    at_budget_m[4*NUM_BANKS+BANK_C] = 1'b1;
    st.interval = 1'b1;
    stage_throttle(4, BANK_C);
    step();
    step();
    stage_throttle(3, BANK_C);
    step();
    expect_true(!rq_entry[r_h].throttle && (int'(rq_entry[r_h].charge) == 4),
                "read held by the old interval's set of its candidate's pair");
    row_cmd(CMD_ACT, BANK_C, 16'h7);
    col_cmd(1'b0, r_h, 1'b0);
    col_cmd(1'b1, w_c, 1'b0);

    // Candidate that enters in the boundary cycle
    at_budget_m[5*NUM_BANKS+BANK_A] = 1'b1;
    enq_write(addr_z, 5, w_z);
    idle(2);
    at_budget_m[6*NUM_BANKS+BANK_A] = 1'b1;
    st.interval = 1'b1;
    stage_throttle(6, BANK_A);
    r_c = stage_read(addr_z, 6);
    step();
    expect_true(!rq_entry[r_c].throttle, "entry of the boundary cycle took the old interval's set");
    step();
    stage_throttle(5, BANK_A);
    step();
    expect_true(!wq_entry[w_z].throttle && (int'(wq_entry[w_z].charge) == 6),
                "write held by the old interval's set of its candidate's pair");
    idle(2);

    // Random traffic of many domains on few blocks with frequent boundaries
    pool_row = '{16'h1, 16'h1, 16'h2};
    set_traffic(.rd(35), .wr(35), .err(5), .col(20), .row(40), .free(30), .throttle(30),
                .exempt(10), .interval(9), .domain_count(8));
    run_random(6000);
    drain(4000);
  endtask

  task automatic test_caps();
    int r;
    int w;
    dom_cfg[5].rd_cap = 7'd2;
    dom_cfg[5].wr_cap = 6'd2;
    dom_cfg[6].wr_cap = 6'd0;
    idle(1);
    expect_true(rd_dom_room[5] && !wr_dom_at_cap[5] && !wr_dom_at_cap[6], "caps wrong when empty");
    enq_read(make_addr(0, 2, 0, 1, 0), 5, r);
    enq_read(make_addr(0, 2, 0, 1, 1), 5, r);
    expect_true(!rd_dom_room[5], "room at the read cap");
    enq_write(make_addr(0, 2, 1, 1, 0), 5, w);
    expect_true(!wr_dom_at_cap[5], "at cap below the write cap");
    enq_write(make_addr(0, 2, 1, 1, 1), 5, w);
    expect_true(wr_dom_at_cap[5], "not at cap at the write cap");
    row_cmd(CMD_ACT, {1'b0, 3'd2, 2'd1}, 1);
    col_cmd(1'b1, w, 1'b0);
    st.wf_v = 1'b1;
    st.wf_e = w;
    step();
    expect_true(!wr_dom_at_cap[5], "at cap after a release");
    row_cmd(CMD_ACT, {1'b0, 3'd2, 2'd0}, 1);
    col_cmd(1'b0, r, 1'b0);
    st.rf_v = 1'b1;
    st.rf_e = r;
    step();
    expect_true(rd_dom_room[5], "no room after a release");

    // Random caps, traffic that honours them
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d].rd_cap = 7'($urandom_range(1, 24));
      dom_cfg[d].wr_cap = 6'($urandom_range(0, 12));
    end
    honor_caps = 1'b1;
    set_traffic(.rd(60), .wr(40), .err(5), .col(50), .row(50), .free(50));
    run_random(3000);
    drain(3000);
  endtask

  task automatic test_age();
    set_traffic(.rd(70), .wr(60), .err(20), .col(60), .row(60), .free(45), .domain_count(16));
    run_random(5000);
    drain(3000);
  endtask

  task automatic test_starve();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d].starve = 16'($urandom_range(0, 300));
    end
    set_traffic(.rd(20), .wr(15), .col(8), .row(20), .free(30), .throttle(5), .quota(2), .off(1),
                .interval(700));
    run_random(6000);
    drain(6000);
  endtask

  // Steps until an entry turns starving, at most limit
  task automatic steps_to_starve(bit is_write, int entry, int limit, output int steps);
    steps = 0;
    while (!(is_write ? wq_entry[entry].starving : rq_entry[entry].starving) && (steps < limit)) begin
      step();
      steps++;
    end
  endtask

  // A held entry's wait starts again when it is released, for each cause of
  // hold (Scheduler 7.2). It turns starving more than STARVE and at most
  // STARVE + 32 cycles after its first cycle out of the hold (Scheduler 7.1).
  // An entry that activates on its dependant's pair is not held.
  task automatic test_starve_restart();
    localparam int STARVE = 100;
    logic [BLK_W-1:0] addr_a;
    logic [BLK_W-1:0] addr_b;
    logic [BLK_W-1:0] addr_c;
    logic [BLK_W-1:0] addr_d;
    int               r_b;
    int               w_q;
    int               r_p;
    int               w_h;
    int               r_d;
    int               steps;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d].starve = 16'(STARVE);
    end
    addr_a = make_addr(0, 0, 0, 16'h11, 2);
    addr_b = make_addr(1, 0, 0, 16'h12, 3);
    addr_c = make_addr(0, 1, 2, 16'h13, 4);
    addr_d = make_addr(0, 0, 0, 16'h14, 5);

    // Budget hold over several thresholds, released at the boundary
    at_budget_m[2*NUM_BANKS+BANK_A] = 1'b1;
    enq_read(addr_a, 2, r_b);
    idle(4 * STARVE);
    expect_true(rq_entry[r_b].throttle && !rq_entry[r_b].starving,
                "read at its budget not held, or starving");
    st.interval = 1'b1;
    step();
    steps_to_starve(1'b0, r_b, STARVE + 32, steps);
    expect_true((steps > STARVE) && rq_entry[r_b].starving,
                $sformatf("read starving %0d cycles after its budget hold ended", steps));

    // Quota hold, released by its rank's clear
    at_quota_m[3*NUM_BANKS+BANK_C] = 1'b1;
    enq_write(addr_b, 3, w_q);
    idle(3 * STARVE);
    expect_true(wq_entry[w_q].throttle && !wq_entry[w_q].starving,
                "write at its quota not held, or starving");
    st.q_clear = 2'b10;
    step();
    steps_to_starve(1'b1, w_q, STARVE + 32, steps);
    expect_true((steps > STARVE) && wq_entry[w_q].starving,
                $sformatf("write starving %0d cycles after its quota hold ended", steps));

    // Phase hold, released at the phase start
    off_m[0*NUM_DOMAINS+4] = 1'b1;
    enq_read(addr_c, 4, r_p);
    idle(3 * STARVE);
    expect_true(rq_entry[r_p].throttle && !rq_entry[r_p].starving,
                "read out of phase not held, or starving");
    st.off_v   = 1'b1;
    st.off_idx = 0 * NUM_DOMAINS + 4;
    step();
    steps_to_starve(1'b0, r_p, STARVE + 32, steps);
    expect_true((steps > STARVE) && rq_entry[r_p].starving,
                $sformatf("read starving %0d cycles after its phase hold ended", steps));

    // A write at its budget that borrows keeps its wait
    at_budget_m[5*NUM_BANKS+BANK_A] = 1'b1;
    enq_write(addr_d, 5, w_h);
    enq_read(addr_d, 6, r_d);
    idle(1);
    expect_true(!wq_entry[w_h].throttle && (int'(wq_entry[w_h].charge) == 6),
                "write does not borrow from its dependant");
    steps_to_starve(1'b1, w_h, STARVE + 32, steps);
    expect_true(wq_entry[w_h].starving && !wq_entry[w_h].throttle,
                "borrowing write not starving within its threshold");
    idle(2);

    // Random holds and releases with short thresholds
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d].starve = 16'($urandom_range(0, 200));
    end
    set_traffic(.rd(20), .wr(15), .col(6), .row(20), .free(30), .throttle(8), .exempt(10),
                .quota(3), .off(2), .interval(400));
    run_random(6000);
    drain(6000);
  endtask

  task automatic test_random_mix();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d].starve = 16'($urandom_range(50, 2000));
    end
    set_traffic(.rd(50), .wr(40), .err(5), .col(45), .row(55), .free(40), .throttle(4), .exempt(10),
                .quota(3), .off(1), .interval(500), .domain_count(6));
    run_random(12000);
    drain(4000);
  endtask

  task automatic test_reset_mid();
    int r;
    set_traffic(.rd(60), .wr(50), .err(5), .col(40), .row(50), .free(40), .throttle(5),
                .interval(300));
    for (int round = 0; round < 4; round++) begin
      run_random($urandom_range(200, 1500));
      do_reset($urandom_range(1, 4));
      expect_true(rq_count == '0 && wq_count == '0, "queues not empty after reset");
      enq_read(pool_addr(), 1, r);
    end
    drain(3000);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random_mix";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    st_idle      = '{default: 0};
    st           = st_idle;
    errors       = 0;
    cycle        = 0;
    seq_count    = 0;
    pool_bank    = '{BANK_A, BANK_B, BANK_C, 2};
    pool_row     = '{16'h1, 16'h2, 16'hA};
    pct_rd       = 40;
    pct_wr       = 30;
    pct_err      = 0;
    pct_col      = 40;
    pct_row      = 50;
    pct_free     = 40;
    pct_throttle = 0;
    pct_exempt   = 0;
    pct_quota    = 0;
    pct_off      = 0;
    interval_len = 0;
    domains      = 4;
    honor_caps   = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_cfg[d]        = DOM_CFG_RESET;
      dom_cfg[d].rd_cap = 7'd64;
      dom_cfg[d].wr_cap = 6'd32;
    end
    model_reset();
    rst_n = 1'b0;
    drive();

    @(negedge clk);
    do_reset(5);

    case (test_name)
      "links_raw":        test_links_raw();
      "links_war_waw":    test_links_war_waw();
      "links_same_cycle": test_links_same_cycle();
      "r5_reuse":         test_r5_reuse();
      "row_state":        test_row_state();
      "throttle":         test_throttle();
      "quota":            test_quota();
      "borrow":           test_borrow();
      "dep_first_held":   test_dep_first_held();
      "dep_second_held":  test_dep_second_held();
      "dep_late_hold":    test_dep_late_hold();
      "boundary":         test_boundary();
      "boundary_dep":     test_boundary_dep();
      "caps":             test_caps();
      "age":              test_age();
      "starve":           test_starve();
      "starve_restart":   test_starve_restart();
      "random_mix":       test_random_mix();
      "reset_mid":        test_reset_mid();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase

    $display(
        "activity: %0d cycles, %0d column commands, entry-cycles held %0d, urgent %0d, starving %0d, throttled %0d, row hit %0d, borrowing %0d",
        cycle, seen_issue, seen_held, seen_urgent, seen_starving, seen_throttle, seen_hit,
        seen_borrow);
    report();
    $finish;
  end

endmodule
