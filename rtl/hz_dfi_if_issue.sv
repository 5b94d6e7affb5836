// =============================================================================
// hz_dfi_if_issue.sv : issue stage, grants to command slots
// =============================================================================

module hz_dfi_if_issue
  import hz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Grants and maintenance
    input col_grant_t i_col_grant,
    input row_grant_t i_row_grant,
    input slot_t      i_maint_cmd,
    input entry_t     i_rq_entry [RQ_DEPTH],
    input entry_t     i_wq_entry [WQ_DEPTH],

    // Issued bus
    output issued_t o_issued0,
    output issued_t o_issued1
);

  localparam int COL_LOW_W = COL_W - COL_BURST_W;

  issued_t                issued0_nxt;
  issued_t                issued1_nxt;
  issued_t                issued0_r;
  issued_t                issued1_r;

  // ===========================================================================
  // Granted entry fields
  // ===========================================================================
  // The two index muxes (64 and 32 ways) are the whole depth of this stage.
  // Only bank, column, row and domain survive synthesis, about 40 bits.
  logic    [WQ_IDX_W-1:0] col_wq_index;
  logic    [WQ_IDX_W-1:0] row_wq_index;
  entry_t                 col_rq_entry;
  entry_t                 col_wq_entry;
  entry_t                 row_rq_entry;
  entry_t                 row_wq_entry;
  entry_t                 col_entry;
  entry_t                 row_entry;

  assign col_wq_index = i_col_grant.entry[WQ_IDX_W-1:0];
  assign row_wq_index = i_row_grant.entry[WQ_IDX_W-1:0];

  assign col_rq_entry = i_rq_entry[i_col_grant.entry];
  assign col_wq_entry = i_wq_entry[col_wq_index];
  assign row_rq_entry = i_rq_entry[i_row_grant.entry];
  assign row_wq_entry = i_wq_entry[row_wq_index];

  assign col_entry = i_col_grant.is_write ? col_wq_entry : col_rq_entry;
  assign row_entry = i_row_grant.is_write ? row_wq_entry : row_rq_entry;

  // ===========================================================================
  // Slot 0, column commands
  // ===========================================================================
  cmd_e col_cmd;

  always_comb begin
    if (i_col_grant.is_write) begin
      col_cmd = i_col_grant.auto_pre ? CMD_WRA : CMD_WR;
    end else begin
      col_cmd = i_col_grant.auto_pre ? CMD_RDA : CMD_RD;
    end
  end

  always_comb begin
    issued0_nxt = '0;
    if (i_col_grant.valid) begin
      issued0_nxt.slot.valid = 1'b1;
      issued0_nxt.slot.cmd = col_cmd;
      {issued0_nxt.slot.rank, issued0_nxt.slot.bg, issued0_nxt.slot.ba} = col_entry.bank;
      issued0_nxt.slot.col = {col_entry.col, {COL_LOW_W{1'b0}}};
      issued0_nxt.slot.phase = COL_PHASE;
      issued0_nxt.slot.trace.valid = 1'b1;
      issued0_nxt.slot.trace.domain = col_entry.domain;
      issued0_nxt.from_queue = 1'b1;
      issued0_nxt.is_write = i_col_grant.is_write;
      issued0_nxt.entry = i_col_grant.entry;
    end
  end

  // ===========================================================================
  // Slot 1, row and maintenance commands
  // ===========================================================================
  always_comb begin
    issued1_nxt = '0;
    if (i_maint_cmd.valid) begin
      issued1_nxt.slot = i_maint_cmd;
    end else if (i_row_grant.valid) begin
      issued1_nxt.slot.valid = 1'b1;
      issued1_nxt.slot.cmd = i_row_grant.is_act ? CMD_ACT : CMD_PRE;
      {issued1_nxt.slot.rank, issued1_nxt.slot.bg, issued1_nxt.slot.ba} = row_entry.bank;
      issued1_nxt.slot.row = i_row_grant.is_act ? row_entry.row : '0;
      issued1_nxt.slot.phase = ROW_PHASE;
      issued1_nxt.slot.trace.valid = 1'b1;
      issued1_nxt.slot.trace.domain = row_entry.charge;
      issued1_nxt.from_queue = 1'b1;
      issued1_nxt.is_write = i_row_grant.is_write;
      issued1_nxt.entry = i_row_grant.entry;
    end
  end

  // ===========================================================================
  // Bus registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued0_r <= '0;
      issued1_r <= '0;
    end else begin
      issued0_r <= issued0_nxt;
      issued1_r <= issued1_nxt;
    end
  end

  assign o_issued0 = issued0_r;
  assign o_issued1 = issued1_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic maint_kind_ok;
  logic slot0_kind_ok;
  logic slot1_kind_ok;
  logic slots_collide;

  assign maint_kind_ok = (i_maint_cmd.cmd == CMD_PREA) || (i_maint_cmd.cmd == CMD_PRESB) ||
                         (i_maint_cmd.cmd == CMD_REFAB) || (i_maint_cmd.cmd == CMD_REFSB) ||
                         (i_maint_cmd.cmd == CMD_RFMAB);
  assign slot0_kind_ok = is_col_cmd(issued0_r.slot.cmd);
  assign slot1_kind_ok = (issued1_r.slot.cmd == CMD_ACT) || (issued1_r.slot.cmd == CMD_PRE) ||
                         (issued1_r.slot.cmd == CMD_PREA) || (issued1_r.slot.cmd == CMD_PRESB) ||
                         (issued1_r.slot.cmd == CMD_REFAB) || (issued1_r.slot.cmd == CMD_REFSB) ||
                         (issued1_r.slot.cmd == CMD_RFMAB);

  logic same_rank;
  logic same_set;
  logic same_bank;

  assign same_rank = (issued1_r.slot.rank == issued0_r.slot.rank);
  assign same_set  = same_rank && (issued1_r.slot.ba == issued0_r.slot.ba);
  assign same_bank = same_set && (issued1_r.slot.bg == issued0_r.slot.bg);

  // Rank-wide and bank-set commands count as touching every bank they cover
  always_comb begin
    if ((issued1_r.slot.cmd == CMD_PREA) || (issued1_r.slot.cmd == CMD_REFAB) ||
        (issued1_r.slot.cmd == CMD_RFMAB)) begin
      slots_collide = same_rank;
    end else if ((issued1_r.slot.cmd == CMD_PRESB) || (issued1_r.slot.cmd == CMD_REFSB)) begin
      slots_collide = same_set;
    end else begin
      slots_collide = same_bank;
    end
  end

  a_maint_not_with_row_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_maint_cmd.valid && i_row_grant.valid));
  a_maint_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_cmd.valid |-> maint_kind_ok);
  a_maint_untraced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_cmd.valid |-> !i_maint_cmd.trace.valid && (i_maint_cmd.phase == ROW_PHASE));
  a_col_grant_wq_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_grant.valid && i_col_grant.is_write |-> (int'(i_col_grant.entry) < WQ_DEPTH));
  a_row_grant_wq_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_grant.valid && i_row_grant.is_write |-> (int'(i_row_grant.entry) < WQ_DEPTH));
  a_col_grant_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_grant.valid |-> col_entry.pending);
  a_row_grant_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_grant.valid |-> row_entry.pending);
  a_slot0_column_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued0_r.slot.valid |-> slot0_kind_ok && (issued0_r.slot.phase == COL_PHASE));
  a_slot1_row_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued1_r.slot.valid |-> slot1_kind_ok && (issued1_r.slot.phase == ROW_PHASE));
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued0_r.slot.valid && issued1_r.slot.valid |-> !slots_collide);
  a_idle_slots_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !issued0_r.slot.valid |-> (issued0_r == '0));
`endif

endmodule
