// =============================================================================
// hz_req_queue.sv : address map, read and write queues, hazard links
// =============================================================================

module hz_req_queue
  import hz_pkg::*;
  import hz_req_queue_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input dom_cfg_t i_dom_cfg[NUM_DOMAINS],

    // Read enqueue
    input  logic                       i_rd_enq_valid,
    input  logic    [BLOCK_ADDR_W-1:0] i_rd_enq_addr,
    input  domain_t                    i_rd_enq_domain,
    input  logic                       i_rd_enq_err,
    output logic                       o_rd_enq_ready,
    output logic    [    RQ_IDX_W-1:0] o_rd_enq_entry,
    output logic    [ NUM_DOMAINS-1:0] o_rd_dom_room,

    // Write enqueue
    input  logic                       i_wr_enq_valid,
    input  logic    [BLOCK_ADDR_W-1:0] i_wr_enq_addr,
    input  domain_t                    i_wr_enq_domain,
    input  logic                       i_wr_enq_exempt,
    input  logic                       i_wr_exempt_clear,
    output logic                       o_wr_enq_ready,
    output logic    [    WQ_IDX_W-1:0] o_wr_enq_entry,

    // Entry release
    input logic                i_rd_free_valid,
    input logic [RQ_IDX_W-1:0] i_rd_free_entry,
    input logic                i_wr_free_valid,
    input logic [WQ_IDX_W-1:0] i_wr_free_entry,

    // Issued command bus
    input issued_t i_issued0,
    input issued_t i_issued1,

    // Activation budgets
    input logic      [NUM_DOMAINS*NUM_BANKS-1:0] i_at_budget,
    input logic                                  i_throttle_set_valid,
    input domain_t                               i_throttle_set_domain,
    input bank_idx_t                             i_throttle_set_bank,
    input logic                                  i_interval_start,

    // Periodic quotas
    input logic      [NUM_DOMAINS*NUM_BANKS-1:0] i_at_quota,
    input logic                                  i_quota_set_valid,
    input domain_t                               i_quota_set_domain,
    input bank_idx_t                             i_quota_set_bank,
    input logic      [            NUM_RANKS-1:0] i_quota_clear,
    input logic      [NUM_RANKS*NUM_DOMAINS-1:0] i_off_phase,

    // Queue state
    output entry_t                   o_rq_entry     [RQ_DEPTH],
    output entry_t                   o_wq_entry     [WQ_DEPTH],
    output logic   [   RQ_DEPTH-1:0] o_rq_older     [RQ_DEPTH],
    output logic   [   WQ_DEPTH-1:0] o_wq_older     [WQ_DEPTH],
    output logic   [   RQ_CNT_W-1:0] o_rq_count,
    output logic   [   WQ_CNT_W-1:0] o_wq_count,
    output logic   [NUM_DOMAINS-1:0] o_wr_dom_at_cap,
    output logic   [  NUM_RANKS-1:0] o_rank_pending
);

  localparam int NUM_QUERY = 2;
  localparam int QUERY_RD = 0;
  localparam int QUERY_WR = 1;

  // Enqueue
  block_addr_t                rd_addr;
  block_addr_t                wr_addr;
  bank_idx_t                  rd_bank;
  bank_idx_t                  wr_bank;
  logic                       rd_fire;
  logic                       wr_fire;
  logic                       rd_ordered;
  logic        [RQ_IDX_W-1:0] rd_head;
  logic        [WQ_IDX_W-1:0] wr_head;
  logic        [RQ_CNT_W-1:0] rq_free_count;
  logic        [WQ_CNT_W-1:0] wq_free_count;

  // Bus
  row_event_t                 row_event;
  logic        [   ROW_W-1:0] act_row;
  cmd_e                       row_cmd;
  cmd_e                       col_cmd;
  logic                       unused_bus;
  logic                       col_on_bus;
  logic        [RQ_DEPTH-1:0] rq_issuing;
  logic        [WQ_DEPTH-1:0] wq_issuing;
  link_t                      col_done;
  link_t                      rd_release;
  link_t                      wr_release;

  // Entry state
  entry_t                     rq_entry       [   RQ_DEPTH];
  entry_t                     wq_entry       [   WQ_DEPTH];
  block_addr_t                rq_addr        [   RQ_DEPTH];
  block_addr_t                wq_addr        [   WQ_DEPTH];
  logic        [   GEN_W-1:0] rq_gen         [   RQ_DEPTH];
  logic        [   GEN_W-1:0] wq_gen         [   WQ_DEPTH];
  link_t                      rq_link        [   RQ_DEPTH];
  link_t                      wq_link        [   WQ_DEPTH];
  logic        [RQ_DEPTH-1:0] rq_valid;
  logic        [WQ_DEPTH-1:0] wq_valid;
  logic        [RQ_DEPTH-1:0] rq_pending;
  logic        [WQ_DEPTH-1:0] wq_pending;
  logic        [RQ_DEPTH-1:0] rq_tail;
  logic        [WQ_DEPTH-1:0] wq_tail;
  logic        [RQ_DEPTH-1:0] rq_alloc;
  logic        [WQ_DEPTH-1:0] wq_alloc;
  logic        [RQ_DEPTH-1:0] rq_free;
  logic        [WQ_DEPTH-1:0] wq_free;

  // Hazard results
  link_t                      rd_link;
  link_t                      wr_link;
  logic                       wr_tail;
  logic                       wr_urgent;
  logic        [RQ_DEPTH-1:0] rq_tail_clear;
  logic        [WQ_DEPTH-1:0] wq_tail_clear;
  logic        [WQ_DEPTH-1:0] wq_urgent_set;
  logic        [RQ_DEPTH-1:0] rq_rd_match;
  logic        [RQ_DEPTH-1:0] rq_wr_match;
  logic        [WQ_DEPTH-1:0] wq_rd_match;
  logic        [WQ_DEPTH-1:0] wq_wr_match;
  logic        [RQ_DEPTH-1:0] rq_follow_rd;
  logic        [RQ_DEPTH-1:0] rq_follow_wr;
  logic        [WQ_DEPTH-1:0] wq_follow_rd;
  logic        [WQ_DEPTH-1:0] wq_follow_wr;
  logic        [RQ_DEPTH-1:0] rq_follow_rd_r;
  logic        [RQ_DEPTH-1:0] rq_follow_wr_r;
  logic        [WQ_DEPTH-1:0] wq_follow_rd_r;
  logic        [WQ_DEPTH-1:0] wq_follow_wr_r;

  // New entry state
  bank_idx_t                  query_bank     [  NUM_QUERY];
  logic        [   ROW_W-1:0] query_row      [  NUM_QUERY];
  logic                       query_hit      [  NUM_QUERY];
  logic                       query_miss     [  NUM_QUERY];
  logic                       rd_budget_set;
  logic                       wr_budget_set;
  throttle_t                  rd_throttle;
  throttle_t                  wr_throttle;
  newcomer_t                  rd_new;
  newcomer_t                  wr_new;
  newcomer_t                  rd_new_r;
  newcomer_t                  wr_new_r;
  logic                       wr_exempt;
  logic        [  WAIT_W-1:0] rd_wait;
  logic        [  WAIT_W-1:0] wr_wait;
  logic        [  WAIT_W-1:0] dom_wait       [NUM_DOMAINS];
  logic        [  TICK_W-1:0] tick_count_r;
  logic                       tick_next;

  // Occupancy
  domain_t                    rq_domain      [   RQ_DEPTH];
  domain_t                    wq_domain      [   WQ_DEPTH];

  // ===========================================================================
  // Enqueue and free lists
  // ===========================================================================
  assign rd_addr    = block_addr_t'(i_rd_enq_addr);
  assign wr_addr    = block_addr_t'(i_wr_enq_addr);
  assign rd_bank    = {rd_addr.rank, rd_addr.bg, rd_addr.ba};
  assign wr_bank    = {wr_addr.rank, wr_addr.bg, wr_addr.ba};
  assign rd_fire    = i_rd_enq_valid && o_rd_enq_ready;
  assign wr_fire    = i_wr_enq_valid && o_wr_enq_ready;
  assign rd_ordered = rd_fire && !i_rd_enq_err;

  hz_req_queue_free_list #(
      .DEPTH(RQ_DEPTH)
  ) u_rq_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (rd_fire),
      .i_free      (i_rd_free_valid),
      .i_free_entry(i_rd_free_entry),
      .o_ready     (o_rd_enq_ready),
      .o_entry     (rd_head),
      .o_free_count(rq_free_count)
  );

  hz_req_queue_free_list #(
      .DEPTH(WQ_DEPTH)
  ) u_wq_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (wr_fire),
      .i_free      (i_wr_free_valid),
      .i_free_entry(i_wr_free_entry),
      .o_ready     (o_wr_enq_ready),
      .o_entry     (wr_head),
      .o_free_count(wq_free_count)
  );

  assign o_rd_enq_entry = rd_head;
  assign o_wr_enq_entry = wr_head;

  assign rq_alloc = rd_fire ? (RQ_DEPTH'(1'b1) << rd_head) : '0;
  assign wq_alloc = wr_fire ? (WQ_DEPTH'(1'b1) << wr_head) : '0;
  assign rq_free = i_rd_free_valid ? (RQ_DEPTH'(1'b1) << i_rd_free_entry) : '0;
  assign wq_free = i_wr_free_valid ? (WQ_DEPTH'(1'b1) << i_wr_free_entry) : '0;

  // ===========================================================================
  // Issued bus decode
  // ===========================================================================
  assign row_cmd = i_issued1.slot.cmd;
  assign col_cmd = i_issued0.slot.cmd;
  assign act_row = i_issued1.slot.row;

  always_comb begin
    row_event.act = i_issued1.slot.valid && (row_cmd == CMD_ACT);
    row_event.pre = i_issued1.slot.valid && (row_cmd == CMD_PRE);
    row_event.rank_close = i_issued1.slot.valid &&
                           ((row_cmd == CMD_PREA) || (row_cmd == CMD_REFAB) ||
                            (row_cmd == CMD_RFMAB));
    row_event.set_close  = i_issued1.slot.valid &&
                           ((row_cmd == CMD_PRESB) || (row_cmd == CMD_REFSB));
    row_event.row_bank = {i_issued1.slot.rank, i_issued1.slot.bg, i_issued1.slot.ba};
    row_event.col_close = i_issued0.slot.valid && ((col_cmd == CMD_RDA) || (col_cmd == CMD_WRA));
    row_event.col_bank = {i_issued0.slot.rank, i_issued0.slot.bg, i_issued0.slot.ba};
  end

  // Queue state follows bank commands only, never data or trace fields
  always_comb begin
    unused_bus = 1'b0;
    unused_bus = unused_bus ^ (^{i_issued0.slot.row, i_issued0.slot.col, i_issued0.slot.phase,
                        i_issued0.slot.trace, i_issued1.slot.col, i_issued1.slot.phase,
                        i_issued1.slot.trace, i_issued1.from_queue, i_issued1.is_write,
                   i_issued1.entry});
  end

  assign col_on_bus = i_issued0.slot.valid && is_col_cmd(
      i_issued0.slot.cmd
  ) && i_issued0.from_queue;

  assign rq_issuing = (col_on_bus && !i_issued0.is_write) ?
                      (RQ_DEPTH'(1'b1) << i_issued0.entry) : '0;
  assign wq_issuing = (col_on_bus && i_issued0.is_write) ?
                      (WQ_DEPTH'(1'b1) << i_issued0.entry[WQ_IDX_W-1:0]) : '0;

  always_comb begin
    col_done.valid = col_on_bus;
    col_done.is_write = i_issued0.is_write;
    col_done.entry = i_issued0.entry;
    col_done.gen      = i_issued0.is_write ? wq_gen[i_issued0.entry[WQ_IDX_W-1:0]] :
                                             rq_gen[i_issued0.entry];

    rd_release.valid = i_rd_free_valid;
    rd_release.is_write = 1'b0;
    rd_release.entry = i_rd_free_entry;
    rd_release.gen = rq_gen[i_rd_free_entry];

    wr_release.valid = i_wr_free_valid;
    wr_release.is_write = 1'b1;
    wr_release.entry = ENTRY_IDX_W'(i_wr_free_entry);
    wr_release.gen = wq_gen[i_wr_free_entry];
  end

  // ===========================================================================
  // Same-block hazards
  // ===========================================================================
  hz_req_queue_hazard u_hazard (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_enq       (rd_ordered),
      .i_rd_addr      (rd_addr),
      .i_wr_enq       (wr_fire),
      .i_wr_addr      (wr_addr),
      .i_wr_entry     (wr_head),
      .i_wr_gen       (wq_gen[wr_head]),
      .i_rq_addr      (rq_addr),
      .i_rq_valid     (rq_valid),
      .i_rq_pending   (rq_pending),
      .i_rq_tail      (rq_tail),
      .i_rq_gen       (rq_gen),
      .i_rq_issuing   (rq_issuing),
      .i_wq_addr      (wq_addr),
      .i_wq_valid     (wq_valid),
      .i_wq_pending   (wq_pending),
      .i_wq_tail      (wq_tail),
      .i_wq_gen       (wq_gen),
      .i_wq_issuing   (wq_issuing),
      .o_rd_link      (rd_link),
      .o_wr_link      (wr_link),
      .o_wr_tail      (wr_tail),
      .o_wr_urgent    (wr_urgent),
      .o_rq_rd_match  (rq_rd_match),
      .o_rq_wr_match  (rq_wr_match),
      .o_wq_rd_match  (wq_rd_match),
      .o_wq_wr_match  (wq_wr_match),
      .o_rq_tail_clear(rq_tail_clear),
      .o_wq_tail_clear(wq_tail_clear),
      .o_wq_urgent_set(wq_urgent_set)
  );

  // ===========================================================================
  // Row state of new entries
  // ===========================================================================
  assign query_bank[QUERY_RD] = rd_bank;
  assign query_bank[QUERY_WR] = wr_bank;
  assign query_row[QUERY_RD]  = rd_addr.row;
  assign query_row[QUERY_WR]  = wr_addr.row;

  hz_req_queue_bank_table #(
      .NUM_QUERY(NUM_QUERY)
  ) u_bank_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_event (row_event),
      .i_act_row   (act_row),
      .i_query_bank(query_bank),
      .i_query_row (query_row),
      .o_row_hit   (query_hit),
      .o_row_miss  (query_miss)
  );

  // ===========================================================================
  // Throttle and starvation of new entries
  // ===========================================================================

  // The at-budget and at-quota vectors are indexed {domain, bank} and the
  // off-phase vector {rank, domain}. A set broadcast in the enqueue cycle is
  // bypassed because the vectors may show it a cycle later. A budget set in
  // the boundary cycle is of the old interval and is dropped with its vector,
  // as in the entries.
  assign rd_budget_set = i_throttle_set_valid && (i_throttle_set_domain == i_rd_enq_domain) &&
                         (i_throttle_set_bank == rd_bank);
  assign wr_budget_set = i_throttle_set_valid && (i_throttle_set_domain == i_wr_enq_domain) &&
                         (i_throttle_set_bank == wr_bank);
  assign rd_throttle.budget = !i_interval_start &&
                              (rd_budget_set || i_at_budget[{i_rd_enq_domain, rd_bank}]);
  assign wr_throttle.budget = !i_interval_start &&
                              (wr_budget_set || i_at_budget[{i_wr_enq_domain, wr_bank}]);
  assign rd_throttle.quota  = (i_quota_set_valid && (i_quota_set_domain == i_rd_enq_domain) &&
                               (i_quota_set_bank == rd_bank)) ||
                              (!i_quota_clear[rd_addr.rank] &&
                               i_at_quota[{i_rd_enq_domain, rd_bank}]);
  assign wr_throttle.quota  = (i_quota_set_valid && (i_quota_set_domain == i_wr_enq_domain) &&
                               (i_quota_set_bank == wr_bank)) ||
                              (!i_quota_clear[wr_addr.rank] &&
                               i_at_quota[{i_wr_enq_domain, wr_bank}]);
  assign rd_throttle.off = i_off_phase[{rd_addr.rank, i_rd_enq_domain}];
  assign wr_throttle.off = i_off_phase[{wr_addr.rank, i_wr_enq_domain}];

  assign wr_exempt = i_wr_enq_exempt && !i_wr_exempt_clear;

  // Wait budget in 16-cycle ticks. Two extra ticks keep the first tick's
  // unknown phase from setting starving before the threshold has passed.
  // The sum is formed per domain so that the enqueue domain only selects.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_wait
    assign dom_wait[d] = WAIT_W'(i_dom_cfg[d].starve[CYC_W-1:TICK_W]) + WAIT_W'(2'd2);
  end

  assign rd_wait = dom_wait[i_rd_enq_domain];
  assign wr_wait = dom_wait[i_wr_enq_domain];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
    end
  end

  // The entries register the tick themselves, so it is decoded a cycle early
  assign tick_next = (tick_count_r == ~TICK_W'(1'b1));

  // ===========================================================================
  // Entries behind older entries of their block
  // ===========================================================================
  assign rd_new.domain = i_rd_enq_domain;
  assign rd_new.throttle = rd_throttle;
  assign rd_new.wait_ticks = rd_wait;
  assign wr_new.domain = i_wr_enq_domain;
  assign wr_new.throttle = wr_throttle;
  assign wr_new.wait_ticks = wr_wait;

  // A read and a write of one block entering together are ordered write
  // first, so the new write entry sees the read behind it.
  assign rq_follow_rd = {RQ_DEPTH{rd_ordered}} & rq_rd_match & rq_pending;
  assign rq_follow_wr = {RQ_DEPTH{wr_fire}} & rq_wr_match & rq_pending;
  assign wq_follow_rd = ({WQ_DEPTH{rd_ordered}} & wq_rd_match & wq_pending) |
                        (wr_urgent ? wq_alloc : '0);
  assign wq_follow_wr = {WQ_DEPTH{wr_fire}} & wq_wr_match & wq_pending;

  // The entries take the new requests of their block one cycle after the
  // enqueue, to keep the enqueue path off the wait and dependant logic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_follow_rd_r <= '0;
      rq_follow_wr_r <= '0;
      wq_follow_rd_r <= '0;
      wq_follow_wr_r <= '0;
      rd_new_r       <= '0;
      wr_new_r       <= '0;
    end else begin
      rq_follow_rd_r <= rq_follow_rd;
      rq_follow_wr_r <= rq_follow_wr;
      wq_follow_rd_r <= wq_follow_rd;
      wq_follow_wr_r <= wq_follow_wr;
      rd_new_r       <= rd_new;
      wr_new_r       <= wr_new;
    end
  end

  // ===========================================================================
  // Read entries
  // ===========================================================================
  for (genvar e = 0; e < RQ_DEPTH; e++) begin : g_rq
    hz_req_queue_entry u_entry (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_alloc              (rq_alloc[e]),
        .i_alloc_addr         (rd_addr),
        .i_alloc_domain       (i_rd_enq_domain),
        .i_alloc_err          (i_rd_enq_err),
        .i_alloc_exempt       (1'b0),
        .i_alloc_tail         (!i_rd_enq_err),
        .i_alloc_link         (i_rd_enq_err ? link_t'('0) : rd_link),
        .i_alloc_row_hit      (query_hit[QUERY_RD]),
        .i_alloc_row_miss     (query_miss[QUERY_RD]),
        .i_alloc_throttle     (rd_throttle),
        .i_alloc_urgent       (1'b0),
        .i_alloc_wait         (rd_wait),
        .i_follow_wr          (rq_follow_wr_r[e]),
        .i_wr_new             (wr_new_r),
        .i_follow_rd          (rq_follow_rd_r[e]),
        .i_rd_new             (rd_new_r),
        .i_free               (rq_free[e]),
        .i_col_issue          (rq_issuing[e]),
        .i_col_done           (col_done),
        .i_rd_release         (rd_release),
        .i_wr_release         (wr_release),
        .i_tail_clear         (rq_tail_clear[e]),
        .i_urgent_set         (1'b0),
        .i_row_event          (row_event),
        .i_act_row            (act_row),
        .i_throttle_set_valid (i_throttle_set_valid),
        .i_throttle_set_domain(i_throttle_set_domain),
        .i_throttle_set_bank  (i_throttle_set_bank),
        .i_interval_start     (i_interval_start),
        .i_quota_set_valid    (i_quota_set_valid),
        .i_quota_set_domain   (i_quota_set_domain),
        .i_quota_set_bank     (i_quota_set_bank),
        .i_quota_clear        (i_quota_clear),
        .i_off_phase          (i_off_phase),
        .i_exempt_clear       (1'b0),
        .i_tick_next          (tick_next),
        .i_dom_wait           (dom_wait),
        .o_entry              (rq_entry[e]),
        .o_valid              (rq_valid[e]),
        .o_pending            (rq_pending[e]),
        .o_tail               (rq_tail[e]),
        .o_addr               (rq_addr[e]),
        .o_gen                (rq_gen[e]),
        .o_link               (rq_link[e])
    );
  end

  // ===========================================================================
  // Write entries
  // ===========================================================================
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_wq
    hz_req_queue_entry u_entry (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_alloc              (wq_alloc[e]),
        .i_alloc_addr         (wr_addr),
        .i_alloc_domain       (i_wr_enq_domain),
        .i_alloc_err          (1'b0),
        .i_alloc_exempt       (wr_exempt),
        .i_alloc_tail         (wr_tail),
        .i_alloc_link         (wr_link),
        .i_alloc_row_hit      (query_hit[QUERY_WR]),
        .i_alloc_row_miss     (query_miss[QUERY_WR]),
        .i_alloc_throttle     (wr_throttle),
        .i_alloc_urgent       (wr_urgent),
        .i_alloc_wait         (wr_wait),
        .i_follow_wr          (wq_follow_wr_r[e]),
        .i_wr_new             (wr_new_r),
        .i_follow_rd          (wq_follow_rd_r[e]),
        .i_rd_new             (rd_new_r),
        .i_free               (wq_free[e]),
        .i_col_issue          (wq_issuing[e]),
        .i_col_done           (col_done),
        .i_rd_release         (rd_release),
        .i_wr_release         (wr_release),
        .i_tail_clear         (wq_tail_clear[e]),
        .i_urgent_set         (wq_urgent_set[e]),
        .i_row_event          (row_event),
        .i_act_row            (act_row),
        .i_throttle_set_valid (i_throttle_set_valid),
        .i_throttle_set_domain(i_throttle_set_domain),
        .i_throttle_set_bank  (i_throttle_set_bank),
        .i_interval_start     (i_interval_start),
        .i_quota_set_valid    (i_quota_set_valid),
        .i_quota_set_domain   (i_quota_set_domain),
        .i_quota_set_bank     (i_quota_set_bank),
        .i_quota_clear        (i_quota_clear),
        .i_off_phase          (i_off_phase),
        .i_exempt_clear       (i_wr_exempt_clear),
        .i_tick_next          (tick_next),
        .i_dom_wait           (dom_wait),
        .o_entry              (wq_entry[e]),
        .o_valid              (wq_valid[e]),
        .o_pending            (wq_pending[e]),
        .o_tail               (wq_tail[e]),
        .o_addr               (wq_addr[e]),
        .o_gen                (wq_gen[e]),
        .o_link               (wq_link[e])
    );
  end

  // ===========================================================================
  // Age order
  // ===========================================================================
  hz_req_queue_age #(
      .DEPTH(RQ_DEPTH)
  ) u_rq_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (rq_valid),
      .i_alloc      (rd_fire),
      .i_alloc_entry(rd_head),
      .o_older      (o_rq_older)
  );

  hz_req_queue_age #(
      .DEPTH(WQ_DEPTH)
  ) u_wq_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (wq_valid),
      .i_alloc      (wr_fire),
      .i_alloc_entry(wr_head),
      .o_older      (o_wq_older)
  );

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  for (genvar e = 0; e < RQ_DEPTH; e++) begin : g_rq_domain
    assign rq_domain[e] = rq_entry[e].domain;
  end

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_wq_domain
    assign wq_domain[e] = wq_entry[e].domain;
  end

  hz_req_queue_occupancy u_occupancy (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dom_cfg      (i_dom_cfg),
      .i_rd_enq       (rd_fire),
      .i_rd_enq_domain(i_rd_enq_domain),
      .i_wr_enq       (wr_fire),
      .i_wr_enq_domain(i_wr_enq_domain),
      .i_rd_free_valid(i_rd_free_valid),
      .i_rd_free_entry(i_rd_free_entry),
      .i_wr_free_valid(i_wr_free_valid),
      .i_wr_free_entry(i_wr_free_entry),
      .i_rq_valid     (rq_valid),
      .i_rq_domain    (rq_domain),
      .i_wq_valid     (wq_valid),
      .i_wq_domain    (wq_domain),
      .o_rq_count     (o_rq_count),
      .o_wq_count     (o_wq_count),
      .o_rd_dom_room  (o_rd_dom_room),
      .o_wr_dom_at_cap(o_wr_dom_at_cap)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    o_rank_pending = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq_pending[e]) begin
        o_rank_pending[rq_addr[e].rank] = 1'b1;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq_pending[e]) begin
        o_rank_pending[wq_addr[e].rank] = 1'b1;
      end
    end
  end

  assign o_rq_entry = rq_entry;
  assign o_wq_entry = wq_entry;

  // The small build leaves the block address bits above its row undecoded
  logic unused_enq_addr;
  assign unused_enq_addr = ^{i_rd_enq_addr, i_wr_enq_addr};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  function automatic logic link_live(link_t link);
    if (link.is_write) begin
      return link.valid && wq_valid[link.entry[WQ_IDX_W-1:0]] && wq_pending[link.entry[WQ_IDX_W-1:0]] &&
          (wq_gen[link.entry[WQ_IDX_W-1:0]] == link.gen) && (int'(link.entry) < WQ_DEPTH);
    end
    return link.valid && rq_valid[link.entry] && rq_pending[link.entry] && (rq_gen[link.entry] == link.gen);
  endfunction

  function automatic logic links_live();
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq_link[e].valid && !link_live(rq_link[e])) begin
        return 1'b0;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq_link[e].valid && !link_live(wq_link[e])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Handshakes
  a_rd_enq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_enq_valid |-> o_rd_enq_ready);
  a_wr_enq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_enq_valid |-> o_wr_enq_ready);
  a_rd_free_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     i_rd_free_valid |-> rq_valid[i_rd_free_entry]);
  a_wr_free_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     i_wr_free_valid |-> wq_valid[i_wr_free_entry]);

  // Issued bus
  a_slot0_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issued0.slot.valid |-> is_col_cmd(
      i_issued0.slot.cmd
  ));
  a_slot1_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issued1.slot.valid |-> !is_col_cmd(
      i_issued1.slot.cmd
  ));
  a_wq_entry_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     col_on_bus && i_issued0.is_write
                                     |-> (int'(i_issued0.entry) < WQ_DEPTH));

  // Occupancy against the free lists
  a_rq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   int'(o_rq_count) + int'(rq_free_count) == RQ_DEPTH);
  a_wq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   int'(o_wq_count) + int'(wq_free_count) == WQ_DEPTH);

  // The delayed wait minimum in the entries relies on this floor
  a_new_wait_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (rd_wait >= WAIT_W'(2'd2)) && (wr_wait >= WAIT_W'(2'd2)));

  // Every open link names the live allocation it was made to
  a_links_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) links_live());
`endif

endmodule
