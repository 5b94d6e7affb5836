// =============================================================================
// hz_req_queue_occupancy.sv : queue counts, read room and write caps
// =============================================================================

module hz_req_queue_occupancy
  import hz_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input dom_cfg_t i_dom_cfg[NUM_DOMAINS],

    // Enqueues and releases
    input logic                   i_rd_enq,
    input domain_t                i_rd_enq_domain,
    input logic                   i_wr_enq,
    input domain_t                i_wr_enq_domain,
    input logic                   i_rd_free_valid,
    input logic    [RQ_IDX_W-1:0] i_rd_free_entry,
    input logic                   i_wr_free_valid,
    input logic    [WQ_IDX_W-1:0] i_wr_free_entry,

    // Entry domains
    input logic    [RQ_DEPTH-1:0] i_rq_valid,
    input domain_t                i_rq_domain[RQ_DEPTH],
    input logic    [WQ_DEPTH-1:0] i_wq_valid,
    input domain_t                i_wq_domain[WQ_DEPTH],

    output logic [   RQ_CNT_W-1:0] o_rq_count,
    output logic [   WQ_CNT_W-1:0] o_wq_count,
    output logic [NUM_DOMAINS-1:0] o_rd_dom_room,
    output logic [NUM_DOMAINS-1:0] o_wr_dom_at_cap
);

  logic    [   RQ_CNT_W-1:0] rd_dom_count_r  [NUM_DOMAINS];
  logic    [   WQ_CNT_W-1:0] wr_dom_count_r  [NUM_DOMAINS];
  logic    [   RQ_CNT_W-1:0] rd_dom_count_nxt[NUM_DOMAINS];
  logic    [NUM_DOMAINS-1:0] rd_dom_room_nxt;
  logic    [NUM_DOMAINS-1:0] rd_dom_room_r;
  logic    [   RQ_CNT_W-1:0] rq_count_r;
  logic    [   WQ_CNT_W-1:0] wq_count_r;
  domain_t                   rd_free_domain;
  domain_t                   wr_free_domain;

  // ===========================================================================
  // Counts
  // ===========================================================================
  assign rd_free_domain = i_rq_domain[i_rd_free_entry];
  assign wr_free_domain = i_wq_domain[i_wr_free_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_count_r <= '0;
      wq_count_r <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        rd_dom_count_r[d] <= '0;
        wr_dom_count_r[d] <= '0;
        rd_dom_room_r[d]  <= (i_dom_cfg[d].rd_cap != '0);
      end
    end else begin
      rq_count_r <= rq_count_r + RQ_CNT_W'(i_rd_enq) - RQ_CNT_W'(i_rd_free_valid);
      wq_count_r <= wq_count_r + WQ_CNT_W'(i_wr_enq) - WQ_CNT_W'(i_wr_free_valid);
      rd_dom_count_r <= rd_dom_count_nxt;
      rd_dom_room_r <= rd_dom_room_nxt;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        wr_dom_count_r[d] <= wr_dom_count_r[d] +
            WQ_CNT_W'(i_wr_enq && (i_wr_enq_domain == domain_t'(d))) -
            WQ_CNT_W'(i_wr_free_valid && (wr_free_domain == domain_t'(d)));
      end
    end
  end

  // ===========================================================================
  // Read room
  // ===========================================================================

  // Read room is registered from the next count, so the front end's split
  // pick starts at a flop. All three compares are formed ahead of the late
  // enqueue and release selects. A cap change reaches the room one cycle
  // after it takes effect.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_rd_dom
    logic              enters;
    logic              leaves;
    logic [RQ_CNT_W:0] count;
    logic [RQ_CNT_W:0] cap;

    assign enters = i_rd_enq && (i_rd_enq_domain == domain_t'(d));
    assign leaves = i_rd_free_valid && (rd_free_domain == domain_t'(d));
    assign count  = {1'b0, rd_dom_count_r[d]};
    assign cap    = {1'b0, i_dom_cfg[d].rd_cap};

    always_comb begin
      if (enters && !leaves) begin
        rd_dom_count_nxt[d] = rd_dom_count_r[d] + 1'b1;
        rd_dom_room_nxt[d]  = (count + 1'b1) < cap;
      end else if (leaves && !enters) begin
        rd_dom_count_nxt[d] = rd_dom_count_r[d] - 1'b1;
        rd_dom_room_nxt[d]  = count <= cap;
      end else begin
        rd_dom_count_nxt[d] = rd_dom_count_r[d];
        rd_dom_room_nxt[d]  = count < cap;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_rd_dom_room = rd_dom_room_r;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_wr_dom
    assign o_wr_dom_at_cap[d] = (wr_dom_count_r[d] != '0) &&
                                (wr_dom_count_r[d] >= i_dom_cfg[d].wr_cap);
  end

  assign o_rq_count = rq_count_r;
  assign o_wq_count = wq_count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [RQ_CNT_W-1:0] rd_cap_past_r[NUM_DOMAINS];

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rd_cap_past_r[d] <= i_dom_cfg[d].rd_cap;
    end
  end

  function automatic logic [NUM_DOMAINS-1:0] rd_room_past();
    logic [NUM_DOMAINS-1:0] room;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      room[d] = (rd_dom_count_r[d] < rd_cap_past_r[d]);
    end
    return room;
  endfunction

  function automatic logic dom_counts_match();
    int rd_count[NUM_DOMAINS];
    int wr_count[NUM_DOMAINS];
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rd_count[d] = 0;
      wr_count[d] = 0;
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (i_rq_valid[e]) begin
        rd_count[i_rq_domain[e]]++;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (i_wq_valid[e]) begin
        wr_count[i_wq_domain[e]]++;
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if ((rd_count[d] != int'(rd_dom_count_r[d])) || (wr_count[d] != int'(wr_dom_count_r[d]))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_rq_count_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rq_count_r) == $countones(
      i_rq_valid
  ));
  a_wq_count_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wq_count_r) == $countones(
      i_wq_valid
  ));
  a_dom_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dom_counts_match());
  a_rd_dom_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_dom_room == rd_room_past());
`endif

endmodule
