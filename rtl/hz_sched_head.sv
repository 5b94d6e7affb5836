// =============================================================================
// hz_sched_head.sv : oldest starving entry across both queues
// =============================================================================

module hz_sched_head
  import hz_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Queue state
  input entry_t                i_rq_entry[RQ_DEPTH],
  input entry_t                i_wq_entry[WQ_DEPTH],
  input logic   [RQ_DEPTH-1:0] i_rq_older[RQ_DEPTH],
  input logic   [WQ_DEPTH-1:0] i_wq_older[WQ_DEPTH],

  // Live starving entries (stage 1)
  input logic [RQ_DEPTH-1:0] i_rq_starve,
  input logic [WQ_DEPTH-1:0] i_wq_starve,

  // Head, still live and starving, and the state of its row
  output logic                     o_valid,
  output logic                     o_is_write,
  output logic      [RQ_DEPTH-1:0] o_rq_head,
  output logic      [WQ_DEPTH-1:0] o_wq_head,
  output bank_idx_t                o_bank,
  output logic                     o_hit,
  output logic                     o_miss,

  // Banks in which an entry that can be the head in the next cycle hits
  output logic [NUM_BANKS-1:0] o_keep_bank
);

  logic      [ RQ_DEPTH-1:0] rq_pending;
  logic      [ WQ_DEPTH-1:0] wq_pending;
  logic      [ RQ_DEPTH-1:0] rq_pending_r;
  logic      [ WQ_DEPTH-1:0] wq_pending_r;
  logic      [ RQ_DEPTH-1:0] rq_enq;
  logic      [ WQ_DEPTH-1:0] wq_enq;

  // Row r, bit w: read r entered before write w
  logic      [ WQ_DEPTH-1:0] cross_r       [RQ_DEPTH];

  logic      [ RQ_DEPTH-1:0] rq_first;
  logic      [ WQ_DEPTH-1:0] wq_first;
  logic      [ RQ_DEPTH-1:0] rq_first_r;
  logic      [ WQ_DEPTH-1:0] wq_first_r;
  logic      [ RQ_DEPTH-1:0] rq_before_w;
  logic                      read_older;
  logic                      head_write;

  logic                      valid_r;
  logic                      is_write_r;
  logic      [ RQ_DEPTH-1:0] rq_head_r;
  logic      [ WQ_DEPTH-1:0] wq_head_r;
  bank_idx_t                 bank_r;
  bank_idx_t                 bank_nxt;

  logic      [ RQ_DEPTH-1:0] rq_hit;
  logic      [ RQ_DEPTH-1:0] rq_miss;
  logic      [ WQ_DEPTH-1:0] wq_hit;
  logic      [ WQ_DEPTH-1:0] wq_miss;

  bank_idx_t                 rq_first_bank;
  bank_idx_t                 wq_first_bank;
  logic                      rq_first_hit;
  logic                      wq_first_hit;
  logic      [NUM_BANKS-1:0] keep_bank_nxt;
  logic      [NUM_BANKS-1:0] keep_bank_r;

  // ===========================================================================
  // Order between the queues
  // ===========================================================================
  // An entry enters its queue in the cycle its pending bit rises. A read and a
  // write entering together are ordered write first, as the queue orders them.
  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_pending[i] = i_rq_entry[i].pending;
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_pending[i] = i_wq_entry[i].pending;
    end
  end

  assign rq_enq = rq_pending & ~rq_pending_r;
  assign wq_enq = wq_pending & ~wq_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_pending_r <= '0;
      wq_pending_r <= '0;
      for (int r = 0; r < RQ_DEPTH; r++) begin
        cross_r[r] <= '0;
      end
    end else begin
      rq_pending_r <= rq_pending;
      wq_pending_r <= wq_pending;
      for (int r = 0; r < RQ_DEPTH; r++) begin
        if (rq_enq[r]) begin
          cross_r[r] <= '0;
        end else begin
          cross_r[r] <= cross_r[r] | wq_enq;
        end
      end
    end
  end

  // ===========================================================================
  // Oldest live starving entry of each queue
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_first[i] = i_rq_starve[i] & ~|(i_rq_starve & i_rq_older[i]);
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_first[i] = i_wq_starve[i] & ~|(i_wq_starve & i_wq_older[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_first_r <= '0;
      wq_first_r <= '0;
    end else begin
      rq_first_r <= rq_first;
      wq_first_r <= wq_first;
    end
  end

  // ===========================================================================
  // Rows of the next head
  // ===========================================================================
  // The head of the next cycle is one of the two entries registered here. A
  // PRE that stage 1 picked before either was the head reaches stage 2 in that
  // cycle, so the banks in which they hit are registered beside them and stage
  // 2 drops such a PRE.
  always_comb begin
    rq_first_bank = '0;
    wq_first_bank = '0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_first_bank = rq_first_bank | (i_rq_entry[i].bank & {BANK_W{rq_first[i]}});
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_first_bank = wq_first_bank | (i_wq_entry[i].bank & {BANK_W{wq_first[i]}});
    end
    rq_first_hit = |(rq_first & rq_hit);
    wq_first_hit = |(wq_first & wq_hit);
    keep_bank_nxt = ({NUM_BANKS{rq_first_hit}} & (NUM_BANKS'(1'b1) << rq_first_bank)) |
                    ({NUM_BANKS{wq_first_hit}} & (NUM_BANKS'(1'b1) << wq_first_bank));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_bank_r <= '0;
    end else begin
      keep_bank_r <= keep_bank_nxt;
    end
  end

  assign o_keep_bank = keep_bank_r;

  // ===========================================================================
  // Older of the two
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < RQ_DEPTH; r++) begin
      rq_before_w[r] = rq_first_r[r] & |(cross_r[r] & wq_first_r);
    end
  end

  assign read_older = |rq_before_w;
  assign head_write = (|wq_first_r) && (!(|rq_first_r) || !read_older);

  always_comb begin
    bank_nxt = '0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      bank_nxt = bank_nxt | (i_rq_entry[i].bank & {BANK_W{rq_first_r[i] && !head_write}});
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      bank_nxt = bank_nxt | (i_wq_entry[i].bank & {BANK_W{wq_first_r[i] && head_write}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      is_write_r <= 1'b0;
      rq_head_r  <= '0;
      wq_head_r  <= '0;
      bank_r     <= '0;
    end else begin
      valid_r    <= (|rq_first_r) || (|wq_first_r);
      is_write_r <= head_write;
      rq_head_r  <= head_write ? '0 : rq_first_r;
      wq_head_r  <= head_write ? wq_first_r : '0;
      bank_r     <= bank_nxt;
    end
  end

  // ===========================================================================
  // Head as seen now
  // ===========================================================================
  // The head is two cycles old, so it is dropped once it has been served or
  // has stopped being live.
  assign o_rq_head  = rq_head_r & i_rq_starve;
  assign o_wq_head  = wq_head_r & i_wq_starve;
  assign o_valid    = valid_r && ((|o_rq_head) || (|o_wq_head));
  assign o_is_write = is_write_r;
  assign o_bank     = bank_r;

  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_hit[i]  = i_rq_entry[i].row_hit;
      rq_miss[i] = i_rq_entry[i].row_miss;
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_hit[i]  = i_wq_entry[i].row_hit;
      wq_miss[i] = i_wq_entry[i].row_miss;
    end
  end

  assign o_hit  = |(o_rq_head & rq_hit) || |(o_wq_head & wq_hit);
  assign o_miss = |(o_rq_head & rq_miss) || |(o_wq_head & wq_miss);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({rq_head_r, wq_head_r}));
  a_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    rq_first_r
  ) && $onehot0(
    wq_first_r
  ));
  a_head_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> (o_is_write ? (o_rq_head == '0) : (o_wq_head == '0)));
  a_head_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_hit && o_miss));
`endif

endmodule
