// =============================================================================
// hz_sched.sv : two-stage column and row command pick
// =============================================================================

module hz_sched
  import hz_pkg::*;
#(
  // Shortest time between two direction switches, cycles
  parameter int MODE_HOLD = 16
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input ctrl_cfg_t i_ctrl,
  input dom_cfg_t  i_dom_cfg[NUM_DOMAINS],

  // Live timing, read by the starvation bound assertion only
  input timing_cfg_t i_timing,

  // Queue state
  input entry_t                   i_rq_entry     [RQ_DEPTH],
  input entry_t                   i_wq_entry     [WQ_DEPTH],
  input logic   [   RQ_DEPTH-1:0] i_rq_older     [RQ_DEPTH],
  input logic   [   WQ_DEPTH-1:0] i_wq_older     [WQ_DEPTH],
  input logic   [   RQ_CNT_W-1:0] i_rq_count,
  input logic   [   WQ_CNT_W-1:0] i_wq_count,
  input logic   [NUM_DOMAINS-1:0] i_wr_dom_at_cap,

  // Bank state
  input bank_ready_t                 i_bank_ready,
  input logic        [NUM_BANKS-1:0] i_bank_open,

  // Blocks
  input logic                 i_act_stop,
  input logic [NUM_RANKS-1:0] i_act_block,
  input logic [NUM_RANKS-1:0] i_col_block,
  input logic [NUM_BANKS-1:0] i_bank_block,
  input logic                 i_maint_reserve,

  // Banks whose last ACT the activation throttles do not show yet
  input logic [NUM_BANKS-1:0] i_act_lag,

  // Issued command bus
  input issued_t i_issued0,
  input issued_t i_issued1,
  input logic    i_interval_start,

  // Grants
  output col_grant_t o_col_grant,
  output row_grant_t o_row_grant,
  output logic       o_write_mode
);

  typedef logic [ENTRY_IDX_W-1:0] entry_idx_t;

  localparam int WQ_W = WQ_IDX_W;

  // Stage 1
  logic                         write_mode;
  logic                         write_prep;
  logic       [NUM_DOMAINS-1:0] dom_credit;
  logic       [NUM_DOMAINS-1:0] dom_credit_last;
  logic       [NUM_DOMAINS-1:0] dom_weight_ok;
  logic                         credit_reload;
  logic       [NUM_DOMAINS-1:0] dom_act_credit;
  logic       [NUM_DOMAINS-1:0] dom_act_credit_last;
  logic                         act_reload;
  logic                         act_busy_r;
  logic       [NUM_DOMAINS-1:0] dom_row_live;
  logic       [   RQ_DEPTH-1:0] rq_flight;
  logic       [   WQ_DEPTH-1:0] wq_flight;

  logic       [  NUM_BANKS-1:0] rd_bank_hit;
  logic       [  NUM_BANKS-1:0] rd_bank_hit_multi;
  logic       [  NUM_BANKS-1:0] wr_bank_hit;
  logic       [  NUM_BANKS-1:0] wr_bank_hit_multi;
  logic       [  NUM_BANKS-1:0] rd_bank_miss;
  logic       [  NUM_BANKS-1:0] wr_bank_miss;
  logic       [  NUM_BANKS-1:0] bank_rd_col_ok;
  logic       [  NUM_BANKS-1:0] bank_wr_col_ok;
  logic       [  NUM_BANKS-1:0] bank_act_ok;
  logic       [  NUM_BANKS-1:0] bank_pre_ok;
  logic       [  NUM_BANKS-1:0] bank_hit_multi;
  logic       [  NUM_BANKS-1:0] bank_head_act_only;
  logic       [  NUM_BANKS-1:0] bank_row_wait;
  logic       [  NUM_RANKS-1:0] faw_full;

  logic       [   RQ_DEPTH-1:0] rq_avail;
  logic       [   RQ_DEPTH-1:0] rq_order_ok;
  logic       [   RQ_DEPTH-1:0] rq_live;
  logic       [   RQ_DEPTH-1:0] rq_starve;
  logic       [NUM_DOMAINS-1:0] rd_dom_live;
  logic       [NUM_DOMAINS-1:0] rd_dom_row_live;
  logic       [   WQ_DEPTH-1:0] wq_avail;
  logic       [   WQ_DEPTH-1:0] wq_order_ok;
  logic       [   WQ_DEPTH-1:0] wq_live;
  logic       [   WQ_DEPTH-1:0] wq_starve;
  logic       [   WQ_DEPTH-1:0] wq_urgent;
  logic       [   WQ_DEPTH-1:0] wq_hit;
  logic       [   WQ_DEPTH-1:0] wq_throttle;
  bank_idx_t                    wq_bank             [WQ_DEPTH];
  logic       [   WQ_DEPTH-1:0] wq_pending;
  domain_t                      wq_domain           [WQ_DEPTH];
  logic       [NUM_DOMAINS-1:0] wr_dom_live;
  logic       [NUM_DOMAINS-1:0] wr_dom_row_live;

  // Head
  logic                         head_valid;
  logic       [   RQ_DEPTH-1:0] rq_head;
  logic       [   WQ_DEPTH-1:0] wq_head;
  bank_idx_t                    head_bank;
  logic                         head_hit;
  logic                         head_miss;
  logic                         head_next_valid;
  logic                         head_next_write;
  logic       [   RQ_DEPTH-1:0] rq_next;
  logic       [   WQ_DEPTH-1:0] wq_next;
  logic       [  NUM_BANKS-1:0] head_keep_bank;
  logic       [  NUM_BANKS-1:0] head_own_bank;
  logic       [   RQ_DEPTH-1:0] rq_pair_hold;
  logic       [   WQ_DEPTH-1:0] wq_pair_hold;

  logic       [   RQ_DEPTH-1:0] rq_col_cand;
  logic       [   RQ_DEPTH-1:0] rq_col_head;
  logic       [   RQ_DEPTH-1:0] rq_col_starve;
  logic       [   RQ_DEPTH-1:0] rq_auto_pre;
  logic       [   RQ_DEPTH-1:0] rq_row_cand;
  logic       [   RQ_DEPTH-1:0] rq_row_act;
  logic       [   RQ_DEPTH-1:0] rq_row_head;
  logic       [   RQ_DEPTH-1:0] rq_row_starve;
  logic       [   RQ_DEPTH-1:0] rq_credit;
  logic       [   RQ_DEPTH-1:0] rq_weight_ok;
  logic       [   RQ_DEPTH-1:0] rq_act_credit;
  logic       [   WQ_DEPTH-1:0] wq_col_cand;
  logic       [   WQ_DEPTH-1:0] wq_col_head;
  logic       [   WQ_DEPTH-1:0] wq_col_starve;
  logic       [   WQ_DEPTH-1:0] wq_auto_pre;
  logic       [   WQ_DEPTH-1:0] wq_row_cand;
  logic       [   WQ_DEPTH-1:0] wq_row_act;
  logic       [   WQ_DEPTH-1:0] wq_row_head;
  logic       [   WQ_DEPTH-1:0] wq_row_starve;
  logic       [   WQ_DEPTH-1:0] wq_credit;
  logic       [   WQ_DEPTH-1:0] wq_weight_ok;
  logic       [   WQ_DEPTH-1:0] wq_act_credit;

  // Grants
  col_grant_t                   col_grant;
  row_grant_t                   row_grant;
  bank_idx_t                    col_bank;
  domain_t                      col_domain;
  bank_idx_t                    row_bank;
  domain_t                      row_domain;

  // ===========================================================================
  // Direction and share credit
  // ===========================================================================
  // Live entries: available and with their same-block order met
  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_order_ok[i] = i_rq_entry[i].order_ok;
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_order_ok[i] = i_wq_entry[i].order_ok;
      wq_urgent[i]   = i_wq_entry[i].urgent;
      wq_hit[i]      = i_wq_entry[i].row_hit;
      wq_throttle[i] = i_wq_entry[i].throttle;
      wq_bank[i]     = i_wq_entry[i].bank;
      wq_pending[i]  = i_wq_entry[i].pending;
      wq_domain[i]   = i_wq_entry[i].domain;
    end
  end

  assign rq_live = rq_avail & rq_order_ok;
  assign wq_live = wq_avail & wq_order_ok;

  hz_sched_dir #(
    .MODE_HOLD(MODE_HOLD)
  ) u_dir (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ctrl         (i_ctrl),
    .i_dom_cfg      (i_dom_cfg),
    .i_rd_live      (|rq_live),
    .i_wr_live      (|wq_live),
    .i_wr_avail     (wq_avail),
    .i_wq_live      (wq_live),
    .i_wq_hit       (wq_hit),
    .i_wq_urgent    (wq_urgent),
    .i_wq_throttle  (wq_throttle),
    .i_wq_bank      (wq_bank),
    .i_col_write    (col_grant.valid && col_grant.is_write),
    .i_col_bank     (col_bank),
    .i_wq_pending   (wq_pending),
    .i_wq_domain    (wq_domain),
    .i_wr_dom_at_cap(i_wr_dom_at_cap),
    .i_wr_dom_live  (wr_dom_live),
    .i_rd_dom_live  (rd_dom_live),
    .i_head_read    (head_next_valid && !head_next_write),
    .i_head_write   (head_next_valid && head_next_write),
    .o_write_mode   (write_mode),
    .o_write_prep   (write_prep)
  );

  hz_sched_head u_head (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rq_entry     (i_rq_entry),
    .i_wq_entry     (i_wq_entry),
    .i_rq_older     (i_rq_older),
    .i_wq_older     (i_wq_older),
    .i_rq_starve    (rq_starve),
    .i_wq_starve    (wq_starve),
    .i_rq_flight    (rq_flight),
    .i_wq_flight    (wq_flight),
    .o_valid        (head_valid),
    .o_rq_head      (rq_head),
    .o_wq_head      (wq_head),
    .o_bank         (head_bank),
    .o_hit          (head_hit),
    .o_miss         (head_miss),
    .o_next_valid   (head_next_valid),
    .o_next_is_write(head_next_write),
    .o_rq_next      (rq_next),
    .o_wq_next      (wq_next),
    .o_keep_bank    (head_keep_bank),
    .o_own_bank     (head_own_bank),
    .o_rq_pair_hold (rq_pair_hold),
    .o_wq_pair_hold (wq_pair_hold)
  );

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom_weight_ok[d] = (i_dom_cfg[d].weight != '0);
    end
  end

  hz_sched_credit u_credit (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_dom_cfg       (i_dom_cfg),
    .i_interval_start(i_interval_start),
    .i_charge_valid  (col_grant.valid),
    .i_charge_domain (col_domain),
    .i_dom_live      (write_mode ? wr_dom_live : rd_dom_live),
    .o_credit        (dom_credit),
    .o_credit_last   (dom_credit_last),
    .o_reload        (credit_reload)
  );

  // Activation credit, charged by every ACT grant
  hz_sched_credit u_act_credit (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_dom_cfg       (i_dom_cfg),
    .i_interval_start(i_interval_start),
    .i_charge_valid  (row_grant.valid && row_grant.is_act),
    .i_charge_domain (row_domain),
    .i_dom_live      (dom_row_live),
    .o_credit        (dom_act_credit),
    .o_credit_last   (dom_act_credit_last),
    .o_reload        (act_reload)
  );

  // A domain with activation credit had live row work in the previous cycle
  assign dom_row_live = write_mode ? wr_dom_row_live : rd_dom_row_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_busy_r <= 1'b0;
    end else begin
      act_busy_r <= |(dom_row_live & dom_act_credit);
    end
  end

  // ===========================================================================
  // Stage 1
  // ===========================================================================
  // Column commands of an entry on the bus now or granted for the next cycle
  always_comb begin
    logic bus_col;
    bus_col = i_issued0.slot.valid && i_issued0.from_queue && is_col_cmd(i_issued0.slot.cmd);
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_flight[i] = (bus_col && !i_issued0.is_write && (i_issued0.entry == entry_idx_t'(i))) ||
                     (col_grant.valid && !col_grant.is_write &&
                      (col_grant.entry == entry_idx_t'(i)));
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_flight[i] = (bus_col && i_issued0.is_write && (i_issued0.entry == entry_idx_t'(i))) ||
                     (col_grant.valid && col_grant.is_write &&
                      (col_grant.entry == entry_idx_t'(i)));
    end
  end

  hz_sched_bank u_bank (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_write_mode    (write_mode),
    .i_write_prep    (write_prep),
    .i_bank_ready    (i_bank_ready),
    .i_bank_open     (i_bank_open),
    .i_act_stop      (i_act_stop),
    .i_act_block     (i_act_block),
    .i_col_block     (i_col_block),
    .i_bank_block    (i_bank_block),
    .i_act_lag       (i_act_lag),
    .i_issued0       (i_issued0),
    .i_issued1       (i_issued1),
    .i_col_grant     (col_grant),
    .i_col_grant_bank(col_bank),
    .i_row_grant     (row_grant),
    .i_row_grant_bank(row_bank),
    .i_rd_hit        (rd_bank_hit),
    .i_rd_hit_multi  (rd_bank_hit_multi),
    .i_wr_hit        (wr_bank_hit),
    .i_wr_hit_multi  (wr_bank_hit_multi),
    .i_rd_miss       (rd_bank_miss),
    .i_wr_miss       (wr_bank_miss),
    .i_head_valid    (head_valid),
    .i_head_bank     (head_bank),
    .i_head_hit      (head_hit),
    .i_head_miss     (head_miss),
    .o_rd_col_ok     (bank_rd_col_ok),
    .o_wr_col_ok     (bank_wr_col_ok),
    .o_act_ok        (bank_act_ok),
    .o_pre_ok        (bank_pre_ok),
    .o_hit_multi     (bank_hit_multi),
    .o_head_act_only (bank_head_act_only),
    .o_row_wait      (bank_row_wait),
    .o_faw_full      (faw_full)
  );

  hz_sched_elig #(
    .DEPTH   (RQ_DEPTH),
    .IS_WRITE(1'b0)
  ) u_rd_elig (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_write_mode    (write_mode),
    .i_entry         (i_rq_entry),
    .i_entry_flight  (rq_flight),
    .i_act_stop      (i_act_stop),
    .i_act_block     (i_act_block),
    .i_col_block     (i_col_block),
    .i_bank_block    (i_bank_block),
    .i_dom_credit    (dom_credit),
    .i_dom_weight_ok (dom_weight_ok),
    .i_dom_act_credit(dom_act_credit),
    .o_bank_hit      (rd_bank_hit),
    .o_bank_hit_multi(rd_bank_hit_multi),
    .o_bank_miss     (rd_bank_miss),
    .i_bank_col_ok   (bank_rd_col_ok),
    .i_bank_act_ok   (bank_act_ok),
    .i_bank_pre_ok   (bank_pre_ok),
    .i_bank_hit_multi(bank_hit_multi),
    .i_bank_row_wait (bank_row_wait),
    .i_head          (rq_head),
    .i_head_act_only (bank_head_act_only),
    .i_pair_hold     (rq_pair_hold),
    .o_avail         (rq_avail),
    .o_starve        (rq_starve),
    .o_dom_live      (rd_dom_live),
    .o_dom_row_live  (rd_dom_row_live),
    .o_col_cand      (rq_col_cand),
    .o_col_head      (rq_col_head),
    .o_col_starve    (rq_col_starve),
    .o_auto_pre      (rq_auto_pre),
    .o_row_cand      (rq_row_cand),
    .o_row_act       (rq_row_act),
    .o_row_head      (rq_row_head),
    .o_row_starve    (rq_row_starve),
    .o_credit        (rq_credit),
    .o_weight_ok     (rq_weight_ok),
    .o_act_credit    (rq_act_credit)
  );

  hz_sched_elig #(
    .DEPTH   (WQ_DEPTH),
    .IS_WRITE(1'b1)
  ) u_wr_elig (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_write_mode    (write_mode),
    .i_entry         (i_wq_entry),
    .i_entry_flight  (wq_flight),
    .i_act_stop      (i_act_stop),
    .i_act_block     (i_act_block),
    .i_col_block     (i_col_block),
    .i_bank_block    (i_bank_block),
    .i_dom_credit    (dom_credit),
    .i_dom_weight_ok (dom_weight_ok),
    .i_dom_act_credit(dom_act_credit),
    .o_bank_hit      (wr_bank_hit),
    .o_bank_hit_multi(wr_bank_hit_multi),
    .o_bank_miss     (wr_bank_miss),
    .i_bank_col_ok   (bank_wr_col_ok),
    .i_bank_act_ok   (bank_act_ok),
    .i_bank_pre_ok   (bank_pre_ok),
    .i_bank_hit_multi(bank_hit_multi),
    .i_bank_row_wait (bank_row_wait),
    .i_head          (wq_head),
    .i_head_act_only (bank_head_act_only),
    .i_pair_hold     (wq_pair_hold),
    .o_avail         (wq_avail),
    .o_starve        (wq_starve),
    .o_dom_live      (wr_dom_live),
    .o_dom_row_live  (wr_dom_row_live),
    .o_col_cand      (wq_col_cand),
    .o_col_head      (wq_col_head),
    .o_col_starve    (wq_col_starve),
    .o_auto_pre      (wq_auto_pre),
    .o_row_cand      (wq_row_cand),
    .o_row_act       (wq_row_act),
    .o_row_head      (wq_row_head),
    .o_row_starve    (wq_row_starve),
    .o_credit        (wq_credit),
    .o_weight_ok     (wq_weight_ok),
    .o_act_credit    (wq_act_credit)
  );

  // ===========================================================================
  // Stage 2 and grant registers
  // ===========================================================================
  hz_sched_grant u_grant (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_enable             (i_ctrl.enable),
    .i_maint_reserve      (i_maint_reserve),
    .i_write_mode         (write_mode),
    .i_write_prep         (write_prep),
    .i_rq_entry           (i_rq_entry),
    .i_wq_entry           (i_wq_entry),
    .i_rq_older           (i_rq_older),
    .i_wq_older           (i_wq_older),
    .i_rq_col_cand        (rq_col_cand),
    .i_rq_col_head        (rq_col_head),
    .i_rq_col_starve      (rq_col_starve),
    .i_rq_auto_pre        (rq_auto_pre),
    .i_rq_row_cand        (rq_row_cand),
    .i_rq_row_act         (rq_row_act),
    .i_rq_row_head        (rq_row_head),
    .i_rq_row_starve      (rq_row_starve),
    .i_rq_credit          (rq_credit),
    .i_rq_weight_ok       (rq_weight_ok),
    .i_rq_act_credit      (rq_act_credit),
    .i_wq_col_cand        (wq_col_cand),
    .i_wq_col_head        (wq_col_head),
    .i_wq_col_starve      (wq_col_starve),
    .i_wq_auto_pre        (wq_auto_pre),
    .i_wq_row_cand        (wq_row_cand),
    .i_wq_row_act         (wq_row_act),
    .i_wq_row_head        (wq_row_head),
    .i_wq_row_starve      (wq_row_starve),
    .i_wq_credit          (wq_credit),
    .i_wq_weight_ok       (wq_weight_ok),
    .i_wq_act_credit      (wq_act_credit),
    .i_reload             (credit_reload),
    .i_act_reload         (act_reload),
    .i_act_busy           (act_busy_r),
    .i_dom_credit_last    (dom_credit_last),
    .i_dom_act_credit_last(dom_act_credit_last),
    .i_faw_full           (faw_full),
    .i_rq_next            (rq_next),
    .i_wq_next            (wq_next),
    .i_keep_bank          (head_keep_bank),
    .i_own_bank           (head_own_bank),
    .o_col_grant          (col_grant),
    .o_col_bank           (col_bank),
    .o_col_domain         (col_domain),
    .o_row_grant          (row_grant),
    .o_row_bank           (row_bank),
    .o_row_domain         (row_domain)
  );

  assign o_col_grant  = col_grant;
  assign o_row_grant  = row_grant;
  assign o_write_mode = write_mode;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  function automatic int nck_to_cycles(int nck);
    return (nck + NCK_PER_CYCLE - 1) / NCK_PER_CYCLE;
  endfunction

  function automatic int max_of(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Starvation bound of domain d, in cycles, at the live timing
  //   starve[d] + LAG + START + (RQ_DEPTH + WQ_DEPTH) * ENTRY + MAINT + ABO
  //   LAG   = queue tick lag, starving at most 32 cycles past the threshold
  //   START = head steps after the entry starts starving
  //   ENTRY = max(TURN, ROW) + 1, one head to the next
  //   TURN  = MODE_HOLD + 6 + (CWL + 8 + tWTR_L)
  //   ROW   = 13 + ACT loss + column loss + (CWL + 8 + tWR) + tRP + tRCD
  //   ACT loss    = max(1, tRRD_L, tFAW)
  //   column loss = max(3, tCCD_L_WR)
  //   MAINT = (CWL + 8 + tWR) + BLOCK_COVER + tRP + tRFC1, one drain and REFab
  //   ABO   = stop bound + drain + settle + tRP + four tRFM, one episode
  localparam int LAG_CYCLES = 32;
  localparam int START_CYCLES = 2;
  localparam int TURN_PIPE = 6;
  localparam int ROW_PIPE = 13;
  localparam int ACT_LOSS_MIN = 1;
  localparam int COL_LOSS_MIN = 3;
  localparam int STOP_BOUND_MAX = 63;
  localparam int SETTLE_MAX = 255;
  localparam int RFM_MAX = 4;

  // The timing registers change only at apply points. Each entry is held to
  // the largest service term of its wait, so that a shorter timing applied
  // late in a wait does not shorten the bound of that wait.
  int unsigned service_now;

  always_comb begin
    int act_loss;
    int col_loss;
    int drain;
    int turn;
    int row;
    int entry;
    int maint;
    int abo;
    act_loss = max_of(ACT_LOSS_MIN, max_of(nck_to_cycles(int'(i_timing.t_rrd_l)),
                                           nck_to_cycles(int'(i_timing.t_faw))));
    col_loss = max_of(COL_LOSS_MIN, nck_to_cycles(int'(i_timing.t_ccd_l_wr)));
    drain = nck_to_cycles(int'(i_timing.t_cwl) + NCK_PER_CYCLE + int'(i_timing.t_wr));
    turn = MODE_HOLD + TURN_PIPE +
           nck_to_cycles(int'(i_timing.t_cwl) + NCK_PER_CYCLE + int'(i_timing.t_wtr_l));
    row = ROW_PIPE + act_loss + col_loss + drain + nck_to_cycles(int'(i_timing.t_rp)) +
          nck_to_cycles(int'(i_timing.t_rcd));
    entry = max_of(turn, row) + 1;
    maint = drain + BLOCK_COVER + nck_to_cycles(int'(i_timing.t_rp)) +
            nck_to_cycles(int'(i_timing.t_rfc1));
    abo = STOP_BOUND_MAX + drain + SETTLE_MAX + nck_to_cycles(int'(i_timing.t_rp)) +
          RFM_MAX * nck_to_cycles(int'(i_timing.t_rfm));
    service_now = unsigned'(LAG_CYCLES + START_CYCLES + (RQ_DEPTH + WQ_DEPTH) * entry + maint +
                            abo);
  end

  // Wait of every pending entry. It restarts in every cycle in which the entry
  // is throttled (activation budget, periodic quota or rotation phase), because
  // such an entry is outside the bound until its next interval or period. It
  // stops while its rank or bank is blocked for maintenance or an ABO episode,
  // which the MAINT and ABO terms cover once.
  int unsigned rq_wait[RQ_DEPTH];
  int unsigned wq_wait[WQ_DEPTH];
  int unsigned rq_service[RQ_DEPTH];
  int unsigned wq_service[WQ_DEPTH];
  int unsigned oldest_wait[NUM_DOMAINS];
  int unsigned oldest_service[NUM_DOMAINS];
  int unsigned rq_pending_count;
  int unsigned wq_pending_count;

  function automatic logic entry_blocked(bank_idx_t bank);
    logic [RANK_W-1:0] rank;
    rank = bank[BANK_W-1-:RANK_W];
    return i_col_block[rank] || i_act_block[rank] || i_act_stop || i_bank_block[bank];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (!i_rst_n || !i_ctrl.enable || !i_rq_entry[i].pending || i_rq_entry[i].throttle) begin
        rq_wait[i]    <= 0;
        rq_service[i] <= service_now;
      end else begin
        if (!entry_blocked(i_rq_entry[i].bank)) begin
          rq_wait[i] <= rq_wait[i] + 1;
        end
        if (service_now > rq_service[i]) begin
          rq_service[i] <= service_now;
        end
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (!i_rst_n || !i_ctrl.enable || !i_wq_entry[i].pending || i_wq_entry[i].throttle) begin
        wq_wait[i]    <= 0;
        wq_service[i] <= service_now;
      end else begin
        if (!entry_blocked(i_wq_entry[i].bank)) begin
          wq_wait[i] <= wq_wait[i] + 1;
        end
        if (service_now > wq_service[i]) begin
          wq_service[i] <= service_now;
        end
      end
    end
  end

  always_comb begin
    rq_pending_count = 0;
    wq_pending_count = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      oldest_wait[d]    = 0;
      oldest_service[d] = service_now;
    end
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (i_rq_entry[i].pending) begin
        rq_pending_count++;
        if (rq_wait[i] > oldest_wait[i_rq_entry[i].domain]) begin
          oldest_wait[i_rq_entry[i].domain]    = rq_wait[i];
          oldest_service[i_rq_entry[i].domain] = rq_service[i];
        end
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (i_wq_entry[i].pending) begin
        wq_pending_count++;
        if (wq_wait[i] > oldest_wait[i_wq_entry[i].domain]) begin
          oldest_wait[i_wq_entry[i].domain]    = wq_wait[i];
          oldest_service[i_wq_entry[i].domain] = wq_service[i];
        end
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_bound
    a_starve_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     oldest_wait[d] <= 32'(i_dom_cfg[d].starve) + oldest_service[d]);
  end

  // Grants
  a_no_grant_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         !i_ctrl.enable |=> !o_col_grant.valid && !o_row_grant.valid);
  a_maint_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_reserve |=> !o_row_grant.valid);
  a_slots_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         o_col_grant.valid && o_row_grant.valid |->
                                         col_bank != row_bank);
  a_row_after_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         o_row_grant.valid ##1 o_row_grant.valid |->
                                         row_bank != $past(
    row_bank
  ));
  a_write_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         o_col_grant.valid && o_col_grant.is_write |->
                                         int'(o_col_grant.entry) < WQ_DEPTH);

  // Granted entries, as the queue sees them in the grant cycle
  a_col_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                 o_col_grant.valid |->
                                 (o_col_grant.is_write ?
                                  (i_wq_entry[WQ_W'(o_col_grant.entry)].pending &&
                                   i_wq_entry[WQ_W'(o_col_grant.entry)].row_hit &&
                                   i_wq_entry[WQ_W'(o_col_grant.entry)].order_ok) :
                                  (i_rq_entry[o_col_grant.entry].pending &&
                                   i_rq_entry[o_col_grant.entry].row_hit &&
                                   i_rq_entry[o_col_grant.entry].order_ok)));
  a_row_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                 o_row_grant.valid |->
                                 (o_row_grant.is_write ?
                                  (i_wq_entry[WQ_W'(o_row_grant.entry)].pending &&
                                   !i_wq_entry[WQ_W'(o_row_grant.entry)].row_hit) :
                                  (i_rq_entry[o_row_grant.entry].pending &&
                                   !i_rq_entry[o_row_grant.entry].row_hit)));

  // Queue counts cover the pending entries
  a_rq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_pending_count <= 32'(i_rq_count));
  a_wq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_pending_count <= 32'(i_wq_count));
`endif

endmodule
