// =============================================================================
// hz_sched_elig.sv : stage 1 eligibility and classes of one queue
// =============================================================================

module hz_sched_elig
  import hz_pkg::*;
#(
  parameter int DEPTH    = RQ_DEPTH,
  parameter bit IS_WRITE = 1'b0
) (
  input logic   i_clk,
  input logic   i_rst_n,
  input logic   i_write_mode,
  input entry_t i_entry     [DEPTH],

  // Column command of the entry on the bus or granted
  input logic [DEPTH-1:0] i_entry_flight,

  // Blocks
  input logic                 i_act_stop,
  input logic [NUM_RANKS-1:0] i_act_block,
  input logic [NUM_RANKS-1:0] i_col_block,
  input logic [NUM_BANKS-1:0] i_bank_block,

  // Share credit per domain after the grant in flight, and after a reload
  input logic [NUM_DOMAINS-1:0] i_dom_credit,
  input logic [NUM_DOMAINS-1:0] i_dom_weight_ok,
  input logic [NUM_DOMAINS-1:0] i_dom_act_credit,

  // Per-bank hit and miss summaries of this queue
  output logic [NUM_BANKS-1:0] o_bank_hit,
  output logic [NUM_BANKS-1:0] o_bank_hit_multi,
  output logic [NUM_BANKS-1:0] o_bank_miss,

  // Per-bank permissions for the issue cycle
  input logic [NUM_BANKS-1:0] i_bank_col_ok,
  input logic [NUM_BANKS-1:0] i_bank_act_ok,
  input logic [NUM_BANKS-1:0] i_bank_pre_ok,
  input logic [NUM_BANKS-1:0] i_bank_hit_multi,
  input logic [NUM_BANKS-1:0] i_bank_row_wait,

  // Oldest starving entry, and banks that only it may activate
  input logic [    DEPTH-1:0] i_head,
  input logic [NUM_BANKS-1:0] i_head_act_only,

  // Row commands held for an older entry of the pair in the other queue
  input logic [DEPTH-1:0] i_pair_hold,

  // Entry and domain summaries for direction, credit and the head
  output logic [      DEPTH-1:0] o_avail,
  output logic [      DEPTH-1:0] o_starve,
  output logic [NUM_DOMAINS-1:0] o_dom_live,
  output logic [NUM_DOMAINS-1:0] o_dom_row_live,

  // Stage 1 registers
  output logic [DEPTH-1:0] o_col_cand,
  output logic [DEPTH-1:0] o_col_head,
  output logic [DEPTH-1:0] o_col_starve,
  output logic [DEPTH-1:0] o_auto_pre,
  output logic [DEPTH-1:0] o_row_cand,
  output logic [DEPTH-1:0] o_row_act,
  output logic [DEPTH-1:0] o_row_head,
  output logic [DEPTH-1:0] o_row_starve,
  output logic [DEPTH-1:0] o_credit,
  output logic [DEPTH-1:0] o_weight_ok,
  output logic [DEPTH-1:0] o_act_credit
);

  typedef logic [NUM_BANKS-1:0] bank_vec_t;
  typedef logic [RANK_W-1:0] rank_t;

  localparam int LEVELS = $clog2(DEPTH);
  localparam int LEAVES = 1 << LEVELS;

  logic [NUM_BANKS-1:0] bank_dec       [      DEPTH];
  logic [NUM_BANKS-1:0] hit_dec        [      DEPTH];
  logic [NUM_BANKS-1:0] miss_any;
  logic [NUM_BANKS-1:0] tree_any       [   2*LEAVES];
  logic [NUM_BANKS-1:0] tree_multi     [   2*LEAVES];
  logic [    DEPTH-1:0] avail;
  logic [    DEPTH-1:0] live;
  logic [    DEPTH-1:0] live_by_dom    [NUM_DOMAINS];
  logic [    DEPTH-1:0] row_live;
  logic [    DEPTH-1:0] row_live_by_dom[NUM_DOMAINS];

  logic [    DEPTH-1:0] col_cand_nxt;
  logic [    DEPTH-1:0] row_cand_nxt;
  logic [    DEPTH-1:0] row_act_nxt;
  logic [    DEPTH-1:0] credit_nxt;
  logic [    DEPTH-1:0] weight_ok_nxt;
  logic [    DEPTH-1:0] act_credit_nxt;
  logic [    DEPTH-1:0] auto_pre_nxt;
  logic [    DEPTH-1:0] starving;

  logic                 dir_match;

  assign dir_match = (i_write_mode == IS_WRITE);

  // ===========================================================================
  // Per-bank summaries
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      bank_dec[i] = bank_vec_t'(1) << i_entry[i].bank;
      hit_dec[i]     = bank_dec[i] & {NUM_BANKS{i_entry[i].pending && i_entry[i].row_hit &&
                                                !i_entry_flight[i]}};
    end
  end

  // A hit whose column is already on the bus or granted no longer holds its row
  // open, so the next hit of a run can still close the row with auto-precharge.

  // OR trees over the entries, and a two-or-more tree for the hits
  always_comb begin
    tree_any[0]   = '0;
    tree_multi[0] = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      if (leaf < DEPTH) begin
        tree_any[LEAVES+leaf] = hit_dec[leaf%DEPTH];
      end else begin
        tree_any[LEAVES+leaf] = '0;
      end
      tree_multi[LEAVES+leaf] = '0;
    end
    for (int node = LEAVES - 1; node >= 1; node--) begin
      tree_any[node] = tree_any[2*node] | tree_any[2*node+1];
      tree_multi[node] = tree_multi[2*node] | tree_multi[2*node+1] |
                         (tree_any[2*node] & tree_any[2*node+1]);
    end
  end

  assign o_bank_hit       = tree_any[1];
  assign o_bank_hit_multi = tree_multi[1];

  // Misses that may precharge their bank, for the cap on hits ahead of them
  always_comb begin
    miss_any = '0;
    for (int i = 0; i < DEPTH; i++) begin
      miss_any = miss_any | (bank_dec[i] & {NUM_BANKS{i_entry[i].pending && i_entry[i].row_miss &&
                                                      !i_entry[i].throttle && !i_pair_hold[i]}});
    end
  end

  assign o_bank_miss = miss_any;

  // ===========================================================================
  // Per-entry eligibility
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      rank_t rank;
      logic  closed;
      logic  stuck;

      rank = i_entry[i].bank[BANK_W-1-:RANK_W];
      closed = !i_entry[i].row_hit && !i_entry[i].row_miss;

      col_cand_nxt[i] = i_entry[i].pending && i_entry[i].row_hit && i_entry[i].order_ok &&
                        dir_match && i_bank_col_ok[i_entry[i].bank] && !i_entry_flight[i];

      // A closed bank of the head opens only at the head's row
      row_act_nxt[i] = !i_entry[i].row_miss;
      row_cand_nxt[i] = i_entry[i].pending && !i_entry[i].throttle && !i_pair_hold[i] &&
                        ((closed && i_bank_act_ok[i_entry[i].bank] &&
                          (i_head[i] || !i_head_act_only[i_entry[i].bank])) ||
                         (i_entry[i].row_miss && i_bank_pre_ok[i_entry[i].bank]));

      credit_nxt[i] = i_dom_credit[i_entry[i].domain];
      weight_ok_nxt[i] = i_dom_weight_ok[i_entry[i].domain];
      act_credit_nxt[i] = i_dom_act_credit[i_entry[i].domain];
      auto_pre_nxt[i] = !i_bank_hit_multi[i_entry[i].bank];
      starving[i] = i_entry[i].starving;

      // Throttled misses, maintenance blocks and row commands held for an older
      // entry of the pair do not count as waiting work
      stuck = (i_entry[i].throttle && !i_entry[i].row_hit) || i_col_block[rank] ||
              i_bank_block[i_entry[i].bank] ||
              (!i_entry[i].row_hit && (i_act_stop || i_act_block[rank] || i_pair_hold[i]));
      avail[i] = i_entry[i].pending && !stuck;
      live[i] = avail[i] && i_entry[i].order_ok;
      row_live[i] = live[i] && !i_entry[i].row_hit && !i_bank_row_wait[i_entry[i].bank];
    end
  end

  // ===========================================================================
  // Queue summaries
  // ===========================================================================
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int i = 0; i < DEPTH; i++) begin
        live_by_dom[d][i]     = live[i] && (i_entry[i].domain == domain_t'(d));
        row_live_by_dom[d][i] = row_live[i] && (i_entry[i].domain == domain_t'(d));
      end
      o_dom_live[d]     = |live_by_dom[d];
      o_dom_row_live[d] = |row_live_by_dom[d];
    end
  end

  assign o_avail  = avail;
  assign o_starve = live & starving;

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_cand   <= '0;
      o_col_head   <= '0;
      o_col_starve <= '0;
      o_auto_pre   <= '0;
      o_row_cand   <= '0;
      o_row_act    <= '0;
      o_row_head   <= '0;
      o_row_starve <= '0;
      o_credit     <= '0;
      o_weight_ok  <= '0;
      o_act_credit <= '0;
    end else begin
      o_col_cand   <= col_cand_nxt;
      o_col_head   <= col_cand_nxt & i_head;
      o_col_starve <= col_cand_nxt & starving;
      o_auto_pre   <= auto_pre_nxt;
      o_row_cand   <= row_cand_nxt;
      o_row_act    <= row_act_nxt;
      o_row_head   <= row_cand_nxt & i_head;
      o_row_starve <= row_cand_nxt & starving;
      o_credit     <= credit_nxt;
      o_weight_ok  <= weight_ok_nxt;
      o_act_credit <= act_credit_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_hit_miss_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_row_cand & o_col_cand) == '0);
  a_multi_in_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bank_hit_multi & ~o_bank_hit) == '0);
  a_class_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_col_starve & ~o_col_cand) == '0);
  a_row_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_row_starve & ~o_row_cand) == '0);
  a_head_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_row_head & ~o_row_starve) == '0);
  a_credit_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_credit & ~o_weight_ok) == '0);
  a_act_credit_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_act_credit & ~o_weight_ok) == '0);
`endif

endmodule
