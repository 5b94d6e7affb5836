// =============================================================================
// tb_ref_quota_grid.sv : periodic quota prediction of the reference model
// =============================================================================

package tb_ref_quota_grid_pkg;

  import hz_pkg::*;

  // Quota state of periodic mode, predicted from each domain's own ACTs and
  // the RFM grid alone. A rank's RFM periods are counted from its scheduled
  // RFMab slots: the ACTs after slot k and up to slot k + 1 belong to period
  // k + 1, and the ACTs before the first slot to period 0. The counts of a
  // rank's banks start again at each of its slots. By default the period
  // number of phase 0 is taken from the first ACT seen and must then hold for
  // every domain. With spec_offset set, phase 0 is period 0 as interface
  // section 6.7 gives it, and stays so across changes of the rotation length.
  class tb_ref_quota;
    longint signed   origin;
    longint signed   period;
    int unsigned     rot_len;
    int unsigned     act_cap;
    int unsigned     quiet;
    int unsigned     quota      [NUM_DOMAINS];
    int unsigned     phase      [NUM_DOMAINS];
    int unsigned     quota_next [NUM_DOMAINS];
    int unsigned     phase_next [NUM_DOMAINS];
    int unsigned     rot_next;
    longint signed   change_at;
    bit              periodic;
    bit              periodic_next;
    longint signed   mode_at;

    int unsigned     quota_prev [NUM_DOMAINS];
    int unsigned     phase_prev [NUM_DOMAINS];
    int unsigned     rot_prev;
    bit              periodic_prev;
    bit              spec_offset;
    longint signed   loose_low  [NUM_RANKS];
    longint signed   loose_high [NUM_RANKS];
    longint signed   cur_index  [NUM_RANKS];
    int unsigned     counts     [NUM_DOMAINS] [NUM_BANKS];
    int unsigned     totals     [NUM_BANKS];
    int              offset;
    longint unsigned acts_checked;
    int unsigned     errors;
    string           messages   [$];
    longint signed   now;

    function new();
      origin = -1;
      period = 682;
      rot_len = PRD_ROT_RESET;
      act_cap = 5;
      quiet = 32;
      offset = -1;
      acts_checked = 0;
      errors = 0;
      periodic = 0;
      periodic_next = 0;
      mode_at = -1;
      change_at = -1;
      rot_next = PRD_ROT_RESET;
      rot_prev = PRD_ROT_RESET;
      periodic_prev = 0;
      spec_offset = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        quota[d] = 1;
        phase[d] = d % PRD_ROT_RESET;
        quota_next[d] = quota[d];
        quota_prev[d] = quota[d];
        phase_prev[d] = phase[d];
        phase_next[d] = phase[d];
      end
      restart(-1);
    endfunction

    function void error(string text);
      errors++;
      if (messages.size() < 16) messages.push_back($sformatf("cycle %0d: %s", now, text));
      if (errors <= 16) $display("[quota] cycle %0d: %s", now, text);
    endfunction

    // Grid origin: the first cycle with ENABLE = 1
    function void restart(longint signed first_cycle);
      origin = first_cycle;
      for (int r = 0; r < NUM_RANKS; r++) begin
        cur_index[r] = 0;
        loose_low[r] = -1;
        loose_high[r] = -1;
      end
      clear_rank(0);
      clear_rank(1);
    endfunction

    local function void clear_rank(int rank);
      for (int b = rank * BANKS_PER_RANK; b < (rank + 1) * BANKS_PER_RANK; b++) begin
        totals[b] = 0;
        for (int d = 0; d < NUM_DOMAINS; d++) counts[d][b] = 0;
      end
    endfunction

    // Settings written to the shadow set take effect at the apply cycle
    function void set_domain(int domain, int unsigned new_quota, int unsigned new_phase);
      quota_next[domain] = (new_quota == 0) ? 1 : new_quota;
      phase_next[domain] = new_phase;
    endfunction

    function void use_spec_offset();
      spec_offset = 1;
      offset = 0;
    endfunction

    function void set_rot_len(int unsigned value);
      rot_next = (value == 0) ? 1 : (value > 8) ? 8 : value;
    endfunction

    // Takes a change whose apply cycle has passed, so that the settings of a
    // later apply cannot overwrite it before an ACT has taken it
    function void settle(longint signed at);
      take_changes(at);
    endfunction

    function void apply(longint signed at, bit periodic_mode);
      change_at = at;
      periodic_next = periodic_mode;
    endfunction

    // Cycle of scheduled RFMab k of a rank
    function longint signed slot(int rank, longint signed k);
      return origin + ((rank == 0) ? period : period / 2) + 3 + k * period;
    endfunction

    function longint signed index_of(int rank, longint signed at);
      if (at < slot(rank, 0)) return 0;
      return (at - slot(rank, 0)) / period + 1;
    endfunction

    // Phase of a period, once the offset is known
    function int phase_of(int rank, longint signed index);
      if (offset < 0) return -1;
      return int'((index + longint'(offset)) % longint'(rot_len));
    endfunction

    // Whether a domain may still activate a bank in the cycle, by its own
    // count and the grid
    function bit allows(int domain, int bank, longint signed at);
      int rank;
      rank = bank / BANKS_PER_RANK;
      if (!periodic) return 1;
      if (offset >= 0 && phase_of(rank, index_of(rank, at)) != int'(phase[domain])) return 0;
      if (index_of(rank, at) != cur_index[rank]) return 1;
      return counts[domain][bank] < quota[domain];
    endfunction

    // The period that holds a change is judged against the larger of the old
    // and new quota, and an ACT in it may follow the old or the new phase. After
    // a switch into periodic mode the counts may hold demand-mode ACTs until the
    // first slot whose quiet window starts after the switch, so those periods
    // are not judged by quota or phase.
    local function void take_changes(longint signed at);
      bit early;
      if (change_at < 0 || at < change_at) return;
      for (int r = 0; r < NUM_RANKS; r++) begin
        loose_low[r] = index_of(r, change_at);
        loose_high[r] = index_of(r, change_at + quiet);
      end
      // An apply before enable is in force from the first cycle, so it has no
      // period that the old settings may still govern
      early = (origin >= 0 && change_at < origin);
      periodic_prev = early ? periodic_next : periodic;
      rot_prev = early ? rot_next : rot_len;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        phase_prev[d] = early ? phase_next[d] : phase[d];
        quota_prev[d] = (periodic_next && !periodic) ? 255 : quota[d];
        quota[d] = quota_next[d];
        phase[d] = phase_next[d];
      end
      if (rot_next != rot_len && !spec_offset) offset = -1;
      rot_len = rot_next;
      periodic = periodic_next;
      change_at = -1;
    endfunction

    // One ACT on the bus, with the domain of its trace field
    function void on_act(longint signed at, int domain, int bank);
      int            rank;
      longint signed index;
      now = at;
      take_changes(at);
      if (origin < 0) return;
      rank  = bank / BANKS_PER_RANK;
      index = index_of(rank, at);
      if (index != cur_index[rank]) begin
        clear_rank(rank);
        cur_index[rank] = index;
      end
      counts[domain][bank]++;
      totals[bank]++;
      if (!periodic) return;
      acts_checked++;
      if (offset < 0) begin
        offset = int'((longint'(phase[domain]) - index % longint'(rot_len) + longint'(rot_len)) %
                      longint'(rot_len));
        $display("[quota] cycle %0d: rank %0d period %0d taken as phase %0d from domain %0d",
                 at, rank, index, phase[domain], domain);
      end
      if (phase_of(rank, index) != int'(phase[domain]) &&
          !(index >= loose_low[rank] && index <= loose_high[rank] &&
            (!periodic_prev ||
             int'((index + longint'(offset)) % longint'(rot_prev)) == int'(phase_prev[domain])))) begin
        error($sformatf("ACT of domain %0d (phase %0d) to bank %0d in rank %0d period %0d, which is phase %0d",
                        domain, phase[domain], bank, rank, index, phase_of(rank, index)));
      end
      if (counts[domain][bank] > quota[domain] &&
          !(index >= loose_low[rank] && index <= loose_high[rank] &&
            counts[domain][bank] <= quota_prev[domain])) begin
        error($sformatf("ACT %0d of domain %0d to bank %0d in rank %0d period %0d, quota %0d",
                        counts[domain][bank], domain, bank, rank, index, quota[domain]));
      end
      if (act_cap != 0 && totals[bank] > act_cap &&
          !(index >= loose_low[rank] && index <= loose_high[rank])) begin
        error($sformatf("ACT %0d to bank %0d in rank %0d period %0d, cap %0d", totals[bank], bank,
                        rank, index, act_cap));
      end
    endfunction
  endclass

endpackage
