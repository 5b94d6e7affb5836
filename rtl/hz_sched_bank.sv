// =============================================================================
// hz_sched_bank.sv : per-bank permissions and in-flight masks
// =============================================================================

module hz_sched_bank
  import hz_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_write_mode,
  input logic i_write_prep,

  // Bank state
  input bank_ready_t                 i_bank_ready,
  input logic        [NUM_BANKS-1:0] i_bank_open,

  // Blocks
  input logic                 i_act_stop,
  input logic [NUM_RANKS-1:0] i_act_block,
  input logic [NUM_RANKS-1:0] i_col_block,
  input logic [NUM_BANKS-1:0] i_bank_block,

  // Banks whose last ACT the activation throttles do not show yet
  input logic [NUM_BANKS-1:0] i_act_lag,

  // Commands on the bus now and granted for the next cycle
  input issued_t    i_issued0,
  input issued_t    i_issued1,
  input col_grant_t i_col_grant,
  input bank_idx_t  i_col_grant_bank,
  input row_grant_t i_row_grant,
  input bank_idx_t  i_row_grant_bank,

  // Queue summaries
  input logic [NUM_BANKS-1:0] i_rd_hit,
  input logic [NUM_BANKS-1:0] i_rd_hit_multi,
  input logic [NUM_BANKS-1:0] i_wr_hit,
  input logic [NUM_BANKS-1:0] i_wr_hit_multi,
  input logic [NUM_BANKS-1:0] i_rd_miss,
  input logic [NUM_BANKS-1:0] i_wr_miss,

  // Oldest starving entry
  input logic      i_head_valid,
  input bank_idx_t i_head_bank,
  input logic      i_head_hit,
  input logic      i_head_miss,

  // Permissions for the issue cycle
  output logic [NUM_BANKS-1:0] o_rd_col_ok,
  output logic [NUM_BANKS-1:0] o_wr_col_ok,
  output logic [NUM_BANKS-1:0] o_act_ok,
  output logic [NUM_BANKS-1:0] o_pre_ok,
  output logic [NUM_BANKS-1:0] o_hit_multi,
  output logic [NUM_BANKS-1:0] o_head_act_only,

  // Banks whose row commands wait on the bank itself, one cycle late
  output logic [NUM_BANKS-1:0] o_row_wait,

  // Rank had an ACT on the bus in each of the last two cycles and one granted
  output logic [NUM_RANKS-1:0] o_faw_full
);

  localparam int RANK_BG_W = RANK_W + BG_W;
  localparam int NUM_RANK_BG = NUM_RANKS * NUM_BG;
  // Column commands that an open row may take while a miss waits in its bank
  localparam int HIT_CAP = 8;
  localparam int HIT_CNT_W = $clog2(HIT_CAP + 1);

  typedef logic [RANK_BG_W-1:0] rank_bg_t;
  typedef logic [RANK_W-1:0] rank_t;

  logic                        bus_col;
  logic                        bus_col_ap;
  logic                        bus_col_wr;
  logic                        bus_row;
  logic                        bus_act;
  logic                        bus_maint_rank;
  logic                        bus_maint_set;
  bank_idx_t                   bus_col_bank;
  bank_idx_t                   bus_row_bank;

  logic      [  NUM_BANKS-1:0] row_flight;
  logic      [  NUM_BANKS-1:0] col_flight;
  logic      [  NUM_BANKS-1:0] ap_flight;
  logic      [  NUM_BANKS-1:0] maint_mask;
  logic      [  NUM_BANKS-1:0] act_ready;
  logic      [  NUM_BANKS-1:0] pre_ready;
  logic      [  NUM_RANKS-1:0] wr_flight_rank;
  logic      [NUM_RANK_BG-1:0] wr_flight_bg;
  logic      [  NUM_BANKS-1:0] rank_act_block;
  logic      [  NUM_BANKS-1:0] rank_col_block;
  logic      [  NUM_BANKS-1:0] rank_wr_flight;
  logic      [  NUM_BANKS-1:0] bg_wr_flight;
  logic      [  NUM_BANKS-1:0] head_dec;
  logic      [  NUM_BANKS-1:0] starve_pre;
  logic      [  NUM_BANKS-1:0] head_keep;
  logic      [  NUM_BANKS-1:0] hit_cur;
  logic      [  NUM_BANKS-1:0] miss_cur;
  logic      [  NUM_BANKS-1:0] capped;
  logic      [  NUM_BANKS-1:0] capped_pre;
  logic      [  HIT_CNT_W-1:0] hit_count_r      [NUM_BANKS];
  logic      [  NUM_BANKS-1:0] col_common;
  logic      [  NUM_RANKS-1:0] rank_act_any;
  logic      [  NUM_BANKS-1:0] row_wait;
  logic      [  NUM_BANKS-1:0] row_wait_r;

  logic      [  NUM_RANKS-1:0] act_bus;
  logic      [  NUM_RANKS-1:0] act_grant;
  logic      [  NUM_RANKS-1:0] act_prev_r;
  logic      [  NUM_RANKS-1:0] faw_full_r;
  logic                        unused_fields;

  // ===========================================================================
  // Commands on the bus this cycle
  // ===========================================================================
  assign bus_col = i_issued0.slot.valid && is_col_cmd(i_issued0.slot.cmd);
  assign bus_col_ap   = bus_col && ((i_issued0.slot.cmd == CMD_RDA) ||
                                    (i_issued0.slot.cmd == CMD_WRA));
  assign bus_col_wr = bus_col && is_write_cmd(i_issued0.slot.cmd);
  assign bus_col_bank = {i_issued0.slot.rank, i_issued0.slot.bg, i_issued0.slot.ba};

  assign bus_act = i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_ACT);
  assign bus_row = bus_act || (i_issued1.slot.valid && (i_issued1.slot.cmd == CMD_PRE));
  assign bus_row_bank = {i_issued1.slot.rank, i_issued1.slot.bg, i_issued1.slot.ba};

  // Maintenance on the bus is masked here for one cycle beyond its own block
  assign bus_maint_rank = i_issued1.slot.valid &&
                          ((i_issued1.slot.cmd == CMD_PREA) ||
                           (i_issued1.slot.cmd == CMD_REFAB) ||
                           (i_issued1.slot.cmd == CMD_RFMAB));
  assign bus_maint_set  = i_issued1.slot.valid &&
                          ((i_issued1.slot.cmd == CMD_PRESB) ||
                           (i_issued1.slot.cmd == CMD_REFSB));

  // ===========================================================================
  // In-flight masks for bus cycles t and t+1
  // ===========================================================================
  always_comb begin
    wr_flight_rank = '0;
    wr_flight_bg   = '0;
    if (bus_col_wr) begin
      wr_flight_rank[bus_col_bank[BANK_W-1-:RANK_W]]        = 1'b1;
      wr_flight_bg[rank_bg_t'(bus_col_bank[BANK_W-1:BA_W])] = 1'b1;
    end
    if (i_col_grant.valid && i_col_grant.is_write) begin
      wr_flight_rank[i_col_grant_bank[BANK_W-1-:RANK_W]]        = 1'b1;
      wr_flight_bg[rank_bg_t'(i_col_grant_bank[BANK_W-1:BA_W])] = 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_idx_t              bank;
      logic      [RANK_W-1:0] rank;

      bank = bank_idx_t'(b);
      rank = bank[BANK_W-1-:RANK_W];

      row_flight[b] = (bus_row && (bus_row_bank == bank)) ||
                      (i_row_grant.valid && (i_row_grant_bank == bank));
      col_flight[b] = (bus_col && (bus_col_bank == bank)) ||
                      (i_col_grant.valid && (i_col_grant_bank == bank));
      ap_flight[b]  = (bus_col_ap && (bus_col_bank == bank)) ||
                      (i_col_grant.valid && i_col_grant.auto_pre && (i_col_grant_bank == bank));
      maint_mask[b] = (bus_row_bank[BANK_W-1-:RANK_W] == rank) &&
                      (bus_maint_rank ||
                       (bus_maint_set && (bus_row_bank[BA_W-1:0] == bank[BA_W-1:0])));

      rank_act_block[b] = i_act_block[rank];
      rank_col_block[b] = i_col_block[rank];
      rank_wr_flight[b] = wr_flight_rank[rank];
      bg_wr_flight[b] = wr_flight_bg[rank_bg_t'(bank[BANK_W-1:BA_W])];
    end
  end

  // ===========================================================================
  // Permissions
  // ===========================================================================
  // A bank takes no row command while the throttles do not show its last ACT
  // yet. Otherwise, with a tRAS or tRC shorter than the count pipeline, another
  // request of the same pair could close the row that the pair's last allowed
  // ACT opened, or open a second one.
  assign act_ready = i_bank_ready.act & ~i_act_lag;
  assign pre_ready = i_bank_ready.pre & ~i_act_lag;

  // Only the oldest starving entry overrides the row-hit-first rule. A miss
  // takes its bank, a hit keeps its row open against every PRE, and a closed
  // bank opens at its row. Younger starving entries follow the normal rules,
  // so two of them can never close each other's rows in turn.
  assign head_dec = {NUM_BANKS{i_head_valid}} & (NUM_BANKS'(1'b1) << i_head_bank);
  assign starve_pre      = head_dec & {NUM_BANKS{i_head_miss}} & ~rank_act_block & ~i_bank_block &
                           {NUM_BANKS{!i_act_stop}};
  assign head_keep = head_dec & {NUM_BANKS{i_head_hit}};
  assign o_head_act_only = head_dec & {NUM_BANKS{!i_head_hit && !i_head_miss}};
  assign hit_cur = i_write_mode ? i_wr_hit : i_rd_hit;
  assign o_hit_multi = i_rd_hit_multi | i_wr_hit_multi | (i_rd_hit & i_wr_hit);

  // A row that has taken HIT_CAP column commands while a miss of the current
  // direction waited in its bank is closed for that miss like a head's bank.
  // The column grant of this cycle counts already, so that no hit past the
  // cap is offered to stage 2. During write prep, write misses count in read
  // mode as well.
  assign miss_cur = i_write_mode ? i_wr_miss :
                    (i_rd_miss | (i_wr_miss & {NUM_BANKS{i_write_prep}}));

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      capped[b] = (int'(hit_count_r[b]) == HIT_CAP) ||
                  ((int'(hit_count_r[b]) == HIT_CAP - 1) && i_col_grant.valid &&
                   (i_col_grant_bank == bank_idx_t'(b)));
    end
  end
  assign capped_pre = capped & miss_cur & ~head_keep & ~rank_act_block & ~i_bank_block &
                      {NUM_BANKS{!i_act_stop}};

  assign col_common  = i_bank_open & ~i_bank_block & ~rank_col_block & ~starve_pre & ~capped_pre &
                       ~row_flight & ~ap_flight & ~maint_mask;

  // WR to RD on one rank and WR to WR in one bank group span more than three cycles
  assign o_rd_col_ok = i_bank_ready.rd & col_common & ~rank_wr_flight;
  assign o_wr_col_ok = i_bank_ready.wr & col_common & ~bg_wr_flight;

  assign o_act_ok    = act_ready & ~i_bank_open & ~i_bank_block & ~rank_act_block &
                       {NUM_BANKS{!i_act_stop}} & ~row_flight & ~maint_mask;

  assign o_pre_ok    = pre_ready & i_bank_open & ~i_bank_block & ~rank_act_block &
                       ~rank_col_block & (~hit_cur | starve_pre | capped_pre) & ~head_keep &
                       ~row_flight & ~col_flight & ~maint_mask;

  // ===========================================================================
  // Row work held by its own bank
  // ===========================================================================
  // A closed bank that cannot take an ACT while another closed bank of its rank
  // can is waiting for its own tRP or tRC, not for a rank rule. An open bank
  // waits for its PRE timing or for the queued hits of the row-hit-first rule.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_act_any[r] = |(act_ready[r*BANKS_PER_RANK+:BANKS_PER_RANK] &
                          ~i_bank_open[r*BANKS_PER_RANK+:BANKS_PER_RANK]);
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = r * BANKS_PER_RANK; b < (r + 1) * BANKS_PER_RANK; b++) begin
        if (i_bank_open[b]) begin
          row_wait[b] = !pre_ready[b] || (hit_cur[b] && !starve_pre[b] && !capped_pre[b]);
        end else begin
          row_wait[b] = !act_ready[b] && rank_act_any[r];
        end
      end
    end
  end

  // Registered because it only steers the activation credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_wait_r <= '0;
    end else begin
      row_wait_r <= row_wait;
    end
  end

  assign o_row_wait = row_wait_r;

  // ===========================================================================
  // Column commands taken by each open row while a miss waits
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || (i_row_grant.valid && (i_row_grant_bank == bank_idx_t'(b)))) begin
        hit_count_r[b] <= '0;
      end else if (i_col_grant.valid && (i_col_grant_bank == bank_idx_t'(b)) && miss_cur[b] &&
                   (int'(hit_count_r[b]) != HIT_CAP)) begin
        hit_count_r[b] <= hit_count_r[b] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Four-activate window
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      act_bus[r] = bus_act && (bus_row_bank[BANK_W-1-:RANK_W] == rank_t'(r));
      act_grant[r] = i_row_grant.valid && i_row_grant.is_act &&
                     (i_row_grant_bank[BANK_W-1-:RANK_W] == rank_t'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_prev_r <= '0;
      faw_full_r <= '0;
    end else begin
      act_prev_r <= act_bus;
      faw_full_r <= act_prev_r & act_bus & act_grant;
    end
  end

  assign o_faw_full = faw_full_r;

  // Fields that only the issue stage and the queues use
  assign unused_fields = ^{i_issued0.slot.row, i_issued0.slot.col, i_issued0.slot.phase,
                           i_issued0.slot.trace, i_issued0.from_queue, i_issued0.is_write,
                           i_issued0.entry, i_issued1.slot.row, i_issued1.slot.col,
                           i_issued1.slot.phase, i_issued1.slot.trace, i_issued1.from_queue,
                           i_issued1.is_write, i_issued1.entry, i_col_grant.entry,
                           i_row_grant.is_write, i_row_grant.entry};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_act_pre_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_act_ok & o_pre_ok) == '0);
  a_col_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     ((o_rd_col_ok | o_wr_col_ok) & ~i_bank_open) == '0);
  a_head_row_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pre_ok & head_keep) == '0);
  a_pre_no_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (o_pre_ok & (o_rd_col_ok | o_wr_col_ok) & hit_cur) == '0);
  a_lag_no_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     ((o_act_ok | o_pre_ok) & i_act_lag) == '0);
  a_row_bus_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_row |-> i_issued1.from_queue);
  a_col_bus_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_col |-> i_issued0.from_queue);
`endif

endmodule
