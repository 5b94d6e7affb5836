// =============================================================================
// hz_sched_select.sv : stage 2 masks, classes and picks of one queue
// =============================================================================

module hz_sched_select
  import hz_pkg::*;
#(
  parameter int DEPTH    = RQ_DEPTH,
  parameter bit IS_WRITE = 1'b0,
  parameter int IDX_W    = $clog2(DEPTH)
) (
  input logic               i_clk,
  input logic               i_rst_n,
  input entry_t             i_entry[DEPTH],
  input logic   [DEPTH-1:0] i_older[DEPTH],

  // Stage 1 registers
  input logic [DEPTH-1:0] i_col_cand,
  input logic [DEPTH-1:0] i_col_head,
  input logic [DEPTH-1:0] i_col_starve,
  input logic [DEPTH-1:0] i_auto_pre,
  input logic [DEPTH-1:0] i_row_cand,
  input logic [DEPTH-1:0] i_row_act,
  input logic [DEPTH-1:0] i_row_head,
  input logic [DEPTH-1:0] i_row_starve,
  input logic [DEPTH-1:0] i_credit,
  input logic [DEPTH-1:0] i_weight_ok,
  input logic [DEPTH-1:0] i_act_credit,

  // Credits reload in this cycle, and a domain with activation credit has row work
  input logic i_reload,
  input logic i_act_reload,
  input logic i_act_busy,

  // Previous grants, on the bus one cycle before this pick
  input col_grant_t                 i_col_grant,
  input bank_idx_t                  i_col_bank,
  input domain_t                    i_col_domain,
  input logic                       i_col_last_credit,
  input row_grant_t                 i_row_grant,
  input bank_idx_t                  i_row_bank,
  input domain_t                    i_row_domain,
  input logic                       i_row_last_credit,
  input logic       [NUM_RANKS-1:0] i_faw_full,
  input logic       [   RANK_W-1:0] i_last_rank,

  // Entries that can be the head of the grant cycle, the banks in which one of
  // them hits, and the closed banks that one of them needs
  input logic [    DEPTH-1:0] i_next,
  input logic [NUM_BANKS-1:0] i_keep_bank,
  input logic [NUM_BANKS-1:0] i_own_bank,

  // Column pick
  output logic                  o_col_valid,
  output logic      [IDX_W-1:0] o_col_index,
  output logic                  o_col_auto_pre,
  output bank_idx_t             o_col_bank,
  output domain_t               o_col_domain,

  // Row pick
  output logic                  o_row_valid,
  output logic      [      1:0] o_row_class,
  output logic      [IDX_W-1:0] o_row_index,
  output logic                  o_row_act,
  output bank_idx_t             o_row_bank,
  output domain_t               o_row_domain
);

  // Column classes: starving, credit in the current rank, credit, current rank, any
  localparam int COL_CLASSES = 5;
  localparam int COL_CLASS_W = $clog2(COL_CLASSES);
  // Row classes: oldest starving, starving, activation credit, any while no
  // credit holder has row work
  localparam int ROW_CLASSES = 4;

  logic [     RANK_W-1:0] col_rank;
  logic [       BG_W-1:0] col_bg;
  logic [     RANK_W-1:0] row_rank;
  logic [       BG_W-1:0] row_bg;
  logic                   row_faw;

  logic [      DEPTH-1:0] col_ok;
  logic [      DEPTH-1:0] credit;
  logic [      DEPTH-1:0] act_credit;
  logic [      DEPTH-1:0] cur_rank;
  logic [      DEPTH-1:0] row_ok;
  logic [      DEPTH-1:0] col_class        [COL_CLASSES];
  logic [      DEPTH-1:0] row_class        [ROW_CLASSES];
  logic [      DEPTH-1:0] col_onehot;
  logic                   col_any;
  logic                   head_masked;
  logic [      DEPTH-1:0] row_onehot;
  logic [COL_CLASS_W-1:0] unused_col_class;
  logic                   unused_grants;

  assign col_rank = i_col_bank[BANK_W-1-:RANK_W];
  assign col_bg   = i_col_bank[BA_W+:BG_W];
  assign row_rank = i_row_bank[BANK_W-1-:RANK_W];
  assign row_bg   = i_row_bank[BA_W+:BG_W];
  assign row_faw  = i_faw_full[row_rank];

  // ===========================================================================
  // Masks against the previous grants
  // ===========================================================================
  // After a column grant only the same rank, direction and another bank group
  // may follow in the next cycle. The credit that grant used up is dropped
  // here, and a reload in this cycle gives every weighted domain credit again.
  // A PRE of an entry other than the head is dropped in a bank in which the
  // head of the grant cycle may hit, and an ACT in a closed bank that it may
  // need, because stage 1 picked them before that entry was the head.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      bank_idx_t              bank;
      logic      [RANK_W-1:0] rank;
      logic      [  BG_W-1:0] bg;
      logic                   col_mask;
      logic                   row_mask;
      logic                   credit_gone;
      logic                   act_credit_gone;

      bank = i_entry[i].bank;
      rank = bank[BANK_W-1-:RANK_W];
      bg = bank[BA_W+:BG_W];

      col_mask = (i_col_grant.valid &&
                  ((rank != col_rank) || (bg == col_bg) || (i_col_grant.is_write != IS_WRITE))) ||
                 (i_row_grant.valid && (bank == i_row_bank));

      row_mask = (i_row_grant.valid && (bank == i_row_bank)) ||
                 (i_row_grant.valid && i_row_grant.is_act && i_row_act[i] && (rank == row_rank) &&
                  ((bg == row_bg) || row_faw)) ||
                 (i_col_grant.valid && (bank == i_col_bank)) ||
                 (!i_row_act[i] && !i_row_head[i] && i_keep_bank[bank]) ||
                 (i_row_act[i] && !i_row_head[i] && !i_next[i] && i_own_bank[bank]);

      credit_gone = i_col_grant.valid && i_col_last_credit && (i_entry[i].domain == i_col_domain);
      act_credit_gone = i_row_grant.valid && i_row_grant.is_act && i_row_last_credit &&
                        (i_entry[i].domain == i_row_domain);

      col_ok[i] = i_col_cand[i] && !col_mask;
      row_ok[i] = i_row_cand[i] && !row_mask;
      cur_rank[i] = (rank == i_last_rank);
      credit[i] = i_reload ? i_weight_ok[i] : (i_credit[i] && !credit_gone);
      act_credit[i] = i_act_reload ? i_weight_ok[i] : (i_act_credit[i] && !act_credit_gone);
    end
  end

  // ===========================================================================
  // Classes
  // ===========================================================================
  assign col_class[0] = col_ok & i_col_starve;
  assign col_class[1] = col_ok & credit & cur_rank;
  assign col_class[2] = col_ok & credit;
  assign col_class[3] = col_ok & cur_rank;
  assign col_class[4] = col_ok;

  assign row_class[0] = row_ok & i_row_head;
  assign row_class[1] = row_ok & i_row_starve;
  // A domain without activation credit waits while a domain with credit has row
  // work, even when that work is not yet ready. Filling those row slots would
  // take banks and activation windows from the domain with credit, and the
  // share would then drift towards equal.
  assign row_class[2] = row_ok & act_credit;
  assign row_class[3] = row_ok & {DEPTH{!i_act_busy}};

  // ===========================================================================
  // Picks
  // ===========================================================================
  hz_sched_pick #(
    .DEPTH      (DEPTH),
    .NUM_CLASSES(COL_CLASSES),
    .IDX_W      (IDX_W),
    .CLASS_W    (COL_CLASS_W)
  ) u_col_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_class (col_class),
    .i_older (i_older),
    .o_valid (col_any),
    .o_class (unused_col_class),
    .o_onehot(col_onehot),
    .o_index (o_col_index)
  );

  hz_sched_pick #(
    .DEPTH      (DEPTH),
    .NUM_CLASSES(ROW_CLASSES),
    .IDX_W      (IDX_W),
    .CLASS_W    (2)
  ) u_row_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_class (row_class),
    .i_older (i_older),
    .o_valid (o_row_valid),
    .o_class (o_row_class),
    .o_onehot(row_onehot),
    .o_index (o_row_index)
  );

  // The oldest starving entry loses its column slot to the previous grant's
  // rank and bank group rule in every cycle that another candidate takes the
  // slot, so a stream on one rank would hold it forever. The slot is left
  // empty for one cycle instead.
  assign head_masked = |(i_col_head & ~col_ok);
  assign o_col_valid = col_any && !head_masked;

  // ===========================================================================
  // Fields of the winners
  // ===========================================================================
  always_comb begin
    for (int k = 0; k < BANK_W; k++) begin
      logic [DEPTH-1:0] col_bit;
      logic [DEPTH-1:0] row_bit;
      for (int i = 0; i < DEPTH; i++) begin
        col_bit[i] = i_entry[i].bank[k];
        row_bit[i] = i_entry[i].bank[k];
      end
      o_col_bank[k] = |(col_onehot & col_bit);
      o_row_bank[k] = |(row_onehot & row_bit);
    end
    for (int k = 0; k < DOMAIN_W; k++) begin
      logic [DEPTH-1:0] dom_bit;
      for (int i = 0; i < DEPTH; i++) begin
        dom_bit[i] = i_entry[i].domain[k];
      end
      o_col_domain[k] = |(col_onehot & dom_bit);
      o_row_domain[k] = |(row_onehot & dom_bit);
    end
  end

  assign o_col_auto_pre = |(col_onehot & i_auto_pre);

  assign unused_grants = ^{i_col_grant.auto_pre, i_row_grant.is_write, i_row_grant.entry,
                           i_col_grant.entry};
  assign o_row_act = |(row_onehot & i_row_act);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [ENTRY_IDX_W-1:0] col_index_full;

  always_comb begin
    col_index_full            = '0;
    col_index_full[IDX_W-1:0] = o_col_index;
  end

  a_col_from_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (col_onehot & ~i_col_cand) == '0);
  a_row_from_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (row_onehot & ~i_row_cand) == '0);
  a_row_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     (row_onehot & ~i_row_starve & ~act_credit) != '0 |->
                                     !i_act_busy);
  a_col_not_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     o_col_valid && i_col_grant.valid &&
                                     (i_col_grant.is_write == IS_WRITE) |->
                                     (col_index_full != i_col_grant.entry));
`endif

endmodule
