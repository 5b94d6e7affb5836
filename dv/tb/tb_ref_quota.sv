// =============================================================================
// tb_ref_quota.sv : periodic quota and phase prediction
// =============================================================================

package tb_ref_quota_pkg;

  import hz_pkg::*;
  import tb_pkg::*;

  // ===========================================================================
  // Live periodic settings
  // ===========================================================================
  class tb_quota_cfg;
    longint signed live_from;
    bit            periodic;
    int unsigned   rot_len;
    int unsigned   act_cap;
    int unsigned   quota    [NUM_DOMAINS];
    int unsigned   phase    [NUM_DOMAINS];
    bit            enabled  [NUM_DOMAINS];

    function new();
      live_from = -1;
      periodic  = 0;
      rot_len   = 4;
      act_cap   = 5;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        quota[d]   = 1;
        phase[d]   = d % 4;
        enabled[d] = 1;
      end
    endfunction

    function tb_quota_cfg copy();
      tb_quota_cfg c;
      c = new();
      c.live_from = live_from;
      c.periodic  = periodic;
      c.rot_len   = rot_len;
      c.act_cap   = act_cap;
      c.quota     = quota;
      c.phase     = phase;
      c.enabled   = enabled;
      return c;
    endfunction

    // QUOTA_OVER condition of this setting
    function bit over();
      if (act_cap == 0) return 0;
      for (int p = 0; p < int'(rot_len); p++) begin
        int unsigned sum;
        sum = 0;
        for (int d = 0; d < NUM_DOMAINS; d++) if (enabled[d] && phase[d] == p) sum += quota[d];
        if (sum > act_cap) return 1;
      end
      return 0;
    endfunction
  endclass

  // ===========================================================================
  // Quota model
  // ===========================================================================
  // Each rank's periods follow the grid from ENABLE. A period takes the
  // setting that is live at its start, and its quota rules apply when
  // periodic mode was live at that start and is still live at the ACT. An
  // ACT on the bus in cycle t counts in the period that holds t + 2.
  class tb_ref_quota;
    longint signed   origin;
    longint signed   period;
    tb_quota_cfg     history   [$];
    longint signed   now;

    // Counts of the current period of each rank, and of the ACTs since the
    // rank's last RFMab
    longint signed   count_period[NUM_RANKS];
    int unsigned     pair_acts [NUM_DOMAINS] [NUM_BANKS];
    int unsigned     bank_acts [NUM_BANKS];
    bit              cap_armed [NUM_RANKS];

    // Period record: ACTs per (domain, bank, rank period)
    int unsigned     acts_of   [string];

    int unsigned     errors;
    string           messages  [$];
    int unsigned     checked;
    int unsigned     unsure;

    function new();
      tb_quota_cfg c;
      origin = -1;
      period = 682;
      c = new();
      history.push_back(c);
      errors  = 0;
      checked = 0;
      unsure  = 0;
      clear();
    endfunction

    function void error(string text);
      errors++;
      if (messages.size() < 8) messages.push_back($sformatf("cycle %0d: %s", now, text));
      if (errors <= 8) $display("[quota] cycle %0d: %s", now, text);
    endfunction

    function void clear();
      for (int r = 0; r < NUM_RANKS; r++) count_period[r] = -1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_acts[b] = 0;
        for (int d = 0; d < NUM_DOMAINS; d++) pair_acts[d][b] = 0;
      end
      for (int r = 0; r < NUM_RANKS; r++) cap_armed[r] = 0;
      acts_of.delete();
    endfunction

    // Grid of the last ENABLE, e being its first cycle
    function void start(longint signed e, longint signed p);
      origin = e;
      period = p;
      clear();
    endfunction

    function void on_reset();
      tb_quota_cfg c;
      origin = -1;
      history.delete();
      c = new();
      history.push_back(c);
      clear();
    endfunction

    // A setting that becomes live in cycle x
    function void apply(tb_quota_cfg c, longint signed x);
      tb_quota_cfg n;
      n = c.copy();
      n.live_from = x;
      history.push_back(n);
    endfunction

    function tb_quota_cfg live_at(longint signed at);
      tb_quota_cfg found;
      found = history[0];
      foreach (history[i]) if (history[i].live_from <= at) found = history[i];
      return found;
    endfunction

    // -------------------------------------------------------------------------
    // Grid
    // -------------------------------------------------------------------------
    function longint signed period_of(int rank, longint signed at);
      longint signed first;
      first = origin + ((rank == 0) ? period : period / 2);
      if (at < first) return 0;
      return (at - first) / period + 1;
    endfunction

    function longint signed start_of(int rank, longint signed k);
      if (k == 0) return origin;
      return origin + ((rank == 0) ? period : period / 2) + (k - 1) * period;
    endfunction

    // Slot cycle (RFMab on the bus) that ends period k of a rank
    function longint signed slot_after(int rank, longint signed k);
      return start_of(rank, k + 1) + 3;
    endfunction

    function string key(int domain, int bank, longint signed k);
      return $sformatf("%0d/%0d/%0d", domain, bank, k);
    endfunction

    function int unsigned acts(int domain, int bank, longint signed k);
      string name;
      name = key(domain, bank, k);
      return acts_of.exists(name) ? acts_of[name] : 0;
    endfunction

    // Rules of period k of a rank: 1 in force, 0 off, -1 not decided by the
    // specification (a setting that changes in the start cycle itself, or the
    // period that begins at ENABLE)
    function int rules(int rank, longint signed k, longint signed at, output tb_quota_cfg c);
      longint signed s;
      tb_quota_cfg now_cfg;
      s = start_of(rank, k);
      c = live_at(s - 1);
      if (k == 0) return -1;
      foreach (history[i]) if (history[i].live_from == s) return -1;
      now_cfg = live_at(at);
      if (!c.periodic || !now_cfg.periodic) return 0;
      return 1;
    endfunction

    // Phase number of period k of a rank under the rotation length L
    function int unsigned phase_number(longint signed k, int unsigned len);
      return int'(k % longint'(len));
    endfunction

    // -------------------------------------------------------------------------
    // Bus events
    // -------------------------------------------------------------------------
    function void on_act(longint signed t, int domain, int bank);
      int            rank;
      longint signed k;
      int            in_force;
      tb_quota_cfg   c;
      tb_quota_cfg   mode;
      string         name;

      now  = t;
      if (origin < 0) return;
      rank = bank >> 5;
      k    = period_of(rank, t + 2);
      if (k != count_period[rank]) begin
        for (int b = rank * BANKS_PER_RANK; b < (rank + 1) * BANKS_PER_RANK; b++) begin
          for (int d = 0; d < NUM_DOMAINS; d++) pair_acts[d][b] = 0;
        end
        count_period[rank] = k;
      end
      pair_acts[domain][bank]++;
      bank_acts[bank]++;
      name = key(domain, bank, k);
      acts_of[name] = acts(domain, bank, k) + 1;

      // Total cap between two RFMab of the rank, counted from the rank's
      // first RFMab in periodic mode
      mode = live_at(t);
      if (!mode.periodic) cap_armed[rank] = 0;
      if (cap_armed[rank] && mode.act_cap != 0 && bank_acts[bank] > mode.act_cap) begin
        error($sformatf("bank %0d has %0d ACTs since its rank's last RFMab, ACT_CAP %0d", bank,
                        bank_acts[bank], mode.act_cap));
      end

      in_force = rules(rank, k, t, c);
      if (in_force < 0) begin
        unsure++;
        return;
      end
      if (in_force == 0) return;
      checked++;
      if (c.phase[domain] != phase_number(k, c.rot_len)) begin
        error($sformatf(
              "ACT of domain %0d to bank %0d in rank %0d period %0d, phase number %0d, domain PHASE %0d",
              domain, bank, rank, k, phase_number(k, c.rot_len), c.phase[domain]));
      end
      if (pair_acts[domain][bank] > c.quota[domain]) begin
        error($sformatf("domain %0d has %0d ACTs to bank %0d in rank %0d period %0d, QUOTA %0d",
                        domain, pair_acts[domain][bank], bank, rank, k, c.quota[domain]));
      end
    endfunction

    function void on_rfm(longint signed t, int rank);
      now = t;
      for (int b = rank * BANKS_PER_RANK; b < (rank + 1) * BANKS_PER_RANK; b++) bank_acts[b] = 0;
      cap_armed[rank] = live_at(t).periodic;
    endfunction

    // -------------------------------------------------------------------------
    // Prediction
    // -------------------------------------------------------------------------
    // ACTs that a pair with a backlog of at least that many row misses gets
    // in period k: its quota in phase, none off phase
    function int unsigned allowance(int domain, int bank, longint signed k);
      tb_quota_cfg c;
      int          rank;
      rank = bank >> 5;
      if (rules(rank, k, start_of(rank, k), c) != 1) return 0;
      if (c.phase[domain] != phase_number(k, c.rot_len)) return 0;
      return c.quota[domain];
    endfunction

    // The pair is throttled by its quota in cycle at
    function bit throttled(int domain, int bank, longint signed at);
      tb_quota_cfg   c;
      int            rank;
      longint signed k;
      rank = bank >> 5;
      k    = period_of(rank, at);
      if (rules(rank, k, at, c) != 1) return 0;
      if (c.phase[domain] != phase_number(k, c.rot_len)) return 1;
      return acts(domain, bank, k) >= c.quota[domain];
    endfunction
  endclass

endpackage
