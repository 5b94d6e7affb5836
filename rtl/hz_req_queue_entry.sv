// =============================================================================
// hz_req_queue_entry.sv : state of one read or write entry
// =============================================================================

module hz_req_queue_entry
  import hz_pkg::*;
  import hz_req_queue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input logic                     i_alloc,
    input block_addr_t              i_alloc_addr,
    input domain_t                  i_alloc_domain,
    input logic                     i_alloc_err,
    input logic                     i_alloc_exempt,
    input logic                     i_alloc_tail,
    input link_t                    i_alloc_link,
    input logic                     i_alloc_row_hit,
    input logic                     i_alloc_row_miss,
    input throttle_t                i_alloc_throttle,
    input logic                     i_alloc_urgent,
    input logic        [WAIT_W-1:0] i_alloc_wait,

    // New entries of the same block behind this one, a cycle after enqueue
    input logic      i_follow_wr,
    input newcomer_t i_wr_new,
    input logic      i_follow_rd,
    input newcomer_t i_rd_new,

    // Release and column issue
    input logic  i_free,
    input logic  i_col_issue,
    input link_t i_col_done,
    input link_t i_rd_release,
    input link_t i_wr_release,

    // Block order
    input logic i_tail_clear,
    input logic i_urgent_set,

    // Bank state
    input row_event_t             i_row_event,
    input logic       [ROW_W-1:0] i_act_row,

    // Throttle and starvation
    input logic                                  i_throttle_set_valid,
    input domain_t                               i_throttle_set_domain,
    input bank_idx_t                             i_throttle_set_bank,
    input logic                                  i_interval_start,
    input logic                                  i_quota_set_valid,
    input domain_t                               i_quota_set_domain,
    input bank_idx_t                             i_quota_set_bank,
    input logic      [            NUM_RANKS-1:0] i_quota_clear,
    input logic      [NUM_RANKS*NUM_DOMAINS-1:0] i_off_phase,
    input logic                                  i_exempt_clear,
    input logic                                  i_tick_next,
    input logic      [               WAIT_W-1:0] i_dom_wait[NUM_DOMAINS],

    output entry_t                  o_entry,
    output logic                    o_valid,
    output logic                    o_pending,
    output logic                    o_tail,
    output block_addr_t             o_addr,
    output logic        [GEN_W-1:0] o_gen,
    output link_t                   o_link
);

  logic                     valid_r;
  logic                     pending_r;
  block_addr_t              addr_r;
  domain_t                  domain_r;
  logic        [ GEN_W-1:0] gen_r;
  logic                     tail_r;
  link_t                    link_r;
  logic                     row_hit_r;
  logic                     row_miss_r;
  throttle_t                throttle_r;
  logic                     exempt_r;
  logic                     urgent_r;
  logic        [WAIT_W-1:0] wait_r;
  logic                     starving_r;

  logic                     valid_nxt;
  logic                     pending_nxt;
  block_addr_t              addr_nxt;
  domain_t                  domain_nxt;
  logic        [ GEN_W-1:0] gen_nxt;
  logic                     tail_nxt;
  link_t                    link_nxt;
  logic                     row_hit_nxt;
  logic                     row_miss_nxt;
  throttle_t                throttle_nxt;
  logic                     exempt_nxt;
  logic                     urgent_nxt;
  logic        [WAIT_W-1:0] wait_nxt;
  logic                     starving_nxt;

  // Dependant of another domain and its pair's throttle
  logic                     dep_valid_r;
  domain_t                  dep_domain_r;
  throttle_t                dep_throttle_r;
  logic                     dep_valid_nxt;
  domain_t                  dep_domain_nxt;
  throttle_t                dep_throttle_nxt;
  throttle_t                dep_throttle_now;
  throttle_t                wr_new_throttle;
  throttle_t                rd_new_throttle;
  logic                     take_wr;
  logic                     take_rd;
  logic                     dep_free;
  logic                     wr_new_free;
  logic                     rd_new_free;
  domain_t                  lender;

  // Registered view for the scheduler
  logic                     blocked_r;
  domain_t                  charge_r;
  logic                     blocked_nxt;
  domain_t                  charge_nxt;
  logic                     own_held;
  logic                     dep_open;

  // Next own state of a live entry, free of the allocation select
  throttle_t                throttle_keep;
  logic                     exempt_keep;
  logic                     pending_keep;

  bank_idx_t                bank;
  logic        [RANK_W-1:0] rank;
  row_effect_t              effect;
  logic                     link_done;
  logic                     dep_wr;
  logic                     dep_rd;
  logic                     tick_r;
  logic        [WAIT_W-1:0] wait_min;
  logic        [WAIT_W-1:0] wait_restart;
  logic                     wait_out;

  assign bank = {addr_r.rank, addr_r.bg, addr_r.ba};
  assign rank = addr_r.rank;
  assign effect = row_effect(i_row_event, bank);

  // ===========================================================================
  // Event matches
  // ===========================================================================
  assign link_done = link_match(
      link_r, i_col_done
  ) || link_match(
      link_r, i_rd_release
  ) || link_match(
      link_r, i_wr_release
  );

  // A new write is older than a new read of the same cycle
  assign dep_wr = i_follow_wr && (i_wr_new.domain != domain_r);
  assign dep_rd = i_follow_rd && (i_rd_new.domain != domain_r);

  // Own copy of the tick flop, so the tick net into the wait logic stays
  // local to the entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= 1'b0;
    end else begin
      tick_r <= i_tick_next;
    end
  end

  // Wait in ticks, never longer than that of a newer entry behind it. The
  // newer entry's wait is taken a cycle late, which gives the same count
  // because a new wait is at least two ticks and the minimum is formed ahead
  // of the tick, which it commutes with.
  always_comb begin
    wait_min = wait_r;
    if (i_follow_wr && (i_wr_new.wait_ticks < wait_min)) begin
      wait_min = i_wr_new.wait_ticks;
    end
    if (i_follow_rd && (i_rd_new.wait_ticks < wait_min)) begin
      wait_min = i_rd_new.wait_ticks;
    end
  end

  // A newer wait is never below two, so the count runs out on the own wait
  assign wait_out = (wait_r == '0) || (tick_r && (wait_r == WAIT_W'(1'b1)));

  // A held entry is outside the starvation bound, so its wait starts again
  // from its domain's full threshold in every cycle after one in which it is
  // held. Waits of newer entries taken in such a cycle are dropped.
  assign wait_restart = i_dom_wait[domain_r];

  // A pair's throttle causes after this cycle's broadcasts. A budget set in
  // the boundary cycle comes from an ACT four cycles earlier, which counts in
  // the old interval, so the interval clear wins over it. The quota unit never
  // sends a set in the cycle of its rank's clear.
  function automatic throttle_t throttle_update(throttle_t current, domain_t domain);
    throttle_t next;
    next = current;
    if (i_interval_start) begin
      next.budget = 1'b0;
    end else if (i_throttle_set_valid && (i_throttle_set_domain == domain) &&
                 (i_throttle_set_bank == bank)) begin
      next.budget = 1'b1;
    end
    if (i_quota_set_valid && (i_quota_set_domain == domain) && (i_quota_set_bank == bank)) begin
      next.quota = 1'b1;
    end else if (i_quota_clear[rank]) begin
      next.quota = 1'b0;
    end
    next.off = i_off_phase[{rank, domain}];
    return next;
  endfunction

  assign throttle_keep = throttle_update(throttle_r, domain_r);
  assign exempt_keep   = exempt_r && !i_exempt_clear;
  assign pending_keep  = pending_r && !i_col_issue;

  // Candidate dependants, all with this cycle's broadcasts applied
  assign dep_throttle_now = throttle_update(dep_throttle_r, dep_domain_r);
  assign wr_new_throttle  = throttle_update(i_wr_new.throttle, i_wr_new.domain);
  assign rd_new_throttle  = throttle_update(i_rd_new.throttle, i_rd_new.domain);

  // A new entry of another domain becomes the dependant when there is none,
  // or when the dependant's pair is held and its own is not. The write goes
  // first, so the read is weighed against the outcome of the write.
  always_comb begin
    take_wr = valid_r && dep_wr && (!dep_valid_r || ((|dep_throttle_now) && !(|wr_new_throttle)));
    if (take_wr) begin
      take_rd = valid_r && dep_rd && (|wr_new_throttle) && !(|rd_new_throttle);
    end else begin
      take_rd = valid_r && dep_rd && (!dep_valid_r || ((|dep_throttle_now) && !(|rd_new_throttle)));
    end
  end

  // The dependant after replacement is free exactly when one of the three
  // is, and then it is the first free one. Both are formed in parallel to
  // keep the replacement off the blocked and charge paths.
  assign dep_free    = dep_valid_r && !(|dep_throttle_now);
  assign wr_new_free = valid_r && dep_wr && !(|wr_new_throttle);
  assign rd_new_free = valid_r && dep_rd && !(|rd_new_throttle);

  always_comb begin
    if (dep_free) begin
      lender = dep_domain_r;
    end else if (wr_new_free) begin
      lender = i_wr_new.domain;
    end else begin
      lender = i_rd_new.domain;
    end
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    valid_nxt        = valid_r;
    pending_nxt      = pending_r;
    addr_nxt         = addr_r;
    domain_nxt       = domain_r;
    gen_nxt          = gen_r;
    tail_nxt         = tail_r;
    link_nxt         = link_r;
    row_hit_nxt      = row_hit_r;
    row_miss_nxt     = row_miss_r;
    throttle_nxt     = throttle_r;
    exempt_nxt       = exempt_r;
    urgent_nxt       = urgent_r;
    wait_nxt         = wait_r;
    dep_valid_nxt    = dep_valid_r;
    dep_domain_nxt   = dep_domain_r;
    dep_throttle_nxt = dep_throttle_r;

    if (i_alloc) begin
      valid_nxt        = 1'b1;
      pending_nxt      = !i_alloc_err;
      addr_nxt         = i_alloc_addr;
      domain_nxt       = i_alloc_domain;
      tail_nxt         = i_alloc_tail;
      link_nxt         = i_alloc_link;
      row_hit_nxt      = i_alloc_row_hit;
      row_miss_nxt     = i_alloc_row_miss;
      throttle_nxt     = i_alloc_throttle;
      exempt_nxt       = i_alloc_exempt;
      urgent_nxt       = i_alloc_urgent;
      wait_nxt         = i_alloc_wait;
      dep_valid_nxt    = 1'b0;
      dep_domain_nxt   = '0;
      dep_throttle_nxt = '0;
    end else begin
      // Release
      if (i_free) begin
        valid_nxt = 1'b0;
        tail_nxt  = 1'b0;
        gen_nxt   = gen_r + 1'b1;
      end

      // Column command on the bus
      if (i_col_issue) begin
        pending_nxt = 1'b0;
        urgent_nxt  = 1'b0;
      end

      // Block order
      if (i_tail_clear) begin
        tail_nxt = 1'b0;
      end
      if (link_done) begin
        link_nxt.valid = 1'b0;
      end
      if (i_urgent_set) begin
        urgent_nxt = 1'b1;
      end

      // Row state
      if (effect.opens) begin
        row_hit_nxt  = (i_act_row == addr_r.row);
        row_miss_nxt = (i_act_row != addr_r.row);
      end else if (effect.closes) begin
        row_hit_nxt  = 1'b0;
        row_miss_nxt = 1'b0;
      end

      // Throttle of the own pair and of the dependant's pair
      throttle_nxt     = throttle_keep;
      dep_throttle_nxt = dep_throttle_now;
      if (i_exempt_clear) begin
        exempt_nxt = 1'b0;
      end

      // Dependant replacement. The new entries entered last cycle, so their
      // throttles take this cycle's broadcasts here, as their own entries do.
      if (take_rd) begin
        dep_valid_nxt    = 1'b1;
        dep_domain_nxt   = i_rd_new.domain;
        dep_throttle_nxt = rd_new_throttle;
      end else if (take_wr) begin
        dep_valid_nxt    = 1'b1;
        dep_domain_nxt   = i_wr_new.domain;
        dep_throttle_nxt = wr_new_throttle;
      end
      if (i_free) begin
        dep_valid_nxt = 1'b0;
      end

      // Wait count
      if (blocked_r) begin
        wait_nxt = wait_restart;
      end else if (tick_r && (wait_min != '0)) begin
        wait_nxt = wait_min - 1'b1;
      end else begin
        wait_nxt = wait_min;
      end
    end

    // A held entry activates on the budget of its dependant while that
    // domain's pair is free, and its row commands are charged there. A new
    // entry has no dependant yet, so its view is taken straight from the
    // allocation inputs to keep the late throttle lookup short. A live entry's
    // view uses no allocation input, because the allocation select arrives
    // late from the read split.
    if (i_alloc) begin
      own_held     = (i_alloc_throttle.budget && !i_alloc_exempt) || i_alloc_throttle.quota ||
                     i_alloc_throttle.off;
      dep_open     = 1'b0;
      blocked_nxt  = own_held;
      charge_nxt   = i_alloc_domain;
      starving_nxt = 1'b0;
    end else begin
      own_held     = (throttle_keep.budget && !exempt_keep) || throttle_keep.quota ||
                     throttle_keep.off;
      dep_open     = !i_free && (dep_free || wr_new_free || rd_new_free);
      blocked_nxt  = own_held && !dep_open;
      charge_nxt   = (own_held && dep_open) ? lender : domain_r;
      starving_nxt = pending_keep && !blocked_nxt && !blocked_r && wait_out;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= 1'b0;
      pending_r      <= 1'b0;
      addr_r         <= '0;
      domain_r       <= '0;
      gen_r          <= '0;
      tail_r         <= 1'b0;
      link_r         <= '0;
      row_hit_r      <= 1'b0;
      row_miss_r     <= 1'b0;
      throttle_r     <= '0;
      exempt_r       <= 1'b0;
      urgent_r       <= 1'b0;
      wait_r         <= '0;
      starving_r     <= 1'b0;
      dep_valid_r    <= 1'b0;
      dep_domain_r   <= '0;
      dep_throttle_r <= '0;
      blocked_r      <= 1'b0;
      charge_r       <= '0;
    end else begin
      valid_r        <= valid_nxt;
      pending_r      <= pending_nxt;
      addr_r         <= addr_nxt;
      domain_r       <= domain_nxt;
      gen_r          <= gen_nxt;
      tail_r         <= tail_nxt;
      link_r         <= link_nxt;
      row_hit_r      <= row_hit_nxt;
      row_miss_r     <= row_miss_nxt;
      throttle_r     <= throttle_nxt;
      exempt_r       <= exempt_nxt;
      urgent_r       <= urgent_nxt;
      wait_r         <= wait_nxt;
      starving_r     <= starving_nxt;
      dep_valid_r    <= dep_valid_nxt;
      dep_domain_r   <= dep_domain_nxt;
      dep_throttle_r <= dep_throttle_nxt;
      blocked_r      <= blocked_nxt;
      charge_r       <= charge_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_entry.pending  = pending_r;
  assign o_entry.domain   = domain_r;
  assign o_entry.charge   = charge_r;
  assign o_entry.bank     = bank;
  assign o_entry.row      = addr_r.row;
  assign o_entry.col      = addr_r.col;
  assign o_entry.row_hit  = row_hit_r;
  assign o_entry.row_miss = row_miss_r;
  assign o_entry.order_ok = !link_r.valid;
  assign o_entry.throttle = blocked_r;
  assign o_entry.urgent   = urgent_r;
  assign o_entry.starving = starving_r;

  assign o_valid          = valid_r;
  assign o_pending        = pending_r;
  assign o_tail           = tail_r;
  assign o_addr           = addr_r;
  assign o_gen            = gen_r;
  assign o_link           = link_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_alloc_free_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !valid_r);
  a_free_valid_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                        i_free |-> valid_r && (!pending_r || i_col_issue));
  a_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_issue |-> pending_r);
  a_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_issue |-> !link_r.valid);
  a_hit_miss_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_hit_r && row_miss_r));
  a_pending_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> valid_r);
  a_link_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_r.valid |-> pending_r);
  a_urgent_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) urgent_r |-> pending_r);
  a_starving_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                        starving_r |-> pending_r && !o_entry.throttle);

  // Another domain is charged only by a held entry with a free dependant
  a_charge_borrowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                         (charge_r != domain_r) |->
                                         dep_valid_r && (dep_domain_r == charge_r) &&
                                         !(|dep_throttle_r) && !blocked_r);
  a_dep_other_domain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                          dep_valid_r |-> (dep_domain_r != domain_r));

  // The parallel lender view agrees with the replacement
  a_lender :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_alloc |-> (dep_open == (dep_valid_nxt && !(|dep_throttle_nxt))) &&
                   (!dep_open || (lender == dep_domain_nxt)));

  // A dependant gives way only from a held pair to a free one
  a_dep_replaced_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_alloc && !i_free && dep_valid_r && (take_wr || take_rd) |->
                   (|dep_throttle_now) && !(|dep_throttle_nxt));

  // A new entry of the dependant's domain has the same pair and the same state
  a_dep_pair_agrees_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r && dep_valid_r && dep_wr && (i_wr_new.domain == dep_domain_r) |->
                   (wr_new_throttle == dep_throttle_now));
  a_dep_pair_agrees_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r && dep_valid_r && dep_rd && (i_rd_new.domain == dep_domain_r) |->
                   (rd_new_throttle == dep_throttle_now));

  // Starving follows the wait count, which a hold restarts
  a_wait_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_alloc |-> ((wait_out && !blocked_r) == (wait_nxt == '0)));
  a_wait_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_alloc && blocked_r |-> (wait_nxt == wait_restart));
  a_starving_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   starving_r == (pending_r && !blocked_r && (wait_r == '0)));
  a_new_wait_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!i_alloc || (i_alloc_wait >= WAIT_W'(2'd2))) &&
                   (!i_follow_wr || (i_wr_new.wait_ticks >= WAIT_W'(2'd2))) &&
                   (!i_follow_rd || (i_rd_new.wait_ticks >= WAIT_W'(2'd2))));
`endif

endmodule
