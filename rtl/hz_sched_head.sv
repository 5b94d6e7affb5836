// =============================================================================
// hz_sched_head.sv : starving head and its successor across both queues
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

  // Live starving entries (stage 1), and entries with a column command on the
  // bus or granted
  input logic [RQ_DEPTH-1:0] i_rq_starve,
  input logic [WQ_DEPTH-1:0] i_wq_starve,
  input logic [RQ_DEPTH-1:0] i_rq_flight,
  input logic [WQ_DEPTH-1:0] i_wq_flight,

  // Head, still live and starving, and the state of its row
  output logic                     o_valid,
  output logic      [RQ_DEPTH-1:0] o_rq_head,
  output logic      [WQ_DEPTH-1:0] o_wq_head,
  output bank_idx_t                o_bank,
  output logic                     o_hit,
  output logic                     o_miss,

  // Head of the next cycle, for the direction register
  output logic o_next_valid,
  output logic o_next_is_write,

  // Entries that can be the head in the next cycle, the banks in which one of
  // them hits, and the closed banks that one of them needs
  output logic [ RQ_DEPTH-1:0] o_rq_next,
  output logic [ WQ_DEPTH-1:0] o_wq_next,
  output logic [NUM_BANKS-1:0] o_keep_bank,
  output logic [NUM_BANKS-1:0] o_own_bank,

  // Entries whose row commands wait for an older entry of their pair in the
  // other queue
  output logic [ RQ_DEPTH-1:0] o_rq_pair_hold,
  output logic [ WQ_DEPTH-1:0] o_wq_pair_hold
);

  logic      [ RQ_DEPTH-1:0] rq_pending;
  logic      [ WQ_DEPTH-1:0] wq_pending;
  logic      [ RQ_DEPTH-1:0] rq_pending_r;
  logic      [ WQ_DEPTH-1:0] wq_pending_r;
  logic      [ RQ_DEPTH-1:0] rq_enq;
  logic      [ WQ_DEPTH-1:0] wq_enq;

  // Row r, bit w: read r entered before write w
  logic      [ WQ_DEPTH-1:0] cross_r       [RQ_DEPTH];

  logic      [ RQ_DEPTH-1:0] rq_pool;
  logic      [ WQ_DEPTH-1:0] wq_pool;
  logic      [ RQ_DEPTH-1:0] rq_first;
  logic      [ WQ_DEPTH-1:0] wq_first;
  logic      [ RQ_DEPTH-1:0] rq_first_r;
  logic      [ WQ_DEPTH-1:0] wq_first_r;
  logic      [ RQ_DEPTH-1:0] rq_before_w;
  logic                      read_older;
  logic                      head_write;
  bank_idx_t                 first_bank;

  logic                      keep;
  logic                      valid_r;
  logic                      valid_nxt;
  logic                      is_write_r;
  logic                      is_write_nxt;
  logic      [ RQ_DEPTH-1:0] rq_head_r;
  logic      [ RQ_DEPTH-1:0] rq_head_nxt;
  logic      [ WQ_DEPTH-1:0] wq_head_r;
  logic      [ WQ_DEPTH-1:0] wq_head_nxt;
  bank_idx_t                 bank_r;
  bank_idx_t                 bank_nxt;

  logic      [ RQ_DEPTH-1:0] rq_hit;
  logic      [ RQ_DEPTH-1:0] rq_miss;
  logic      [ WQ_DEPTH-1:0] wq_hit;
  logic      [ WQ_DEPTH-1:0] wq_miss;

  logic      [ RQ_DEPTH-1:0] rq_next;
  logic      [ WQ_DEPTH-1:0] wq_next;
  logic      [NUM_BANKS-1:0] keep_bank_nxt;
  logic      [NUM_BANKS-1:0] own_bank_nxt;
  logic      [ RQ_DEPTH-1:0] rq_next_r;
  logic      [ WQ_DEPTH-1:0] wq_next_r;
  logic      [NUM_BANKS-1:0] keep_bank_r;
  logic      [NUM_BANKS-1:0] own_bank_r;

  logic      [ RQ_DEPTH-1:0] rq_needs_row;
  logic      [ WQ_DEPTH-1:0] wq_needs_row;
  logic      [ WQ_DEPTH-1:0] same_pair     [RQ_DEPTH];
  logic      [ WQ_DEPTH-1:0] read_first    [RQ_DEPTH];
  logic      [ RQ_DEPTH-1:0] rq_pair_hold;
  logic      [ WQ_DEPTH-1:0] wq_pair_hold;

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
  // Age order inside a (domain, bank) pair across the queues
  // ===========================================================================
  // A row command of a younger entry is held while an older entry of its pair
  // in the other queue has its row open, or needs an ACT and may take one. The
  // younger entry would otherwise close that row or spend the pair's budget,
  // and a held entry loses its starvation wait at each release. The relation
  // of an entry that enters in this cycle is not yet in the order matrix.
  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_needs_row[i] = i_rq_entry[i].pending &&
                        (i_rq_entry[i].row_hit ||
                         (!i_rq_entry[i].row_miss && !i_rq_entry[i].throttle));
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_needs_row[i] = i_wq_entry[i].pending &&
                        (i_wq_entry[i].row_hit ||
                         (!i_wq_entry[i].row_miss && !i_wq_entry[i].throttle));
    end
    for (int r = 0; r < RQ_DEPTH; r++) begin
      for (int w = 0; w < WQ_DEPTH; w++) begin
        same_pair[r][w]  = (i_rq_entry[r].domain == i_wq_entry[w].domain) &&
                           (i_rq_entry[r].bank == i_wq_entry[w].bank);
        read_first[r][w] = !rq_enq[r] && (wq_enq[w] || cross_r[r][w]);
      end
    end
  end

  always_comb begin
    wq_pair_hold = '0;
    for (int r = 0; r < RQ_DEPTH; r++) begin
      rq_pair_hold[r] = |(same_pair[r] & ~read_first[r] & wq_needs_row);
      wq_pair_hold    = wq_pair_hold |
                        (same_pair[r] & read_first[r] & {WQ_DEPTH{rq_needs_row[r]}});
    end
  end

  // The head keeps its rights over the older entries of its pair
  assign o_rq_pair_hold = rq_pair_hold & ~rq_head_r;
  assign o_wq_pair_hold = wq_pair_hold & ~wq_head_r;

  // ===========================================================================
  // Oldest starving entry of each queue besides the head
  // ===========================================================================
  // The entry held as the head is left out, so the next head is ready in the
  // cycle after the head's column grant and no cycle passes without a head.
  assign rq_pool = i_rq_starve & ~i_rq_flight & ~rq_head_r;
  assign wq_pool = i_wq_starve & ~i_wq_flight & ~wq_head_r;

  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      rq_first[i] = rq_pool[i] & ~|(rq_pool & i_rq_older[i]);
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq_first[i] = wq_pool[i] & ~|(wq_pool & i_wq_older[i]);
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
    first_bank = '0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      first_bank = first_bank | (i_rq_entry[i].bank & {BANK_W{rq_first_r[i] && !head_write}});
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      first_bank = first_bank | (i_wq_entry[i].bank & {BANK_W{wq_first_r[i] && head_write}});
    end
  end

  // ===========================================================================
  // Head register
  // ===========================================================================
  // The head is kept until its column command is granted or it stops being
  // live and starving. An older entry that starts starving later waits for it,
  // so no head loses the rows it has opened to a takeover.
  assign keep = valid_r && ((|(rq_head_r & i_rq_starve & ~i_rq_flight)) ||
                            (|(wq_head_r & i_wq_starve & ~i_wq_flight)));

  always_comb begin
    if (keep) begin
      valid_nxt    = 1'b1;
      is_write_nxt = is_write_r;
      rq_head_nxt  = rq_head_r;
      wq_head_nxt  = wq_head_r;
      bank_nxt     = bank_r;
    end else begin
      valid_nxt    = (|rq_first_r) || (|wq_first_r);
      is_write_nxt = head_write;
      rq_head_nxt  = head_write ? '0 : rq_first_r;
      wq_head_nxt  = head_write ? wq_first_r : '0;
      bank_nxt     = first_bank;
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
      valid_r    <= valid_nxt;
      is_write_r <= is_write_nxt;
      rq_head_r  <= rq_head_nxt;
      wq_head_r  <= wq_head_nxt;
      bank_r     <= bank_nxt;
    end
  end

  assign o_next_valid    = valid_nxt;
  assign o_next_is_write = is_write_nxt;

  // ===========================================================================
  // Head as seen now
  // ===========================================================================
  // The head stays visible while its column command is in flight, so that
  // the next head follows it without a gap.
  assign o_rq_head       = rq_head_r & i_rq_starve;
  assign o_wq_head       = wq_head_r & i_wq_starve;
  assign o_valid         = valid_r && ((|o_rq_head) || (|o_wq_head));
  assign o_bank          = bank_r;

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

  assign o_hit   = |(o_rq_head & rq_hit) || |(o_wq_head & wq_hit);
  assign o_miss  = |(o_rq_head & rq_miss) || |(o_wq_head & wq_miss);

  // ===========================================================================
  // Rows of the next head
  // ===========================================================================
  // The head of the cycle after next is the head register's next value or one
  // of the two entries picked here. Row commands that stage 1 picked before
  // that entry was the head reach stage 2 in the next cycle, so the banks in
  // which one of them hits or needs an ACT are registered here and stage 2
  // drops a PRE or an ACT of any other entry to those banks.
  assign rq_next = rq_head_nxt | rq_first;
  assign wq_next = wq_head_nxt | wq_first;

  always_comb begin
    keep_bank_nxt = '0;
    own_bank_nxt  = '0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rq_next[i] && rq_hit[i]) begin
        keep_bank_nxt[i_rq_entry[i].bank] = 1'b1;
      end
      if (rq_next[i] && !rq_hit[i] && !rq_miss[i]) begin
        own_bank_nxt[i_rq_entry[i].bank] = 1'b1;
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wq_next[i] && wq_hit[i]) begin
        keep_bank_nxt[i_wq_entry[i].bank] = 1'b1;
      end
      if (wq_next[i] && !wq_hit[i] && !wq_miss[i]) begin
        own_bank_nxt[i_wq_entry[i].bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_next_r   <= '0;
      wq_next_r   <= '0;
      keep_bank_r <= '0;
      own_bank_r  <= '0;
    end else begin
      rq_next_r   <= rq_next;
      wq_next_r   <= wq_next;
      keep_bank_r <= keep_bank_nxt;
      own_bank_r  <= own_bank_nxt;
    end
  end

  assign o_rq_next   = rq_next_r;
  assign o_wq_next   = wq_next_r;
  assign o_keep_bank = keep_bank_r;
  assign o_own_bank  = own_bank_r;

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
                   o_valid |-> (is_write_r ? (o_rq_head == '0) : (o_wq_head == '0)));
  a_head_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_hit && o_miss));
  a_head_not_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((rq_head_r & rq_first) == '0) && ((wq_head_r & wq_first) == '0));
  a_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep |=> (rq_head_r == $past(
    rq_head_r
  )) && (wq_head_r == $past(
    wq_head_r
  )));
`endif

endmodule
