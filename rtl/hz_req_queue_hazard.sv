// =============================================================================
// hz_req_queue_hazard.sv : same-block compare and link selection
// =============================================================================

module hz_req_queue_hazard
  import hz_pkg::*;
  import hz_req_queue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Enqueues of this cycle, error reads excluded
    input logic                       i_rd_enq,
    input block_addr_t                i_rd_addr,
    input logic                       i_wr_enq,
    input block_addr_t                i_wr_addr,
    input logic        [WQ_IDX_W-1:0] i_wr_entry,
    input logic        [   GEN_W-1:0] i_wr_gen,

    // Queue contents
    input block_addr_t                i_rq_addr   [RQ_DEPTH],
    input logic        [RQ_DEPTH-1:0] i_rq_valid,
    input logic        [RQ_DEPTH-1:0] i_rq_pending,
    input logic        [RQ_DEPTH-1:0] i_rq_tail,
    input logic        [   GEN_W-1:0] i_rq_gen    [RQ_DEPTH],
    input logic        [RQ_DEPTH-1:0] i_rq_issuing,
    input block_addr_t                i_wq_addr   [WQ_DEPTH],
    input logic        [WQ_DEPTH-1:0] i_wq_valid,
    input logic        [WQ_DEPTH-1:0] i_wq_pending,
    input logic        [WQ_DEPTH-1:0] i_wq_tail,
    input logic        [   GEN_W-1:0] i_wq_gen    [WQ_DEPTH],
    input logic        [WQ_DEPTH-1:0] i_wq_issuing,

    // Links and tail state for the new entries
    output link_t o_rd_link,
    output link_t o_wr_link,
    output logic  o_wr_tail,
    output logic  o_wr_urgent,

    // Queued entries of each new entry's block
    output logic [RQ_DEPTH-1:0] o_rq_rd_match,
    output logic [RQ_DEPTH-1:0] o_rq_wr_match,
    output logic [WQ_DEPTH-1:0] o_wq_rd_match,
    output logic [WQ_DEPTH-1:0] o_wq_wr_match,

    // Updates of the queued entries
    output logic [RQ_DEPTH-1:0] o_rq_tail_clear,
    output logic [WQ_DEPTH-1:0] o_wq_tail_clear,
    output logic [WQ_DEPTH-1:0] o_wq_urgent_set
);

  logic  [RQ_DEPTH-1:0] rd_match_rq;
  logic  [WQ_DEPTH-1:0] rd_match_wq;
  logic  [RQ_DEPTH-1:0] wr_match_rq;
  logic  [WQ_DEPTH-1:0] wr_match_wq;
  logic  [RQ_DEPTH-1:0] rq_open_tail;
  logic  [WQ_DEPTH-1:0] wq_open_tail;
  logic  [RQ_DEPTH-1:0] rd_pred_rq;
  logic  [WQ_DEPTH-1:0] rd_pred_wq;
  logic  [RQ_DEPTH-1:0] wr_pred_rq;
  logic  [WQ_DEPTH-1:0] wr_pred_wq;
  logic                 rd_after_wr;
  link_t                rd_old_link;

  // ===========================================================================
  // Block compare
  // ===========================================================================
  for (genvar e = 0; e < RQ_DEPTH; e++) begin : g_rq_cmp
    assign rd_match_rq[e] = i_rq_valid[e] && (i_rq_addr[e] == i_rd_addr);
    assign wr_match_rq[e] = i_rq_valid[e] && (i_rq_addr[e] == i_wr_addr);
  end

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_wq_cmp
    assign rd_match_wq[e] = i_wq_valid[e] && (i_wq_addr[e] == i_rd_addr);
    assign wr_match_wq[e] = i_wq_valid[e] && (i_wq_addr[e] == i_wr_addr);
  end

  assign rd_after_wr = i_rd_enq && i_wr_enq && (i_rd_addr == i_wr_addr);

  assign o_rq_rd_match = rd_match_rq;
  assign o_rq_wr_match = wr_match_rq;
  assign o_wq_rd_match = rd_match_wq;
  assign o_wq_wr_match = wr_match_wq;

  // ===========================================================================
  // Predecessor selection
  // ===========================================================================

  // Each block keeps one tail, its youngest entry. A tail whose column
  // command is on the bus now gets no link, because that bus cycle clears
  // only links that already exist.
  assign rq_open_tail = i_rq_tail & i_rq_pending & ~i_rq_issuing;
  assign wq_open_tail = i_wq_tail & i_wq_pending & ~i_wq_issuing;

  assign rd_pred_rq = rd_match_rq & rq_open_tail;
  assign rd_pred_wq = rd_match_wq & wq_open_tail;
  assign wr_pred_rq = wr_match_rq & rq_open_tail;
  assign wr_pred_wq = wr_match_wq & wq_open_tail;

  function automatic link_t encode_link(logic [RQ_DEPTH-1:0] pred_rq, logic [WQ_DEPTH-1:0] pred_wq,
                                        logic [GEN_W-1:0] rq_gen[RQ_DEPTH],
                                        logic [GEN_W-1:0] wq_gen[WQ_DEPTH]);
    link_t link;
    link          = '0;
    link.valid    = (pred_rq != '0) || (pred_wq != '0);
    link.is_write = (pred_wq != '0);
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (pred_rq[e]) begin
        link.entry = link.entry | ENTRY_IDX_W'(unsigned'(e));
        link.gen   = link.gen | rq_gen[e];
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (pred_wq[e]) begin
        link.entry = link.entry | ENTRY_IDX_W'(unsigned'(e));
        link.gen   = link.gen | wq_gen[e];
      end
    end
    return link;
  endfunction

  assign rd_old_link = encode_link(rd_pred_rq, rd_pred_wq, i_rq_gen, i_wq_gen);

  // A write entering in the same cycle is older than the read
  always_comb begin
    if (rd_after_wr) begin
      o_rd_link.valid    = 1'b1;
      o_rd_link.is_write = 1'b1;
      o_rd_link.entry    = ENTRY_IDX_W'(i_wr_entry);
      o_rd_link.gen      = i_wr_gen;
    end else begin
      o_rd_link = rd_old_link;
    end
  end

  assign o_wr_link = encode_link(wr_pred_rq, wr_pred_wq, i_rq_gen, i_wq_gen);
  assign o_wr_tail = !rd_after_wr;
  assign o_wr_urgent = rd_after_wr;

  // ===========================================================================
  // Queued entry updates
  // ===========================================================================
  assign o_rq_tail_clear = ({RQ_DEPTH{i_rd_enq}} & rd_match_rq) |
                           ({RQ_DEPTH{i_wr_enq}} & wr_match_rq);
  assign o_wq_tail_clear = ({WQ_DEPTH{i_rd_enq}} & rd_match_wq) |
                           ({WQ_DEPTH{i_wr_enq}} & wr_match_wq);
  assign o_wq_urgent_set = {WQ_DEPTH{i_rd_enq && !rd_after_wr}} & rd_pred_wq;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_rd_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_enq |-> $onehot0(
      {rd_pred_rq, rd_pred_wq}
  ));
  a_one_wr_pred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_enq |-> $onehot0(
      {wr_pred_rq, wr_pred_wq}
  ));
`endif

endmodule
