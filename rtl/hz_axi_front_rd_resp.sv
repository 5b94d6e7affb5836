// =============================================================================
// hz_axi_front_rd_resp.sv : read data buffer and in-order R return
// =============================================================================

module hz_axi_front_rd_resp
  import hz_pkg::*;
  import hz_axi_front_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beats entering the read queue
    input logic                i_enq_valid,
    input logic [RQ_IDX_W-1:0] i_enq_entry,
    input logic [AXI_ID_W-1:0] i_enq_id,
    input logic [         1:0] i_enq_resp,
    input logic                i_enq_last,

    // Read data buffer write
    input logic                  i_rdb_wr_valid,
    input logic [  RQ_IDX_W-1:0] i_rdb_wr_entry,
    input logic [AXI_DATA_W-1:0] i_rdb_wr_data,

    // R channel
    output logic                  o_axi_rvalid,
    input  logic                  i_axi_rready,
    output logic [  AXI_ID_W-1:0] o_axi_rid,
    output logic [AXI_DATA_W-1:0] o_axi_rdata,
    output logic [           1:0] o_axi_rresp,
    output logic                  o_axi_rlast,

    // Read entry release
    output logic                o_rd_free_valid,
    output logic [RQ_IDX_W-1:0] o_rd_free_entry
);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  typedef logic [RQ_IDX_W-1:0] entry_idx_t;

  // Beat registered for linking
  logic                                       link_valid_r;
  entry_idx_t                                 link_entry_r;
  logic       [   AXI_ID_W-1:0]               link_id_r;
  logic       [            1:0]               link_resp_r;
  logic                                       link_last_r;

  // Per-entry chain state
  logic       [   RQ_DEPTH-1:0]               alloc_r;
  logic       [   RQ_DEPTH-1:0]               busy_r;
  logic       [   RQ_DEPTH-1:0]               head_r;
  logic       [   RQ_DEPTH-1:0]               tail_r;
  logic       [   RQ_DEPTH-1:0]               has_next_r;
  logic       [   RQ_DEPTH-1:0]               present_r;
  entry_idx_t [   RQ_DEPTH-1:0]               next_r;
  logic       [   RQ_DEPTH-1:0][AXI_ID_W-1:0] id_r;
  logic       [   RQ_DEPTH-1:0][         1:0] resp_r;
  logic       [   RQ_DEPTH-1:0]               last_r;

  logic       [   RQ_DEPTH-1:0]               tail_match;
  logic                                       pred_found;
  logic                                       pred_leaving;

  // Select stage
  logic       [   RQ_DEPTH-1:0]               cand;
  logic                                       room;
  logic                                       sel_any;
  logic       [   RQ_DEPTH-1:0]               sel_grant;
  entry_idx_t                                 sel_entry;
  logic                                       sel_fire;

  // RAM read stage
  logic                                       read_valid_r;
  entry_idx_t                                 read_entry_r;

  // Output stage
  logic                                       out_valid_r;
  entry_idx_t                                 out_entry_r;
  logic       [   AXI_ID_W-1:0]               out_id_r;
  logic       [            1:0]               out_resp_r;
  logic                                       out_last_r;
  logic       [ AXI_DATA_W-1:0]               ram_rd_data;

  r_beat_t                                    fifo_push_beat;
  r_beat_t                                    fifo_head;
  logic                                       fifo_pop;
  logic                                       fifo_empty;
  logic                                       fifo_full;
  logic       [R_OUT_CNT_W-1:0]               fifo_count;

  // ===========================================================================
  // Link stage
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= 1'b0;
    end else begin
      link_valid_r <= i_enq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enq_valid) begin
      link_entry_r <= i_enq_entry;
      link_id_r    <= i_enq_id;
      link_resp_r  <= i_enq_resp;
      link_last_r  <= i_enq_last;
    end
  end

  // The tail of this ID's chain, if the ID has beats waiting. When that tail
  // leaves for R in this very cycle, the new beat starts the chain itself.
  always_comb begin
    for (int e = 0; e < RQ_DEPTH; e++) begin
      tail_match[e] = busy_r[e] && tail_r[e] && (id_r[e] == link_id_r);
    end
    pred_found   = |tail_match;
    pred_leaving = sel_fire && |(tail_match & sel_grant);
  end

  // ===========================================================================
  // Select stage
  // ===========================================================================
  assign cand = head_r & present_r;
  assign room = (int'(fifo_count) + int'(read_valid_r) + int'(out_valid_r)) < R_OUT_DEPTH;

  hz_axi_front_rr #(
      .N(RQ_DEPTH)
  ) u_sel_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (room ? cand : '0),
      .i_advance(1'b1),
      .o_valid  (sel_any),
      .o_grant  (sel_grant),
      .o_index  (sel_entry)
  );

  assign sel_fire = sel_any;

  // ===========================================================================
  // Chain state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r    <= '0;
      busy_r     <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      has_next_r <= '0;
      present_r  <= '0;
    end else begin
      // Data arrives
      if (i_rdb_wr_valid) begin
        present_r[i_rdb_wr_entry] <= 1'b1;
      end

      // Entry allocated by the queue
      if (i_enq_valid) begin
        alloc_r[i_enq_entry] <= 1'b1;
      end

      // Head leaves for the RAM read
      if (sel_fire) begin
        busy_r[sel_entry]    <= 1'b0;
        head_r[sel_entry]    <= 1'b0;
        tail_r[sel_entry]    <= 1'b0;
        present_r[sel_entry] <= 1'b0;
        if (has_next_r[sel_entry]) begin
          head_r[next_r[sel_entry]] <= 1'b1;
        end
      end

      // New beat joins its chain
      if (link_valid_r) begin
        for (int e = 0; e < RQ_DEPTH; e++) begin
          if (tail_match[e]) begin
            tail_r[e]     <= 1'b0;
            has_next_r[e] <= 1'b1;
          end
        end
        busy_r[link_entry_r]     <= 1'b1;
        tail_r[link_entry_r]     <= 1'b1;
        has_next_r[link_entry_r] <= 1'b0;
        head_r[link_entry_r]     <= !pred_found || pred_leaving;
        if (link_resp_r != RESP_OKAY) begin
          present_r[link_entry_r] <= 1'b1;
        end
      end

      // Entry returned to the queue
      if (out_valid_r) begin
        alloc_r[out_entry_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (link_valid_r) begin
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (tail_match[e]) begin
          next_r[e] <= link_entry_r;
        end
      end
      id_r[link_entry_r]   <= link_id_r;
      resp_r[link_entry_r] <= link_resp_r;
      last_r[link_entry_r] <= link_last_r;
    end
  end

  // ===========================================================================
  // RAM read stage
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      read_valid_r <= sel_fire;
      out_valid_r  <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_fire) begin
      read_entry_r <= sel_entry;
    end
    if (read_valid_r) begin
      out_entry_r <= read_entry_r;
      out_id_r    <= id_r[read_entry_r];
      out_resp_r  <= resp_r[read_entry_r];
      out_last_r  <= last_r[read_entry_r];
    end
  end

  hz_ram_1r1w #(
      .DEPTH(RQ_DEPTH),
      .WIDTH(AXI_DATA_W),
      .FALL_INPUTS(1'b1)
  ) u_rdb (
      .i_clk    (i_clk),
      .i_wr_en  (i_rdb_wr_valid),
      .i_wr_addr(i_rdb_wr_entry),
      .i_wr_data(i_rdb_wr_data),
      .i_rd_en  (read_valid_r && (resp_r[read_entry_r] == RESP_OKAY)),
      .i_rd_addr(read_entry_r),
      .o_rd_data(ram_rd_data)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================
  always_comb begin
    fifo_push_beat.id   = out_id_r;
    fifo_push_beat.resp = out_resp_r;
    fifo_push_beat.last = out_last_r;
    fifo_push_beat.data = (out_resp_r == RESP_OKAY) ? ram_rd_data : '0;
  end

  assign fifo_pop = o_axi_rvalid && i_axi_rready;

  hz_fifo #(
      .DEPTH(R_OUT_DEPTH),
      .WIDTH($bits(r_beat_t))
  ) u_r_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (out_valid_r),
      .i_push_data(fifo_push_beat),
      .i_pop      (fifo_pop),
      .o_head     (fifo_head),
      .o_empty    (fifo_empty),
      .o_full     (fifo_full),
      .o_count    (fifo_count)
  );

  assign o_axi_rvalid = i_rst_n && !fifo_empty;
  assign o_axi_rid    = fifo_head.id;
  assign o_axi_rdata  = fifo_head.data;
  assign o_axi_rresp  = fifo_head.resp;
  assign o_axi_rlast  = fifo_head.last;

  // The entry goes back once its data sits in the RAM output register
  assign o_rd_free_valid = out_valid_r;
  assign o_rd_free_entry = out_entry_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     o_axi_rvalid && !i_axi_rready |=> o_axi_rvalid);
  a_rpayload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                       o_axi_rvalid && !i_axi_rready |=>
                                       $stable(
      {o_axi_rid, o_axi_rdata, o_axi_rresp, o_axi_rlast}
  ));
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> !fifo_full || fifo_pop);
  a_enq_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> !alloc_r[i_enq_entry]);
  a_free_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      o_rd_free_valid |-> alloc_r[o_rd_free_entry] &&
                                      !busy_r[o_rd_free_entry]);
  a_data_for_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                     i_rdb_wr_valid |-> alloc_r[i_rdb_wr_entry] &&
                                     !present_r[i_rdb_wr_entry]);
  a_no_data_for_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         i_rdb_wr_valid && link_valid_r &&
                                         (link_entry_r == i_rdb_wr_entry) |->
                                         link_resp_r == RESP_OKAY);
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_valid_r |-> $onehot0(tail_match));
  a_head_is_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_r & ~busy_r) == '0);
  a_link_new_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_valid_r |-> !busy_r[link_entry_r]);
`endif

endmodule
