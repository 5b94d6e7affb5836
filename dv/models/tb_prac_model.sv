// =============================================================================
// tb_prac_model.sv : row activation counters, ALERT_n and ABO checks
// =============================================================================

class tb_prac_model;

  tb_dram_log  log;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  int          threshold;
  int          rfm_needed;
  int          abo_delay;
  int          trfm_nck;
  bit          release_at_end;
  int          rows_per_bank;
  timing_cfg_t tim;
  int          stop_bound;
  bit          same_bank;

  // ===========================================================================
  // Counters, per bank and row
  // ===========================================================================
  int unsigned counts         [  NUM_BANKS][int];
  int unsigned peak;
  int          over_threshold [  NUM_RANKS];

  // ===========================================================================
  // ALERT state per rank and on the shared wire
  // ===========================================================================
  bit          asserted       [  NUM_RANKS];
  int          rfm_received   [  NUM_RANKS];
  bit          release_wait   [  NUM_RANKS];
  longint      release_nck    [  NUM_RANKS];
  int          acts_since     [  NUM_RANKS];

  bit          wire_low;
  longint      fall_cycle;
  longint      fall_first;
  bit          fall_bounded;
  bit          rfm_seen;
  bit          rfm_late;
  bit          waived;

  // ===========================================================================
  // First RFMab of each rank after a fall
  // ===========================================================================
  localparam int UNIT_NONE = -1;
  localparam int UNIT_DONE = BANKS_PER_BG;

  bit          rank_due       [  NUM_RANKS];
  bit          rank_waived    [  NUM_RANKS];
  longint      rank_fall      [  NUM_RANKS];
  longint      rank_first     [  NUM_RANKS];
  longint      refab_cycle    [  NUM_RANKS];
  longint      refab_end      [  NUM_RANKS];
  longint      refsb_cycle    [  NUM_RANKS];
  longint      refsb_end      [  NUM_RANKS];
  longint      rfm_cycle      [  NUM_RANKS];
  longint      rfm_end        [  NUM_RANKS];
  longint      forced_end     [  NUM_RANKS];
  longint      forced_first   [  NUM_RANKS];
  int          forced_next    [  NUM_RANKS];
  int          last_set       [  NUM_RANKS];
  int          rank_worst     [  NUM_RANKS];
  int unsigned rank_checks;

  // ===========================================================================
  // Statistics
  // ===========================================================================
  int unsigned falls;
  int unsigned waived_falls;
  int unsigned unbounded_falls;
  int unsigned act_by_domain  [NUM_DOMAINS];
  int unsigned act_total;
  longint      rfm_cycles     [          $];
  int          rfm_ranks      [          $];

  function new(tb_dram_log log);
    this.log       = log;
    threshold      = DEFAULT_ALERT_TH;
    rfm_needed     = DEFAULT_RFM_NEED;
    abo_delay      = DEFAULT_RFM_NEED;
    trfm_nck       = ns_to_nck(DEFAULT_TRFM_NS);
    release_at_end = 0;
    rows_per_bank  = DEFAULT_ROWS;
    tim            = TIMING_RESET;
    stop_bound     = DEFAULT_STOP_BOUND;
    same_bank      = 0;
    peak           = 0;
    wire_low       = 0;
    fall_cycle     = 0;
    fall_first     = 0;
    fall_bounded   = 1;
    rfm_seen       = 0;
    rfm_late       = 0;
    waived         = 0;
    falls          = 0;
    waived_falls   = 0;
    unbounded_falls = 0;
    act_total      = 0;
    rank_checks    = 0;
    foreach (act_by_domain[d]) act_by_domain[d] = 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_due[r]       = 0;
      rank_waived[r]    = 0;
      rank_fall[r]      = 0;
      rank_first[r]     = 0;
      refab_cycle[r]    = -1;
      refab_end[r]      = -1;
      refsb_cycle[r]    = -1;
      refsb_end[r]      = -1;
      rfm_cycle[r]      = -1;
      rfm_end[r]        = -1;
      forced_end[r]     = -1;
      forced_first[r]   = -1;
      forced_next[r]    = UNIT_NONE;
      last_set[r]       = -1;
      rank_worst[r]     = -1;
      over_threshold[r] = 0;
      asserted[r]       = 0;
      rfm_received[r]   = 0;
      release_wait[r]   = 0;
      release_nck[r]    = 0;
      acts_since[r]     = abo_delay;
    end
  endfunction

  function void configure(int threshold, int rfm_needed, int abo_delay, int trfm_ns,
                          bit release_at_end);
    this.threshold      = threshold;
    this.rfm_needed     = rfm_needed;
    this.abo_delay      = abo_delay;
    this.trfm_nck       = ns_to_nck(trfm_ns);
    this.release_at_end = release_at_end;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!asserted[r]) acts_since[r] = abo_delay;
    end
  endfunction

  // Controller settings of the ALERT bounds, taken at each fall
  function void set_alert_bound(int stop_bound, bit same_bank);
    this.stop_bound = stop_bound;
    this.same_bank  = same_bank;
  endfunction

  // ===========================================================================
  // ACT
  // ===========================================================================
  function void activate(dram_cmd_t c);
    int          bank;
    int unsigned count;

    bank = bank_of(c.rank, c.bg, c.ba);
    if (c.row >= rows_per_bank) begin
      log.violation("row range", cmd_text(c), "none", $sformatf(
                    "the device has %0d rows per bank", rows_per_bank));
    end

    act_total++;
    if (c.trace_valid) act_by_domain[c.domain]++;

    if (wire_low && !waived && c.cycle > fall_cycle + ABO_WINDOW) begin
      log.violation("tABO_ACT", cmd_text(c), $sformatf("ALERT_n low since cycle %0d", fall_cycle),
                    $sformatf("%0d > %0d cycles", c.cycle - fall_cycle, ABO_WINDOW));
    end

    count = counts[bank].exists(c.row) ? counts[bank][c.row] + 1 : 1;
    counts[bank][c.row] = count;
    if (count == threshold) over_threshold[c.rank]++;
    if (count > peak) peak = count;

    acts_since[c.rank]++;
    try_assert(c.rank);
  endfunction

  function void try_assert(int rank);
    if (!asserted[rank] && acts_since[rank] >= abo_delay && over_threshold[rank] > 0) begin
      asserted[rank]     = 1;
      rfm_received[rank] = 0;
    end
  endfunction

  function void release_rank(int rank);
    asserted[rank]     = 0;
    release_wait[rank] = 0;
    acts_since[rank]   = 0;
    try_assert(rank);
  endfunction

  // ===========================================================================
  // RFMab
  // ===========================================================================
  function void refresh_management(dram_cmd_t c, int t_rfm);
    rfm_cycles.push_back(c.cycle);
    rfm_ranks.push_back(c.rank);

    for (int g = 0; g < NUM_BG; g++) begin
      for (int a = 0; a < BANKS_PER_BG; a++) begin
        mitigate(c.rank, bank_of(c.rank, g, a));
      end
    end

    // An RFMab on the bus by a + 2 was decided before the episode and only
    // moves the bound by its tRFM
    if (wire_low && !rfm_seen && c.cycle > fall_cycle + ALERT_DETECT + 2) begin
      longint limit;
      bit     checked;
      rfm_seen = 1;
      limit = subchannel_deadline(checked);
      if (!waived && !rfm_late && fall_bounded && checked && c.cycle > limit) begin
        log.violation("ALERT RFM", cmd_text(c), $sformatf("ALERT_n low since cycle %0d", fall_cycle
                      ), $sformatf("first RFMab due by cycle %0d", limit));
      end
    end

    if (rank_due[c.rank] && c.cycle > rank_fall[c.rank] + ALERT_DETECT + 2) begin
      rank_due[c.rank] = 0;
      if (!rank_waived[c.rank]) begin
        rank_checks++;
        if (int'(c.cycle - rank_fall[c.rank]) > rank_worst[c.rank]) begin
          rank_worst[c.rank] = int'(c.cycle - rank_fall[c.rank]);
        end
        if (c.cycle > rank_deadline(c.rank)) begin
          log.violation("ALERT RFM rank", cmd_text(c), $sformatf(
                        "ALERT_n low since cycle %0d", rank_fall[c.rank]), $sformatf(
                        "rank RFMab due by cycle %0d", rank_deadline(c.rank)));
        end
      end
    end

    // Recorded after the check, so that it moves only the bounds of later falls
    rfm_cycle[c.rank] = c.cycle;
    rfm_end[c.rank]   = c.cycle + nck_cycles(t_rfm);

    if (asserted[c.rank] && !release_wait[c.rank]) begin
      rfm_received[c.rank]++;
      if (rfm_received[c.rank] >= rfm_needed) begin
        if (release_at_end) begin
          release_wait[c.rank] = 1;
          release_nck[c.rank]  = c.nck + trfm_nck;
        end else begin
          release_rank(c.rank);
        end
      end
    end
  endfunction

  // Highest count first, lowest row on a tie
  function void mitigate(int rank, int bank);
    int          row;
    int          best_row;
    int unsigned best;

    best = 0;
    best_row = 0;
    if (counts[bank].first(row)) begin
      do begin
        if (counts[bank][row] > best) begin
          best     = counts[bank][row];
          best_row = row;
        end
      end while (counts[bank].next(
          row
      ));
    end
    if (best > 0) begin
      if (best >= threshold) over_threshold[rank]--;
      counts[bank].delete(best_row);
    end
  endfunction

  // ===========================================================================
  // REFab and REFsb
  // ===========================================================================
  // The REFab or REFsb in progress at the episode start (on the bus by a + 2)
  // and the unit of a forced claim held at a move the rank's bound. A refresh
  // decided at or after a is abandoned unless forced, so the first unit after
  // a + 2 is taken as the forced one: one REFab, or REFsb in bank index order
  // up to the last index. A refresh after that unit moves nothing.
  function void refresh(dram_cmd_t c, int t_rfc, int t_rp);
    longint ends;
    bit     is_refsb;
    bit     continues;
    bit     after_start;

    ends        = c.cycle + nck_cycles(t_rfc);
    is_refsb    = (c.cmd == CMD_REFSB);
    after_start = rank_due[c.rank] && c.cycle > rank_fall[c.rank] + ALERT_DETECT + 2;

    if (after_start) begin
      if (forced_next[c.rank] == UNIT_NONE) begin
        continues = !is_refsb || c.ba == 0 || last_set[c.rank] == c.ba - 1;
      end else begin
        continues = is_refsb && forced_next[c.rank] == c.ba;
      end
      if (continues) begin
        if (forced_next[c.rank] == UNIT_NONE) forced_first[c.rank] = c.cycle;
        forced_end[c.rank]  = ends + alert_step(t_rp) + FORCED_EXEMPT;
        forced_next[c.rank] = is_refsb ? c.ba + 1 : UNIT_DONE;
      end else begin
        forced_next[c.rank] = UNIT_DONE;
      end
    end

    if (is_refsb) last_set[c.rank] = c.ba;
    if (after_start && !rank_waived[c.rank]) return;
    if (is_refsb) begin
      refsb_cycle[c.rank] = c.cycle;
      refsb_end[c.rank]   = ends;
    end else begin
      refab_cycle[c.rank] = c.cycle;
      refab_end[c.rank]   = ends;
    end
  endfunction

  // Limit from the rank's own refreshes, and the cycle of the refresh that gives it
  function longint refresh_limit(int rank, output longint from);
    longint limit;
    longint start;
    limit = rank_first[rank];
    start = rank_fall[rank] + ALERT_DETECT;
    from  = -1;
    if (refab_cycle[rank] >= 0 && refab_cycle[rank] <= start + 2 &&
        refab_end[rank] + REFAB_EXEMPT > limit) begin
      limit = refab_end[rank] + REFAB_EXEMPT;
      from  = refab_cycle[rank];
    end
    if (refsb_cycle[rank] >= 0 && refsb_cycle[rank] <= start + 2 &&
        refsb_end[rank] + alert_precharge(tim) + FORCED_EXEMPT > limit) begin
      limit = refsb_end[rank] + alert_precharge(tim) + FORCED_EXEMPT;
      from  = refsb_cycle[rank];
    end
    if (forced_end[rank] > limit) begin
      limit = forced_end[rank];
      if (from < 0) from = forced_first[rank];
    end
    return limit;
  endfunction

  // A refresh in progress and a forced claim exclude each other between the
  // ranks, so for one fall only the rank whose refresh came first is extended.
  // An RFMab in progress at the episode start extends its own rank.
  function longint rank_deadline(int rank);
    longint limit;
    longint from;
    longint other_from;
    int     other;
    limit = refresh_limit(rank, from);
    other = 1 - rank;
    if (from >= 0 && rank_fall[other] == rank_fall[rank]) begin
      void'(refresh_limit(other, other_from));
      if (other_from >= 0 && other_from < from) limit = rank_first[rank];
    end
    if (rfm_cycle[rank] >= 0 && rfm_cycle[rank] <= rank_fall[rank] + ALERT_DETECT + 2 &&
        rfm_end[rank] + RFM_EXEMPT > limit) begin
      limit = rfm_end[rank] + RFM_EXEMPT;
    end
    return limit;
  endfunction

  // A refresh in progress at the episode start or a forced unit after it
  function bit refresh_applies(int rank, longint start);
    if (refab_cycle[rank] >= 0 && refab_cycle[rank] <= start + 2 && refab_end[rank] > start)
      return 1;
    if (refsb_cycle[rank] >= 0 && refsb_cycle[rank] <= start + 2 && refsb_end[rank] > start)
      return 1;
    return rank_fall[rank] == fall_cycle && forced_end[rank] >= 0;
  endfunction

  function longint subchannel_deadline(output bit checked);
    longint start;
    longint free_limit[NUM_RANKS];
    bit     in_refresh[NUM_RANKS];
    bit     in_rfm    [NUM_RANKS];
    start = fall_cycle + ALERT_DETECT;
    for (int r = 0; r < NUM_RANKS; r++) begin
      in_rfm[r]     = rfm_cycle[r] >= 0 && rfm_cycle[r] <= start + 2 && rfm_end[r] > start;
      free_limit[r] = fall_first;
      if (in_rfm[r] && rfm_end[r] + RFM_EXEMPT > fall_first) begin
        free_limit[r] = rfm_end[r] + RFM_EXEMPT;
      end
      in_refresh[r] = refresh_applies(r, start);
    end
    return alert_subchannel_limit(fall_first, free_limit, in_refresh, in_rfm, checked);
  endfunction

  // ===========================================================================
  // End of cycle
  // ===========================================================================
  function void step(longint cycle, bit in_reset);
    bit low;

    for (int r = 0; r < NUM_RANKS; r++) begin
      if (release_wait[r] && (cycle + 1) * NCK_PER_CYCLE >= release_nck[r]) release_rank(r);
    end

    low = 0;
    for (int r = 0; r < NUM_RANKS; r++) low |= asserted[r];
    if (low && !wire_low) begin
      fall_cycle   = cycle + 1;
      fall_first   = fall_cycle + alert_total(tim, stop_bound, same_bank);
      fall_bounded = alert_bound_holds(tim);
      falls++;
      if (!fall_bounded) unbounded_falls++;
      rfm_seen = 0;
      rfm_late = 0;
      waived   = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!rank_due[r] || rank_waived[r]) begin
          rank_due[r]    = 1;
          rank_waived[r] = !fall_bounded;
          rank_fall[r]   = fall_cycle;
          rank_first[r]  = fall_first;
          forced_end[r]   = -1;
          forced_first[r] = -1;
          forced_next[r]  = UNIT_NONE;
        end
      end
    end
    wire_low = low;

    // An episode that overlaps a controller reset has no bound
    if (wire_low && in_reset && !waived) begin
      waived = 1;
      waived_falls++;
    end

    if (wire_low && !rfm_seen && !rfm_late && !waived && fall_bounded) begin
      longint limit;
      bit     checked;
      limit = subchannel_deadline(checked);
      if (checked && cycle >= limit) begin
        log.violation("ALERT RFM", "no RFMab", $sformatf("ALERT_n low since cycle %0d", fall_cycle),
                      $sformatf("first RFMab due by cycle %0d", limit));
        rfm_late = 1;
      end
    end

    // Per rank, a waiver or a reset covers the fall it was given for
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!rank_due[r]) continue;
      if ((waived && rank_fall[r] == fall_cycle) || in_reset) rank_waived[r] = 1;
      if (!rank_waived[r] && cycle >= rank_deadline(r)) begin
        log.violation("ALERT RFM rank", $sformatf("no RFMab to rank %0d", r), $sformatf(
                      "ALERT_n low since cycle %0d", rank_fall[r]), $sformatf(
                      "rank RFMab due by cycle %0d", rank_deadline(r)));
        rank_waived[r] = 1;
      end
    end
  endfunction

  function int unsigned row_count(int bank, int row);
    return counts[bank].exists(row) ? counts[bank][row] : 0;
  endfunction

endclass
