// =============================================================================
// hz_sched_grant.sv : stage 2 picks of both queues and grant registers
// =============================================================================

module hz_sched_grant
  import hz_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_enable,
  input logic i_maint_reserve,
  input logic i_write_mode,
  input logic i_write_prep,

  // Queue state
  input entry_t                i_rq_entry[RQ_DEPTH],
  input entry_t                i_wq_entry[WQ_DEPTH],
  input logic   [RQ_DEPTH-1:0] i_rq_older[RQ_DEPTH],
  input logic   [WQ_DEPTH-1:0] i_wq_older[WQ_DEPTH],

  // Stage 1 registers of the read queue
  input logic [RQ_DEPTH-1:0] i_rq_col_cand,
  input logic [RQ_DEPTH-1:0] i_rq_col_head,
  input logic [RQ_DEPTH-1:0] i_rq_col_starve,
  input logic [RQ_DEPTH-1:0] i_rq_auto_pre,
  input logic [RQ_DEPTH-1:0] i_rq_row_cand,
  input logic [RQ_DEPTH-1:0] i_rq_row_act,
  input logic [RQ_DEPTH-1:0] i_rq_row_head,
  input logic [RQ_DEPTH-1:0] i_rq_row_starve,
  input logic [RQ_DEPTH-1:0] i_rq_credit,
  input logic [RQ_DEPTH-1:0] i_rq_weight_ok,
  input logic [RQ_DEPTH-1:0] i_rq_act_credit,

  // Stage 1 registers of the write queue
  input logic [WQ_DEPTH-1:0] i_wq_col_cand,
  input logic [WQ_DEPTH-1:0] i_wq_col_head,
  input logic [WQ_DEPTH-1:0] i_wq_col_starve,
  input logic [WQ_DEPTH-1:0] i_wq_auto_pre,
  input logic [WQ_DEPTH-1:0] i_wq_row_cand,
  input logic [WQ_DEPTH-1:0] i_wq_row_act,
  input logic [WQ_DEPTH-1:0] i_wq_row_head,
  input logic [WQ_DEPTH-1:0] i_wq_row_starve,
  input logic [WQ_DEPTH-1:0] i_wq_credit,
  input logic [WQ_DEPTH-1:0] i_wq_weight_ok,
  input logic [WQ_DEPTH-1:0] i_wq_act_credit,

  // Share credit
  input logic                   i_reload,
  input logic                   i_act_reload,
  input logic                   i_act_busy,
  input logic [NUM_DOMAINS-1:0] i_dom_credit_last,
  input logic [NUM_DOMAINS-1:0] i_dom_act_credit_last,

  // Rank with a full activation window
  input logic [NUM_RANKS-1:0] i_faw_full,

  // Entries that can be the head of the grant cycle and the banks kept for them
  input logic [ RQ_DEPTH-1:0] i_rq_next,
  input logic [ WQ_DEPTH-1:0] i_wq_next,
  input logic [NUM_BANKS-1:0] i_keep_bank,
  input logic [NUM_BANKS-1:0] i_own_bank,

  // Grants, with the bank and domain of each granted entry
  output col_grant_t o_col_grant,
  output bank_idx_t  o_col_bank,
  output domain_t    o_col_domain,
  output row_grant_t o_row_grant,
  output bank_idx_t  o_row_bank,
  output domain_t    o_row_domain
);

  localparam int RQ_W = RQ_IDX_W;
  localparam int WQ_W = WQ_IDX_W;
  localparam int ROW_CLASS_W = 2;

  logic                         s1_write_mode_r;

  // Picks of each queue
  logic                         rd_col_valid;
  logic       [       RQ_W-1:0] rd_col_index;
  logic                         rd_col_auto_pre;
  bank_idx_t                    rd_col_bank;
  domain_t                      rd_col_domain;
  logic                         rd_row_valid;
  logic       [ROW_CLASS_W-1:0] rd_row_class;
  logic       [       RQ_W-1:0] rd_row_index;
  logic                         rd_row_act;
  bank_idx_t                    rd_row_bank;
  domain_t                      rd_row_domain;
  logic                         wr_col_valid;
  logic       [       WQ_W-1:0] wr_col_index;
  logic                         wr_col_auto_pre;
  bank_idx_t                    wr_col_bank;
  domain_t                      wr_col_domain;
  logic                         wr_row_valid;
  logic       [ROW_CLASS_W-1:0] wr_row_class;
  logic       [       WQ_W-1:0] wr_row_index;
  logic                         wr_row_act;
  bank_idx_t                    wr_row_bank;
  domain_t                      wr_row_domain;
  logic                         row_pick_write;

  // Grant registers
  col_grant_t                   col_grant_r;
  col_grant_t                   col_grant_nxt;
  row_grant_t                   row_grant_r;
  row_grant_t                   row_grant_nxt;
  bank_idx_t                    col_bank_r;
  bank_idx_t                    col_bank_nxt;
  domain_t                      col_domain_r;
  domain_t                      col_domain_nxt;
  bank_idx_t                    row_bank_r;
  bank_idx_t                    row_bank_nxt;
  domain_t                      row_domain_r;
  domain_t                      row_domain_nxt;
  logic       [     RANK_W-1:0] last_rank_r;
  logic                         col_last_credit;
  logic                         row_last_credit;

  // The column candidates of one stage 1 snapshot are all of one direction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_write_mode_r <= 1'b0;
    end else begin
      s1_write_mode_r <= i_write_mode;
    end
  end

  // ===========================================================================
  // Stage 2
  // ===========================================================================
  assign col_last_credit = i_dom_credit_last[col_domain_r];
  assign row_last_credit = i_dom_act_credit_last[row_domain_r];

  hz_sched_select #(
    .DEPTH   (RQ_DEPTH),
    .IS_WRITE(1'b0)
  ) u_rd_select (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_entry          (i_rq_entry),
    .i_older          (i_rq_older),
    .i_col_cand       (i_rq_col_cand),
    .i_col_head       (i_rq_col_head),
    .i_col_starve     (i_rq_col_starve),
    .i_auto_pre       (i_rq_auto_pre),
    .i_row_cand       (i_rq_row_cand),
    .i_row_act        (i_rq_row_act),
    .i_row_head       (i_rq_row_head),
    .i_row_starve     (i_rq_row_starve),
    .i_credit         (i_rq_credit),
    .i_weight_ok      (i_rq_weight_ok),
    .i_act_credit     (i_rq_act_credit),
    .i_reload         (i_reload),
    .i_act_reload     (i_act_reload),
    .i_act_busy       (i_act_busy),
    .i_col_grant      (col_grant_r),
    .i_col_bank       (col_bank_r),
    .i_col_domain     (col_domain_r),
    .i_col_last_credit(col_last_credit),
    .i_row_grant      (row_grant_r),
    .i_row_bank       (row_bank_r),
    .i_row_domain     (row_domain_r),
    .i_row_last_credit(row_last_credit),
    .i_faw_full       (i_faw_full),
    .i_last_rank      (last_rank_r),
    .i_next           (i_rq_next),
    .i_keep_bank      (i_keep_bank),
    .i_own_bank       (i_own_bank),
    .o_col_valid      (rd_col_valid),
    .o_col_index      (rd_col_index),
    .o_col_auto_pre   (rd_col_auto_pre),
    .o_col_bank       (rd_col_bank),
    .o_col_domain     (rd_col_domain),
    .o_row_valid      (rd_row_valid),
    .o_row_class      (rd_row_class),
    .o_row_index      (rd_row_index),
    .o_row_act        (rd_row_act),
    .o_row_bank       (rd_row_bank),
    .o_row_domain     (rd_row_domain)
  );

  hz_sched_select #(
    .DEPTH   (WQ_DEPTH),
    .IS_WRITE(1'b1)
  ) u_wr_select (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_entry          (i_wq_entry),
    .i_older          (i_wq_older),
    .i_col_cand       (i_wq_col_cand),
    .i_col_head       (i_wq_col_head),
    .i_col_starve     (i_wq_col_starve),
    .i_auto_pre       (i_wq_auto_pre),
    .i_row_cand       (i_wq_row_cand),
    .i_row_act        (i_wq_row_act),
    .i_row_head       (i_wq_row_head),
    .i_row_starve     (i_wq_row_starve),
    .i_credit         (i_wq_credit),
    .i_weight_ok      (i_wq_weight_ok),
    .i_act_credit     (i_wq_act_credit),
    .i_reload         (i_reload),
    .i_act_reload     (i_act_reload),
    .i_act_busy       (i_act_busy),
    .i_col_grant      (col_grant_r),
    .i_col_bank       (col_bank_r),
    .i_col_domain     (col_domain_r),
    .i_col_last_credit(col_last_credit),
    .i_row_grant      (row_grant_r),
    .i_row_bank       (row_bank_r),
    .i_row_domain     (row_domain_r),
    .i_row_last_credit(row_last_credit),
    .i_faw_full       (i_faw_full),
    .i_last_rank      (last_rank_r),
    .i_next           (i_wq_next),
    .i_keep_bank      (i_keep_bank),
    .i_own_bank       (i_own_bank),
    .o_col_valid      (wr_col_valid),
    .o_col_index      (wr_col_index),
    .o_col_auto_pre   (wr_col_auto_pre),
    .o_col_bank       (wr_col_bank),
    .o_col_domain     (wr_col_domain),
    .o_row_valid      (wr_row_valid),
    .o_row_class      (wr_row_class),
    .o_row_index      (wr_row_index),
    .o_row_act        (wr_row_act),
    .o_row_bank       (wr_row_bank),
    .o_row_domain     (wr_row_domain)
  );

  // Row pick across the queues: higher class first, then the current direction,
  // or the writes during write prep
  assign row_pick_write = wr_row_valid &&
                          (!rd_row_valid || (wr_row_class < rd_row_class) ||
                           ((wr_row_class == rd_row_class) && (i_write_mode || i_write_prep)));

  always_comb begin
    col_grant_nxt  = '0;
    col_bank_nxt   = col_bank_r;
    col_domain_nxt = col_domain_r;
    if (s1_write_mode_r) begin
      col_grant_nxt.valid    = i_enable && wr_col_valid;
      col_grant_nxt.is_write = 1'b1;
      col_grant_nxt.entry    = ENTRY_IDX_W'(wr_col_index);
      col_grant_nxt.auto_pre = wr_col_auto_pre;
      col_bank_nxt           = wr_col_bank;
      col_domain_nxt         = wr_col_domain;
    end else begin
      col_grant_nxt.valid    = i_enable && rd_col_valid;
      col_grant_nxt.is_write = 1'b0;
      col_grant_nxt.entry    = rd_col_index;
      col_grant_nxt.auto_pre = rd_col_auto_pre;
      col_bank_nxt           = rd_col_bank;
      col_domain_nxt         = rd_col_domain;
    end
  end

  always_comb begin
    row_grant_nxt  = '0;
    row_bank_nxt   = row_bank_r;
    row_domain_nxt = row_domain_r;
    if (row_pick_write) begin
      row_grant_nxt.valid    = i_enable && !i_maint_reserve;
      row_grant_nxt.is_act   = wr_row_act;
      row_grant_nxt.is_write = 1'b1;
      row_grant_nxt.entry    = ENTRY_IDX_W'(wr_row_index);
      row_bank_nxt           = wr_row_bank;
      row_domain_nxt         = wr_row_domain;
    end else begin
      row_grant_nxt.valid    = i_enable && !i_maint_reserve && rd_row_valid;
      row_grant_nxt.is_act   = rd_row_act;
      row_grant_nxt.is_write = 1'b0;
      row_grant_nxt.entry    = rd_row_index;
      row_bank_nxt           = rd_row_bank;
      row_domain_nxt         = rd_row_domain;
    end
  end

  // ===========================================================================
  // Grant registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_grant_r  <= '0;
      row_grant_r  <= '0;
      col_bank_r   <= '0;
      col_domain_r <= '0;
      row_bank_r   <= '0;
      row_domain_r <= '0;
      last_rank_r  <= '0;
    end else begin
      col_grant_r  <= col_grant_nxt;
      row_grant_r  <= row_grant_nxt;
      col_bank_r   <= col_bank_nxt;
      col_domain_r <= col_domain_nxt;
      row_bank_r   <= row_bank_nxt;
      row_domain_r <= row_domain_nxt;
      if (col_grant_r.valid) begin
        last_rank_r <= col_bank_r[BANK_W-1-:RANK_W];
      end
    end
  end

  assign o_col_grant  = col_grant_r;
  assign o_col_bank   = col_bank_r;
  assign o_col_domain = col_domain_r;
  assign o_row_grant  = row_grant_r;
  assign o_row_bank   = row_bank_r;
  assign o_row_domain = row_domain_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  bank_idx_t                   col_pick_bank;
  domain_t                     col_pick_domain;
  bank_idx_t                   row_pick_bank;
  domain_t                     row_pick_domain;
  logic                        col_pick_cand;
  logic                        row_pick_cand;
  logic                        row_pick_act;
  bank_idx_t                   col_pick_bank_r;
  domain_t                     col_pick_domain_r;
  bank_idx_t                   row_pick_bank_r;
  domain_t                     row_pick_domain_r;
  logic                        row_pick_act_r;
  logic                        col_prev_valid_r;
  logic                        col_prev_write_r;
  logic      [ENTRY_IDX_W-1:0] col_prev_entry_r;

  // Picked entries as the queues show them in the pick cycle
  always_comb begin
    if (s1_write_mode_r) begin
      col_pick_bank   = i_wq_entry[wr_col_index].bank;
      col_pick_domain = i_wq_entry[wr_col_index].domain;
      col_pick_cand   = i_wq_col_cand[wr_col_index];
    end else begin
      col_pick_bank   = i_rq_entry[rd_col_index].bank;
      col_pick_domain = i_rq_entry[rd_col_index].domain;
      col_pick_cand   = i_rq_col_cand[rd_col_index];
    end
    if (row_pick_write) begin
      row_pick_bank = i_wq_entry[wr_row_index].bank;
      row_pick_domain = i_wq_entry[wr_row_index].domain;
      row_pick_cand = i_wq_row_cand[wr_row_index];
      row_pick_act = i_wq_row_act[wr_row_index];
    end else begin
      row_pick_bank = i_rq_entry[rd_row_index].bank;
      row_pick_domain = i_rq_entry[rd_row_index].domain;
      row_pick_cand = i_rq_row_cand[rd_row_index];
      row_pick_act = i_rq_row_act[rd_row_index];
    end
  end

  always_ff @(posedge i_clk) begin
    col_pick_bank_r   <= col_pick_bank;
    col_pick_domain_r <= col_pick_domain;
    row_pick_bank_r   <= row_pick_bank;
    row_pick_domain_r <= row_pick_domain;
    row_pick_act_r    <= row_pick_act;
    col_prev_valid_r  <= col_grant_r.valid;
    col_prev_write_r  <= col_grant_r.is_write;
    col_prev_entry_r  <= col_grant_r.entry;
  end

  // Grant gating
  a_reset_empty :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_col_grant.valid && !o_row_grant.valid);
  a_no_grant_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |=> !o_col_grant.valid && !o_row_grant.valid);
  a_row_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_reserve |=> !o_row_grant.valid);

  // The column slot takes the queue of the snapshot direction only
  a_col_one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_write_mode_r ? (i_rq_col_cand == '0) : (i_wq_col_cand == '0));

  // Granted entries and their fields
  a_col_from_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_grant_nxt.valid |-> col_pick_cand);
  a_row_from_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_grant_nxt.valid |-> row_pick_cand);
  a_col_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_grant_nxt.valid |=> (o_col_bank == col_pick_bank_r) &&
                              (o_col_domain == col_pick_domain_r));
  a_row_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_grant_nxt.valid |=> (o_row_bank == row_pick_bank_r) &&
                              (o_row_domain == row_pick_domain_r) &&
                              (o_row_grant.is_act == row_pick_act_r));
  a_col_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_grant.valid && col_prev_valid_r |->
      (o_col_grant.is_write != col_prev_write_r) ||
      (o_col_grant.entry != col_prev_entry_r));
`endif

endmodule
