// =============================================================================
// hz_dfi_if.sv : command slot assembly and DFI data paths
// =============================================================================

module hz_dfi_if
  import hz_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input timing_cfg_t i_timing,

    // Grants and maintenance
    input col_grant_t i_col_grant,
    input row_grant_t i_row_grant,
    input slot_t      i_maint_cmd,
    input entry_t     i_rq_entry [RQ_DEPTH],
    input entry_t     i_wq_entry [WQ_DEPTH],

    // Command slots and issued bus
    output slot_t   o_cmd0,
    output slot_t   o_cmd1,
    output issued_t o_issued0,
    output issued_t o_issued1,

    // Write data buffer read
    output logic                  o_wdb_rd_valid,
    output logic [  WQ_IDX_W-1:0] o_wdb_rd_entry,
    input  logic [AXI_DATA_W-1:0] i_wdb_rd_data,
    input  logic [AXI_STRB_W-1:0] i_wdb_rd_mask,

    // DFI data
    output logic                  o_dfi_wrdata_en,
    output logic [AXI_DATA_W-1:0] o_dfi_wrdata,
    output logic [AXI_STRB_W-1:0] o_dfi_wrdata_mask,
    output logic                  o_dfi_rddata_en,
    input  logic                  i_dfi_rddata_valid,
    input  logic [AXI_DATA_W-1:0] i_dfi_rddata,

    // Read data buffer write
    output logic                  o_rdb_wr_valid,
    output logic [  RQ_IDX_W-1:0] o_rdb_wr_entry,
    output logic [AXI_DATA_W-1:0] o_rdb_wr_data,

    // Write entry release
    output logic                   o_wr_free_valid,
    output logic    [WQ_IDX_W-1:0] o_wr_free_entry,
    output domain_t                o_wr_free_domain,
    output logic                   o_rd_unexpected
);

  issued_t issued0;
  issued_t issued1;
  logic    wrdata_en;
  logic    rddata_en;

  // ===========================================================================
  // Issue stage
  // ===========================================================================
  hz_dfi_if_issue u_issue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_col_grant(i_col_grant),
      .i_row_grant(i_row_grant),
      .i_maint_cmd(i_maint_cmd),
      .i_rq_entry (i_rq_entry),
      .i_wq_entry (i_wq_entry),
      .o_issued0  (issued0),
      .o_issued1  (issued1)
  );

  // Outputs registered before reset still show in its first cycle, so the
  // valids are gated to keep the slots empty for every cycle of reset.
  always_comb begin
    o_cmd0       = issued0.slot;
    o_cmd1       = issued1.slot;
    o_cmd0.valid = issued0.slot.valid && i_rst_n;
    o_cmd1.valid = issued1.slot.valid && i_rst_n;
  end

  assign o_issued0 = issued0;
  assign o_issued1 = issued1;

  assign o_dfi_wrdata_en = wrdata_en && i_rst_n;
  assign o_dfi_rddata_en = rddata_en && i_rst_n;

  // ===========================================================================
  // Write data path
  // ===========================================================================
  hz_dfi_if_wrpath u_wrpath (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_t_wrdata       (i_timing.t_wrdata),
      .i_issued0        (issued0),
      .o_wdb_rd_valid   (o_wdb_rd_valid),
      .o_wdb_rd_entry   (o_wdb_rd_entry),
      .i_wdb_rd_data    (i_wdb_rd_data),
      .i_wdb_rd_mask    (i_wdb_rd_mask),
      .o_dfi_wrdata_en  (wrdata_en),
      .o_dfi_wrdata     (o_dfi_wrdata),
      .o_dfi_wrdata_mask(o_dfi_wrdata_mask),
      .o_wr_free_valid  (o_wr_free_valid),
      .o_wr_free_entry  (o_wr_free_entry),
      .o_wr_free_domain (o_wr_free_domain)
  );

  // ===========================================================================
  // Read data path
  // ===========================================================================
  hz_dfi_if_rdpath u_rdpath (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_t_rddata_en     (i_timing.t_rddata_en),
      .i_issued0         (issued0),
      .o_dfi_rddata_en   (rddata_en),
      .i_dfi_rddata_valid(i_dfi_rddata_valid),
      .i_dfi_rddata      (i_dfi_rddata),
      .o_rdb_wr_valid    (o_rdb_wr_valid),
      .o_rdb_wr_entry    (o_rdb_wr_entry),
      .o_rdb_wr_data     (o_rdb_wr_data),
      .o_rd_unexpected   (o_rd_unexpected)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int HISTORY = 16;
  localparam int LOW_COL_W = COL_W - COL_BURST_W;
  localparam int TRACK_W = $clog2(RQ_DEPTH);

  // Grants and granted entries of the previous cycle
  logic                        col_is_write_r;
  logic      [ENTRY_IDX_W-1:0] col_index_r;
  logic                        row_is_act_r;
  logic                        row_is_write_r;
  logic      [ENTRY_IDX_W-1:0] row_index_r;
  slot_t                       maint_cmd_r;
  entry_t                      col_entry;
  entry_t                      row_entry;
  cmd_e                        col_cmd_r;
  bank_idx_t                   col_bank_r;
  logic      [COL_BURST_W-1:0] col_burst_r;
  domain_t                     col_domain_r;
  bank_idx_t                   row_bank_r;
  logic      [      ROW_W-1:0] row_r;
  domain_t                     row_charge_r;

  assign col_entry = i_col_grant.is_write ? i_wq_entry[i_col_grant.entry[WQ_IDX_W-1:0]] :
                                            i_rq_entry[i_col_grant.entry];
  assign row_entry = i_row_grant.is_write ? i_wq_entry[i_row_grant.entry[WQ_IDX_W-1:0]] :
                                            i_rq_entry[i_row_grant.entry];

  always_ff @(posedge i_clk) begin
    col_is_write_r <= i_col_grant.is_write;
    col_index_r    <= i_col_grant.entry;
    row_is_act_r   <= i_row_grant.is_act;
    row_is_write_r <= i_row_grant.is_write;
    row_index_r    <= i_row_grant.entry;
    maint_cmd_r    <= i_maint_cmd;
    col_bank_r     <= col_entry.bank;
    col_burst_r    <= col_entry.col;
    col_domain_r   <= col_entry.domain;
    row_bank_r     <= row_entry.bank;
    row_r          <= row_entry.row;
    row_charge_r   <= row_entry.charge;
    if (i_col_grant.is_write) begin
      col_cmd_r <= i_col_grant.auto_pre ? CMD_WRA : CMD_WR;
    end else begin
      col_cmd_r <= i_col_grant.auto_pre ? CMD_RDA : CMD_RD;
    end
  end

  // Slots
  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_cmd0.valid && !o_cmd1.valid && !o_dfi_wrdata_en && !o_dfi_rddata_en);
  a_slots_show_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cmd0 == o_issued0.slot) && (o_cmd1 == o_issued1.slot));
  a_col_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_grant.valid |=>
      o_cmd0.valid && (o_cmd0.cmd == col_cmd_r) &&
      ({o_cmd0.rank, o_cmd0.bg, o_cmd0.ba} == col_bank_r) && (o_cmd0.row == '0) &&
      (o_cmd0.col == {col_burst_r, LOW_COL_W'(0)}) && (o_cmd0.phase == COL_PHASE) &&
      o_cmd0.trace.valid && (o_cmd0.trace.domain == col_domain_r) &&
      o_issued0.from_queue && (o_issued0.is_write == col_is_write_r) &&
      (o_issued0.entry == col_index_r));
  a_col_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_col_grant.valid |=> (o_issued0 == '0));
  a_row_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_grant.valid && !i_maint_cmd.valid |=>
      o_cmd1.valid && (o_cmd1.cmd == (row_is_act_r ? CMD_ACT : CMD_PRE)) &&
      ({o_cmd1.rank, o_cmd1.bg, o_cmd1.ba} == row_bank_r) &&
      (o_cmd1.row == (row_is_act_r ? row_r : '0)) && (o_cmd1.col == '0) &&
      (o_cmd1.phase == ROW_PHASE) && o_cmd1.trace.valid && (o_cmd1.trace.domain == row_charge_r) &&
      o_issued1.from_queue && (o_issued1.is_write == row_is_write_r) &&
      (o_issued1.entry == row_index_r));
  a_maint_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_cmd.valid |=> (o_cmd1 == maint_cmd_r) && !o_issued1.from_queue);
  a_row_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_row_grant.valid && !i_maint_cmd.valid |=> (o_issued1 == '0));

  // Column commands of the last cycles, bit k for k cycles ago
  logic                   wr_now;
  logic                   rd_now;
  logic    [ HISTORY-1:1] wr_line_r;
  logic    [ HISTORY-1:1] rd_line_r;
  logic    [ HISTORY-1:0] wr_seen;
  logic    [ HISTORY-1:0] rd_seen;
  logic    [WQ_IDX_W-1:0] wr_entry_seen     [    HISTORY];
  domain_t                wr_domain_seen    [    HISTORY];
  logic    [WQ_IDX_W-1:0] wr_entry_r        [1:HISTORY-1];
  domain_t                wr_domain_r       [1:HISTORY-1];
  logic    [         3:0] t_wrdata_r        [        1:2];
  logic    [         3:0] t_rddata_en_r;
  logic                   wr_latency_steady;
  logic                   rd_latency_steady;

  assign wr_now = o_cmd0.valid && is_write_cmd(o_cmd0.cmd);
  assign rd_now = o_cmd0.valid && is_read_cmd(o_cmd0.cmd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_line_r <= '0;
      rd_line_r <= '0;
    end else begin
      wr_line_r <= {wr_line_r[HISTORY-2:1], wr_now};
      rd_line_r <= {rd_line_r[HISTORY-2:1], rd_now};
    end
  end

  always_ff @(posedge i_clk) begin
    wr_entry_r[1]  <= o_issued0.entry[WQ_IDX_W-1:0];
    wr_domain_r[1] <= o_cmd0.trace.domain;
    for (int k = 2; k < HISTORY; k++) begin
      wr_entry_r[k]  <= wr_entry_r[k-1];
      wr_domain_r[k] <= wr_domain_r[k-1];
    end
    t_wrdata_r[1] <= i_timing.t_wrdata;
    t_wrdata_r[2] <= t_wrdata_r[1];
    t_rddata_en_r <= i_timing.t_rddata_en;
  end

  always_comb begin
    wr_seen           = {wr_line_r, wr_now};
    rd_seen           = {rd_line_r, rd_now};
    wr_entry_seen[0]  = o_issued0.entry[WQ_IDX_W-1:0];
    wr_domain_seen[0] = o_cmd0.trace.domain;
    for (int k = 1; k < HISTORY; k++) begin
      wr_entry_seen[k]  = wr_entry_r[k];
      wr_domain_seen[k] = wr_domain_r[k];
    end
  end

  // The latencies are checked at supported values that have not changed
  // while the command was in flight.
  assign wr_latency_steady = (i_timing.t_wrdata >= 4'd2) &&
                             (i_timing.t_wrdata == t_wrdata_r[1]) &&
                             (i_timing.t_wrdata == t_wrdata_r[2]);
  assign rd_latency_steady = (i_timing.t_rddata_en >= 4'd1) &&
                             (i_timing.t_rddata_en == t_rddata_en_r);

  // Write data after T_WRDATA, buffer read one cycle ahead
  a_wrdata_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_latency_steady |-> (o_dfi_wrdata_en == wr_seen[i_timing.t_wrdata]));
  a_wdb_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_latency_steady |-> (o_wdb_rd_valid == wr_seen[i_timing.t_wrdata-4'd1]));
  a_wdb_read_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_latency_steady && o_wdb_rd_valid |->
      (o_wdb_rd_entry == wr_entry_seen[i_timing.t_wrdata-4'd1]));
  a_wr_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_latency_steady && o_wr_free_valid |->
      (o_wr_free_entry == wr_entry_seen[i_timing.t_wrdata]) &&
      (o_wr_free_domain == wr_domain_seen[i_timing.t_wrdata]));

  // Read enable after T_RDDATA_EN
  a_rddata_en_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_latency_steady |-> (o_dfi_rddata_en == rd_seen[i_timing.t_rddata_en]));

  // Reads outstanding in command order
  logic [  RQ_IDX_W-1:0] rd_order_r      [RQ_DEPTH];
  logic [   TRACK_W-1:0] rd_head_r;
  logic [   TRACK_W-1:0] rd_tail_r;
  logic [   TRACK_W : 0] rd_count_r;
  logic                  rd_pop;
  logic [  RQ_IDX_W-1:0] rd_head_entry_r;
  logic [AXI_DATA_W-1:0] rd_data_r;

  assign rd_pop = i_dfi_rddata_valid && (rd_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_head_r  <= '0;
      rd_tail_r  <= '0;
      rd_count_r <= '0;
    end else begin
      if (rd_now) begin
        rd_order_r[rd_tail_r] <= o_issued0.entry;
        rd_tail_r             <= rd_tail_r + 1'b1;
      end
      if (rd_pop) begin
        rd_head_r <= rd_head_r + 1'b1;
      end
      rd_count_r <= rd_count_r + (TRACK_W + 1)'(rd_now) - (TRACK_W + 1)'(rd_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    rd_head_entry_r <= rd_order_r[rd_head_r];
    rd_data_r       <= i_dfi_rddata;
  end

  a_rd_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_pop |=> o_rdb_wr_valid && !o_rd_unexpected && (o_rdb_wr_entry == rd_head_entry_r) &&
                 (o_rdb_wr_data == rd_data_r));
  a_rd_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dfi_rddata_valid && (rd_count_r == '0) |=> !o_rdb_wr_valid && o_rd_unexpected);
  a_rd_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_dfi_rddata_valid |=> !o_rdb_wr_valid && !o_rd_unexpected);
  a_rd_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_now |-> (int'(rd_count_r) < RQ_DEPTH) || rd_pop);
`endif

endmodule
