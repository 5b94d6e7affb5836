// =============================================================================
// tb_ref_model.sv : transaction-level reference model of the AXI port
// =============================================================================

package tb_ref_pkg;

  import hz_pkg::*;
  import tb_pkg::*;

  // ===========================================================================
  // Records
  // ===========================================================================
  // Versions of one 64-byte block in W order; version 0 is the initial
  // pattern. A byte that is clear in known may hold any value.
  class tb_block_hist;
    data_t       data      [$];
    strb_t       known     [$];
    int unsigned committed;

    function new(block_t block);
      data.push_back(init_pattern(block));
      known.push_back('1);
      committed = 0;
    endfunction

    function int unsigned latest();
      return data.size() - 1;
    endfunction
  endclass

  class tb_read_rec;
    tb_axi_burst         burst;
    logic          [3:0] resp_set;
    int unsigned         next;
    block_t              block    [];
    strb_t               lanes    [];
    int unsigned         low      [];
    longint signed       ar_cycle;
  endclass

  class tb_write_rec;
    tb_axi_burst         burst;
    logic          [3:0] resp_set;
    int unsigned         received;
    block_t              block       [];
    int                  version     [];
    longint signed       wlast_cycle;
    bit                  stream;
  endclass

  // Counter prediction. A bus event in cycle c is counted in cycle c + lag.
  // A read whose setup phase is in cycle p returns the events counted up to
  // p - 1, and a clear whose access phase is in cycle a drops the events
  // counted up to a.
  localparam int COUNT_KEEP = 64;

  class tb_count;
    longint unsigned total;
    longint signed   ev_cycle [$];
    longint unsigned ev_amount[$];
    longint signed   cleared;
    int              lag;

    function new(int lag = 0);
      this.lag = lag;
      clear_all();
    endfunction

    function void clear_all();
      total   = 0;
      cleared = -1;
      ev_cycle.delete();
      ev_amount.delete();
    endfunction

    // Event of bus cycle at, which may lie a few cycles before now
    function void add(longint signed now, longint signed at, longint unsigned amount = 1);
      if (at + lag <= cleared) return;
      total += amount;
      ev_cycle.push_back(at + lag);
      ev_amount.push_back(amount);
      while (ev_cycle.size() != 0 && ev_cycle[0] < now - COUNT_KEEP) begin
        void'(ev_cycle.pop_front());
        void'(ev_amount.pop_front());
      end
    endfunction

    function void clear(longint signed at);
      longint signed   kept_cycle [$];
      longint unsigned kept_amount[$];
      total = 0;
      foreach (ev_cycle[i]) begin
        if (ev_cycle[i] > at) begin
          total += ev_amount[i];
          kept_cycle.push_back(ev_cycle[i]);
          kept_amount.push_back(ev_amount[i]);
        end
      end
      ev_cycle  = kept_cycle;
      ev_amount = kept_amount;
      cleared   = at;
    endfunction

    // Takes back an event of bus cycle at that was counted in the wrong class
    function void remove(longint signed at, longint unsigned amount = 1);
      if (at + lag <= cleared) return;
      total -= amount;
      foreach (ev_cycle[i]) begin
        if (ev_cycle[i] == at + lag && ev_amount[i] == amount) begin
          ev_cycle.delete(i);
          ev_amount.delete(i);
          return;
        end
      end
    endfunction

    // Value of a read whose setup phase is in cycle at
    function longint unsigned value(longint signed at);
      longint unsigned later;
      later = 0;
      foreach (ev_cycle[i]) if (ev_cycle[i] >= at) later += ev_amount[i];
      return total - later;
    endfunction
  endclass

  // One ABO episode or periodic hold, on the timeline of the specification
  class tb_episode;
    longint signed fall;
    longint signed start;
    bit            periodic;
    bit            follow;
    tb_episode     previous;
    int            charged;
    logic [15:0]   window;
    longint signed drain;
    int unsigned   requested;
    int unsigned   seen;
    int unsigned   rank_seen  [NUM_RANKS];
    longint signed rank_first [NUM_RANKS];
    bit            rank_late  [NUM_RANKS];
    longint signed last_rfm;
    int unsigned   rfms;
    longint signed stall_first;
    longint signed stall_last;
    longint signed finish;
    longint signed demand_from;
    longint signed converted;
    bit            open;
    string         detail;
  endclass

  // ===========================================================================
  // Heavy-hitter attribution tracker
  // ===========================================================================
  // Two entries of row, count and owner per bank, Misra-Gries on every ACT.
  // A miss with both entries in use lowers both counts by one, and an entry
  // at zero is free. The rank's running maximum follows every increment and
  // is cleared, with the top entry of each bank, by the rank's RFMab.
  localparam int HH_ENTRIES = 2;

  class tb_heavy_hitter;
    int unsigned   row      [NUM_BANKS] [HH_ENTRIES];
    int unsigned   count    [NUM_BANKS] [HH_ENTRIES];
    int            owner    [NUM_BANKS] [HH_ENTRIES];
    int unsigned   max_count[NUM_RANKS];
    int            max_owner[NUM_RANKS];
    longint signed max_cycle[NUM_RANKS];

    function new();
      clear();
    endfunction

    function void clear();
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int e = 0; e < HH_ENTRIES; e++) begin
          row[b][e]   = 0;
          count[b][e] = 0;
          owner[b][e] = -1;
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        max_count[r] = 0;
        max_owner[r] = -1;
        max_cycle[r] = -1;
      end
    endfunction

    function void act(int bank, int unsigned act_row, int domain, longint signed now);
      int hit;
      int free;
      hit  = -1;
      free = -1;
      for (int e = 0; e < HH_ENTRIES; e++) begin
        if (count[bank][e] != 0 && row[bank][e] == act_row) hit = e;
        if (count[bank][e] == 0 && free < 0) free = e;
      end
      if (hit < 0 && free >= 0) begin
        hit             = free;
        row[bank][hit]  = act_row;
        count[bank][hit] = 0;
      end
      if (hit < 0) begin
        for (int e = 0; e < HH_ENTRIES; e++) count[bank][e]--;
        return;
      end
      count[bank][hit]++;
      owner[bank][hit] = domain;
      raise(bank / BANKS_PER_RANK, count[bank][hit], domain, now);
    endfunction

    // A tie goes to the newer increment
    local function void raise(int rank, int unsigned value, int domain, longint signed now);
      if (value < max_count[rank]) return;
      max_count[rank] = value;
      max_owner[rank] = domain;
      max_cycle[rank] = now;
    endfunction

    // The top entry is the higher count, entry 0 on a tie
    function void rfm(int rank);
      for (int b = rank * BANKS_PER_RANK; b < (rank + 1) * BANKS_PER_RANK; b++) begin
        int top;
        top = (count[b][1] > count[b][0]) ? 1 : 0;
        count[b][top] = 0;
        owner[b][top] = -1;
      end
      max_count[rank] = 0;
      max_owner[rank] = -1;
      max_cycle[rank] = -1;
    endfunction

    // Larger of the two running maxima, the newer on a tie; -1 with none
    function int charged();
      int pick;
      pick = (max_count[1] > max_count[0] ||
              (max_count[1] == max_count[0] && max_cycle[1] > max_cycle[0])) ? 1 : 0;
      return (max_count[pick] == 0) ? -1 : max_owner[pick];
    endfunction
  endclass

  // ===========================================================================
  // Model
  // ===========================================================================
  class tb_ref_model;
    bit              domain_enabled[NUM_DOMAINS];
    tb_block_hist    mem           [    block_t];
    tb_read_rec      rd_chain      [    NUM_IDS] [$];
    tb_write_rec     b_chain       [    NUM_IDS] [$];
    tb_write_rec     w_wait        [          $];
    tb_write_rec     b_order       [          $];
    data_t           early_data    [          $];
    strb_t           early_strb    [          $];
    logic            early_last    [          $];
    longint signed   now;

    // Results
    int unsigned     errors;
    string           messages      [          $];
    longint unsigned reads_done;
    longint unsigned writes_done;
    longint unsigned read_beats;
    longint unsigned write_beats;
    longint unsigned error_beats;
    longint unsigned stale_reads;

    // Command trace counts
    longint unsigned act_count     [NUM_DOMAINS];
    longint unsigned bytes_served  [NUM_DOMAINS];
    longint unsigned rd_cols;
    longint unsigned wr_cols;

    // Register counters, reset with the controller and cleared by writes
    tb_count         cnt_act       [NUM_DOMAINS];
    tb_count         cnt_bytes     [NUM_DOMAINS];
    tb_count         cnt_ref;
    tb_count         cnt_prd_rfm;
    tb_count         cnt_episode;
    tb_count         cnt_rfm       [NUM_DOMAINS];
    tb_count         cnt_alert     [NUM_DOMAINS];
    tb_episode       episodes      [$];
    tb_episode       episode_cur;
    longint signed   cleared_at    [NUM_DOMAINS + 1] [5];

    // Live settings the counters and checks depend on
    bit              periodic;
    bit              rfm_class_unsure;
    int unsigned     rfc_cycles;
    bit              mode_live;
    bit              mode_before;
    longint signed   mode_from;
    bit              mode_pending;
    bit              mode_pending_value;
    longint signed   mode_pending_at;
    int unsigned     stop_bound;
    int unsigned     abo_settle;
    int unsigned     rfm_cycles;
    int unsigned     rfm_count;
    int unsigned     budget        [NUM_DOMAINS];
    int unsigned     budget_next   [NUM_DOMAINS];
    longint signed   budget_switch;
    longint signed   grid_start;
    longint unsigned grid_period;

    // Requests accepted at the port and not yet served, per domain, bank and row
    int unsigned     rd_pending    [pending_key_t];
    int unsigned     wr_pending    [pending_key_t];
    logic [ROW_W-1:0] open_row     [NUM_BANKS];
    bit              bank_open     [NUM_BANKS];
    bit              attribution_check;
    longint unsigned attribution_acts;

    // Activations per domain and bank in the current interval
    int unsigned     interval_acts [NUM_DOMAINS] [NUM_BANKS];
    longint signed   interval_index;
    int unsigned     budget_hits;
    int unsigned     wr_cap        [NUM_DOMAINS];
    bit              stream_open   [NUM_DOMAINS];
    bit              stream_seen   [NUM_DOMAINS];
    // Write entries of long bursts per domain, bank and row, at most the
    // pending writes there, the cycle of each domain's last stream WLAST, and
    // the ACTs over a budget that the stream exemption allowed
    int unsigned     stream_pending[pending_key_t];
    longint signed   stream_wlast  [NUM_DOMAINS];
    longint unsigned stream_acts;

    // Recent activations, newest last, for the attribution window
    longint signed   act_hist_cycle[$];
    int unsigned     act_hist_dom  [$];
    int unsigned     act_hist_bank [$];
    bit              alert_low     [longint signed];

    // Heavy-hitter charge, and its value at the end of each recent cycle
    tb_heavy_hitter  heavy;
    int              heavy_at      [longint signed];

    // Recent RFMabs, each with the demand episode that counted it
    longint signed   rfm_log_cycle  [$];
    tb_episode       rfm_log_episode[$];
    int              rfm_log_rank   [$];

    // Two newest REFab per rank, for the RFM bound after a switch
    longint signed   refab_cycle    [NUM_RANKS] [2];

    function new();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        domain_enabled[d] = 1;
        act_count[d] = 0;
        bytes_served[d] = 0;
      end
      errors = 0;
      reads_done = 0;
      writes_done = 0;
      read_beats = 0;
      write_beats = 0;
      error_beats = 0;
      stale_reads = 0;
      rd_cols = 0;
      wr_cols = 0;
      now = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        cnt_act[d]   = new(0);
        cnt_bytes[d] = new(0);
        cnt_rfm[d]   = new(1);
        cnt_alert[d] = new(1);
        budget[d]    = 0;
        budget_next[d] = 0;
        stream_open[d] = 0;
        stream_wlast[d] = -1000;
        wr_cap[d] = DOM_CFG_RESET.wr_cap;
      end
      cnt_ref = new(0);
      cnt_prd_rfm = new(1);
      cnt_episode = new(0);
      periodic = 0;
      rfm_class_unsure = 0;
      stop_bound = 16;
      abo_settle = 8;
      rfm_cycles = (980 + 7) / 8;
      rfc_cycles = (int'(TIMING_RESET.t_rfc1) + 7) / 8;
      rfm_count = 1;
      budget_switch = -1;
      grid_start = -1;
      grid_period = 1365;
      attribution_check = 1;
      attribution_acts = 0;
      budget_hits = 0;
      stream_acts = 0;
      episode_cur = null;
      heavy = new();
      clear_controller_state();
    endfunction

    // State that a controller reset clears
    local function void clear_controller_state();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        cnt_act[d].clear_all();
        cnt_bytes[d].clear_all();
        cnt_rfm[d].clear_all();
        cnt_alert[d].clear_all();
        for (int b = 0; b < NUM_BANKS; b++) interval_acts[d][b] = 0;
        stream_seen[d] = 0;
      end
      for (int d = 0; d <= NUM_DOMAINS; d++) for (int k = 0; k < 5; k++) cleared_at[d][k] = now;
      cnt_ref.clear_all();
      cnt_prd_rfm.clear_all();
      cnt_episode.clear_all();
      episodes.delete();
      episode_cur = null;
      rd_pending.delete();
      wr_pending.delete();
      stream_pending.delete();
      for (int b = 0; b < NUM_BANKS; b++) bank_open[b] = 0;
      act_hist_cycle.delete();
      act_hist_dom.delete();
      act_hist_bank.delete();
      interval_index = -1;
      grid_start = -1;
      alert_low.delete();
      if (heavy != null) heavy.clear();
      heavy_at.delete();
      rfm_log_cycle.delete();
      rfm_log_episode.delete();
      rfm_log_rank.delete();
      for (int r = 0; r < NUM_RANKS; r++) refab_cycle[r] = '{-1, -1};
      mode_live    = periodic;
      mode_before  = periodic;
      mode_from    = 0;
      mode_pending = 0;
    endfunction

    function void error(string text);
      errors++;
      if (messages.size() < 16) messages.push_back($sformatf("cycle %0d: %s", now, text));
      if (errors <= 16) $display("[model] cycle %0d: %s", now, text);
    endfunction

    function int unsigned outstanding();
      int unsigned count;
      count = w_wait.size() + early_data.size();
      for (int i = 0; i < NUM_IDS; i++) count += rd_chain[i].size() + b_chain[i].size();
      return count;
    endfunction

    local function tb_block_hist hist(block_t block);
      if (!mem.exists(block)) mem[block] = new(block);
      return mem[block];
    endfunction

    // -------------------------------------------------------------------------
    // Write address and data
    // -------------------------------------------------------------------------
    function void on_aw(tb_axi_burst b);
      tb_write_rec rec;
      rec = new();
      rec.burst = b;
      rec.resp_set = burst_resp(b.addr, b.len, b.size, b.burst, domain_enabled[b.domain]);
      rec.received = 0;
      rec.block = new[b.beats()];
      rec.version = new[b.beats()];
      rec.wlast_cycle = -1;
      rec.stream = (b.beats() > wr_cap[b.domain]) || (b.beats() > WQ_DEPTH);
      if (rec.resp_set == RESP_SET_OKAY && rec.stream) begin
        stream_open[b.domain] = 1;
        stream_seen[b.domain] = 1;
      end
      w_wait.push_back(rec);
      b_chain[b.id].push_back(rec);
      b_order.push_back(rec);
      while ((early_data.size() != 0) && (w_wait.size() != 0)) begin
        take_beat(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front());
      end
    endfunction

    function void on_w(data_t data, strb_t strb, logic last);
      if (w_wait.size() == 0) begin
        early_data.push_back(data);
        early_strb.push_back(strb);
        early_last.push_back(last);
        return;
      end
      take_beat(data, strb, last);
    endfunction

    local function void take_beat(data_t data, strb_t strb, logic last);
      tb_write_rec rec;
      tb_axi_burst b;
      int unsigned n;
      rec = w_wait[0];
      b   = rec.burst;
      n   = rec.received;
      if (last != (n == b.beats() - 1)) begin
        error($sformatf("WLAST %0d on beat %0d of %s", last, n, b.describe()));
      end
      rec.block[n]   = block_of(beat_addr(b.addr, b.len, b.size, b.burst, n));
      rec.version[n] = -1;
      if (rec.resp_set == RESP_SET_OKAY) begin
        tb_block_hist h;
        strb_t lanes;
        strb_t write_mask;
        data_t wide;
        lanes = beat_lanes(b.addr, b.len, b.size, b.burst, n);
        write_mask = strb & lanes;
        wide = byte_mask(write_mask);
        h = hist(rec.block[n]);
        wr_pending[pending_key(b.domain, rec.block[n])]++;
        if (rec.stream) stream_pending[pending_key(b.domain, rec.block[n])]++;
        h.data.push_back((h.data[h.latest()] & ~wide) | (data & wide));
        h.known.push_back(h.known[h.latest()] | write_mask);
        rec.version[n] = h.latest();
      end
      write_beats++;
      rec.received++;
      if (rec.received == b.beats()) begin
        if (rec.stream) begin
          stream_open[b.domain]  = 0;
          stream_wlast[b.domain] = now;
        end
        rec.wlast_cycle = now;
        void'(w_wait.pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Read address
    // -------------------------------------------------------------------------
    function void on_ar(tb_axi_burst b);
      tb_read_rec rec;
      rec = new();
      rec.burst = b;
      rec.resp_set = burst_resp(b.addr, b.len, b.size, b.burst, domain_enabled[b.domain]);
      rec.next = 0;
      rec.ar_cycle = now;
      rec.block = new[b.beats()];
      rec.lanes = new[b.beats()];
      rec.low = new[b.beats()];
      for (int unsigned n = 0; n < b.beats(); n++) begin
        rec.block[n] = block_of(beat_addr(b.addr, b.len, b.size, b.burst, n));
        rec.lanes[n] = beat_lanes(b.addr, b.len, b.size, b.burst, n);
        rec.low[n]   = mem.exists(rec.block[n]) ? mem[rec.block[n]].committed : 0;
        if (rec.resp_set == RESP_SET_OKAY) rd_pending[pending_key(b.domain, rec.block[n])]++;
      end
      rd_chain[b.id].push_back(rec);
    endfunction

    // -------------------------------------------------------------------------
    // Write response
    // -------------------------------------------------------------------------
    function void on_b(id_t id, logic [1:0] resp);
      tb_write_rec rec;
      if (b_chain[id].size() == 0) begin
        error($sformatf("B id=%0d with no write outstanding on that ID", id));
        return;
      end
      rec = b_chain[id].pop_front();
      if (b_order[0] != rec) begin
        error($sformatf(
              "B of %s ahead of the older AW %s", rec.burst.describe(), b_order[0].burst.describe()
              ));
        foreach (b_order[i]) begin
          if (b_order[i] == rec) begin
            b_order.delete(i);
            break;
          end
        end
      end else begin
        void'(b_order.pop_front());
      end
      if (rec.received != rec.burst.beats()) begin
        error($sformatf(
              "B before the last W beat (%0d of %0d): %s",
              rec.received,
              rec.burst.beats(),
              rec.burst.describe()
              ));
      end else if (rec.wlast_cycle >= now) begin
        error($sformatf("B in the cycle of its WLAST: %s", rec.burst.describe()));
      end
      if (!rec.resp_set[resp]) begin
        error($sformatf(
              "BRESP of %s: expected %s, seen %s",
              rec.burst.describe(),
              resp_set_name(
                  rec.resp_set
              ),
              resp_name(
                  resp
              )
              ));
      end
      for (int unsigned n = 0; n < rec.received; n++) begin
        if (rec.version[n] >= 0) begin
          tb_block_hist h;
          h = mem[rec.block[n]];
          if (h.committed < rec.version[n]) h.committed = rec.version[n];
        end
      end
      writes_done++;
    endfunction

    // -------------------------------------------------------------------------
    // Read data
    // -------------------------------------------------------------------------
    function void on_r(id_t id, data_t data, logic [1:0] resp, logic last);
      tb_read_rec  rec;
      tb_axi_burst b;
      int unsigned n;
      if (rd_chain[id].size() == 0) begin
        error($sformatf("R id=%0d with no read outstanding on that ID", id));
        return;
      end
      rec = rd_chain[id][0];
      b   = rec.burst;
      n   = rec.next;
      read_beats++;
      if (!rec.resp_set[resp]) begin
        error($sformatf(
              "RRESP of beat %0d of %s: expected %s, seen %s",
              n,
              b.describe(),
              resp_set_name(
                  rec.resp_set
              ),
              resp_name(
                  resp
              )
              ));
      end
      if (last != (n == b.beats() - 1)) begin
        error($sformatf("RLAST %0d on beat %0d of %s", last, n, b.describe()));
      end
      if (!rec.resp_set[RESP_OKAY]) begin
        error_beats++;
        if (data != '0) error($sformatf("error beat %0d of %s has data %h", n, b.describe(), data));
      end else begin
        check_data(rec, n, data);
      end
      rec.next++;
      if ((rec.next == b.beats()) || last) begin
        void'(rd_chain[id].pop_front());
        reads_done++;
      end
    endfunction

    local function void check_data(tb_read_rec rec, int unsigned n, data_t data);
      tb_block_hist h;
      data_t expected;
      data_t wide;
      if (!mem.exists(rec.block[n])) begin
        expected = init_pattern(rec.block[n]);
        wide = byte_mask(rec.lanes[n]);
        if (((data ^ expected) & wide) != '0) report_data(rec, n, data, expected, wide, 0, 0);
        return;
      end
      h = mem[rec.block[n]];
      for (int v = h.latest(); v >= int'(rec.low[n]); v--) begin
        wide = byte_mask(rec.lanes[n] & h.known[v]);
        if (((data ^ h.data[v]) & wide) == '0) begin
          if (v != h.latest()) stale_reads++;
          return;
        end
      end
      report_data(rec, n, data, h.data[h.latest()], byte_mask(rec.lanes[n] & h.known[h.latest()]),
                  rec.low[n], h.latest());
    endfunction

    local function void report_data(tb_read_rec rec, int unsigned n, data_t seen, data_t expected,
                                    data_t wide, int unsigned low, int unsigned high);
      int first;
      first = -1;
      for (int i = 0; i < AXI_STRB_W; i++) begin
        if ((first < 0) && (((seen[i*8+:8] ^ expected[i*8+:8]) & wide[i*8+:8]) != 0)) first = i;
      end
      error($sformatf(
            {
              "RDATA beat %0d of %s block %h (legal versions %0d..%0d): byte %0d ",
              "expected %h, seen %h; word0 expected %h seen %h"
            },
            n,
            rec.burst.describe(),
            rec.block[n],
            low,
            high,
            first,
            expected[first*8+:8],
            seen[first*8+:8],
            expected[63:0],
            seen[63:0]
            ));
    endfunction

    // -------------------------------------------------------------------------
    // Command trace
    // -------------------------------------------------------------------------
    function pending_key_t pending_key(domain_t domain, block_t block);
      return {domain, block_bank(block), block[BG_W+COL_BURST_W+BA_W+1 +: ROW_W]};
    endfunction

    static function bank_idx_t block_bank(block_t block);
      return {block[BG_W+COL_BURST_W+BA_W], block[BG_W-1:0], block[BG_W+COL_BURST_W +: BA_W]};
    endfunction

    function void on_cmd(cmd_e cmd, logic trace_valid, domain_t domain);
      if (is_read_cmd(cmd)) rd_cols++;
      if (is_write_cmd(cmd)) wr_cols++;
      if (!trace_valid) return;
      if (cmd == CMD_ACT) act_count[domain]++;
      if (is_col_cmd(cmd)) bytes_served[domain] += BLOCK_BYTES;
    endfunction

    // Full view of one slot, for counters and attribution
    function void on_bus(cmd_e cmd, logic trace_valid, domain_t domain, logic [RANK_W-1:0] rank,
                         logic [BG_W-1:0] bg, logic [BA_W-1:0] ba, logic [ROW_W-1:0] row);
      bank_idx_t bank;
      bank = {rank, bg, ba};
      case (cmd)
        CMD_ACT: begin
          check_act_stop(bank);
          if (trace_valid) begin
            cnt_act[domain].add(now, now);
            check_act(domain, bank, row);
            count_budget(domain, bank, row);
            heavy.act(bank, row, domain, now);
            act_hist_cycle.push_back(now);
            act_hist_dom.push_back(domain);
            act_hist_bank.push_back(bank);
            // The window needs the eight newest, and a few more cover a start
            // that the model places in the past
            while (act_hist_cycle.size() > 16) begin
              void'(act_hist_cycle.pop_front());
              void'(act_hist_dom.pop_front());
              void'(act_hist_bank.pop_front());
            end
          end
          bank_open[bank] = 1;
          open_row[bank]  = row;
        end
        CMD_PRE: begin
          if (trace_valid) check_pre(domain, bank);
          bank_open[bank] = 0;
        end
        CMD_PREA: for (int b = 0; b < BANKS_PER_RANK; b++) bank_open[{rank, 5'(b)}] = 0;
        CMD_PRESB: for (int g = 0; g < NUM_BG; g++) bank_open[{rank, 3'(g), ba}] = 0;
        CMD_REFAB, CMD_REFSB: begin
          cnt_ref.add(now, now);
          if (cmd == CMD_REFAB) refab_cycle[rank] = '{refab_cycle[rank][1], now};
        end
        CMD_RFMAB: on_rfm(rank);
        default: ;
      endcase
      if (is_col_cmd(cmd)) begin
        if (trace_valid) begin
          cnt_bytes[domain].add(now, now, BLOCK_BYTES);
          serve_column(cmd, domain, bank);
        end
        if (cmd == CMD_RDA || cmd == CMD_WRA) bank_open[bank] = 0;
      end
    endfunction

    local function void serve_column(cmd_e cmd, domain_t domain, bank_idx_t bank);
      pending_key_t key;
      if (!bank_open[bank]) return;
      key = {domain, bank, open_row[bank]};
      if (is_read_cmd(cmd)) begin
        if (rd_pending.exists(key) && rd_pending[key] != 0) rd_pending[key]--;
        else if (attribution_check) error($sformatf(
            "%s to bank %0d row %h charged to domain %0d, which has no read outstanding there",
            cmd.name(), bank, open_row[bank], domain));
      end else begin
        if (wr_pending.exists(key) && wr_pending[key] != 0) wr_pending[key]--;
        else if (attribution_check) error($sformatf(
            "%s to bank %0d row %h charged to domain %0d, which has no write outstanding there",
            cmd.name(), bank, open_row[bank], domain));
        if (stream_pending.exists(key) && wr_pending.exists(key) &&
            stream_pending[key] > wr_pending[key])
          stream_pending[key] = wr_pending[key];
      end
    endfunction

    // An ACT serves a request of its trace domain to that bank and row
    local function void check_act(domain_t domain, bank_idx_t bank, logic [ROW_W-1:0] row);
      pending_key_t key;
      key = {domain, bank, row};
      attribution_acts++;
      if (!attribution_check) return;
      if ((rd_pending.exists(key) && rd_pending[key] != 0) ||
          (wr_pending.exists(key) && wr_pending[key] != 0))
        return;
      error($sformatf("ACT to bank %0d row %h charged to domain %0d, which has no request there",
                      bank, row, domain));
    endfunction

    // A PRE serves a request of its trace domain to that bank
    local function void check_pre(domain_t domain, bank_idx_t bank);
      if (!attribution_check) return;
      foreach (rd_pending[key]) begin
        if (key.domain == domain && key.bank == bank && rd_pending[key] != 0) return;
      end
      foreach (wr_pending[key]) begin
        if (key.domain == domain && key.bank == bank && wr_pending[key] != 0) return;
      end
      error($sformatf("PRE to bank %0d charged to domain %0d, which has no request to that bank",
                      bank, domain));
    endfunction

    // -------------------------------------------------------------------------
    // Interval grid and activation budgets
    // -------------------------------------------------------------------------
    // ACTs within BOUNDARY_SLACK cycles of a boundary are left out, because
    // the grid is only known to that precision from the ports.
    localparam int BOUNDARY_SLACK = 3;
    // Bus cycles after a stream's WLAST in which an ACT decided under its
    // exemption can still reach the bus
    localparam int STREAM_EXEMPT_SLACK = 6;

    function void start_grid(longint signed enable_cycle, longint unsigned period);
      grid_start = enable_cycle;
      grid_period = period;
      interval_index = -1;
    endfunction

    function longint signed boundary_after(longint signed at);
      longint signed k;
      if (grid_start < 0) return -1;
      k = (at - grid_start) / longint'(grid_period) + 1;
      return grid_start + k * longint'(grid_period);
    endfunction

    // Budgets written to the shadow set take effect at the apply cycle
    function void set_budget(int unsigned domain, int unsigned value, longint signed at);
      budget_next[domain] = value;
      budget_switch = at;
    endfunction

    local function void count_budget(domain_t domain, bank_idx_t bank, logic [ROW_W-1:0] row);
      longint signed index;
      longint signed offset;
      pending_key_t  key;
      bit            exempt;
      if (grid_start < 0 || now < grid_start) return;
      offset = (now - grid_start) % longint'(grid_period);
      index  = (now - grid_start) / longint'(grid_period);
      if (index != interval_index) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          for (int b = 0; b < NUM_BANKS; b++) interval_acts[d][b] = 0;
          stream_seen[d] = stream_open[d];
        end
        interval_index = index;
      end
      if (budget_switch >= 0 && now >= budget_switch - BOUNDARY_SLACK) begin
        if (now <= budget_switch + BOUNDARY_SLACK) return;
        for (int d = 0; d < NUM_DOMAINS; d++) budget[d] = budget_next[d];
        budget_switch = -1;
      end
      if (offset < BOUNDARY_SLACK || offset > longint'(grid_period) - BOUNDARY_SLACK) return;
      interval_acts[domain][bank]++;
      if (budget[domain] == 0) return;
      if (interval_acts[domain][bank] == budget[domain]) budget_hits++;

      if (interval_acts[domain][bank] <= budget[domain] + (stream_seen[domain] ? 1 : 0)) return;

      // An ACT for an entry of a long burst is exempt from the budget until
      // the burst's last W beat, and still counts for the pair
      key = {domain, bank, row};
      exempt = stream_pending.exists(key) && stream_pending[key] != 0 &&
          (stream_open[domain] || now <= stream_wlast[domain] + STREAM_EXEMPT_SLACK);
      if (exempt) stream_acts++;
      else
        error($sformatf("domain %0d has %0d ACTs to bank %0d in interval %0d, budget %0d",
                        domain, interval_acts[domain][bank], bank, index, budget[domain]));
    endfunction

    // -------------------------------------------------------------------------
    // Response mode
    // -------------------------------------------------------------------------
    // The mode changes at an interval boundary b and is live at hz_prac from
    // x = b + 1. A test names x with set_mode. A test that only writes
    // periodic does so a few cycles after the boundary, so the model takes
    // the nearest boundary and treats the cycles already passed as in the
    // past.
    function void set_mode(bit value, longint signed live);
      periodic = value;
      if (value == mode_target()) return;
      mode_pending       = 1;
      mode_pending_value = value;
      mode_pending_at    = live;
    endfunction

    local function bit mode_target();
      return mode_pending ? mode_pending_value : mode_live;
    endfunction

    // Mode live at hz_prac in cycle at, a change not yet reached included
    function bit mode_at(longint signed at);
      if (mode_pending && at >= mode_pending_at) return mode_pending_value;
      return (at >= mode_from) ? mode_live : mode_before;
    endfunction

    local function void follow_mode();
      longint signed k;
      if (periodic == mode_target()) return;
      mode_pending       = 1;
      mode_pending_value = periodic;
      mode_pending_at    = now;
      if (grid_start < 0 || now <= grid_start) return;
      k = (now - grid_start + longint'(grid_period) / 2) / longint'(grid_period);
      if (k >= 1) mode_pending_at = grid_start + k * longint'(grid_period) + 1;
    endfunction

    // The new mode takes effect in cycle x. A periodic hold in force in x
    // becomes a demand episode in x + 1. An episode that the model started
    // in x or later under the old mode takes the new one.
    local function void take_mode();
      longint signed x;
      tb_episode     hold;
      x            = mode_pending_at;
      mode_before  = mode_live;
      mode_live    = mode_pending_value;
      mode_from    = x;
      mode_pending = 0;

      foreach (episodes[i]) begin
        if (episodes[i].start >= x && episodes[i].periodic != mode_live)
          retype(episodes[i], episodes[i].start);
      end
      if (mode_live) return;

      hold = null;
      if (episode_cur != null && episode_cur.periodic && episode_cur.start <= x) begin
        hold = episode_cur;
      end else if (episode_cur == null && episodes.size() != 0) begin
        tb_episode last;
        last = episodes[episodes.size() - 1];
        if (last.periodic && last.start <= x && last.finish > x) begin
          hold            = last;
          hold.open       = 1;
          hold.finish     = -1;
          hold.stall_last = -1;
          episode_cur     = hold;
        end
      end else if (episode_cur != null && episodes.size() > 1) begin
        tb_episode last;
        last = episodes[episodes.size() - 2];
        if (last.periodic && last.start <= x && last.finish > x) begin
          error($sformatf(
                "periodic hold of cycle %0d in force at the switch to demand mode in %0d, and the model placed its end and the episode of cycle %0d after the switch",
                last.start, x, episode_cur.start));
        end
      end
      if (hold == null) return;
      hold.converted = x + 1;
      retype(hold, x + 1);
    endfunction

    // Turns an episode into the kind of the mode live at its start, or a hold
    // into a demand episode from cycle from. RFMabs already counted from that
    // cycle on move to the new class.
    local function void retype(tb_episode e, longint signed from);
      longint signed drain;
      e.periodic = !e.periodic;
      if (e.periodic) begin
        e.requested   = 0;
        e.demand_from = -1;
      end else begin
        e.requested   = NUM_RANKS * rfm_count;
        e.demand_from = from;
        if (e.follow) drain = e.start + 1;
        else drain = (stop_bound >= 2) ? e.start - 1 + stop_bound : e.start + 1;
        if (e.converted >= 0 && drain < e.converted + 1) drain = e.converted + 1;
        e.drain = drain;
      end
      e.seen     = 0;
      e.rfms     = 0;
      e.last_rfm = -1;
      for (int r = 0; r < NUM_RANKS; r++) begin
        e.rank_seen[r]  = 0;
        e.rank_first[r] = -1;
      end
      foreach (rfm_log_cycle[i]) begin
        if (rfm_log_cycle[i] < from || rfm_log_cycle[i] >= now) continue;
        if (e.periodic && rfm_log_episode[i] == e) begin
          cnt_rfm[e.charged].remove(rfm_log_cycle[i]);
          cnt_prd_rfm.add(now, rfm_log_cycle[i]);
          rfm_log_episode[i] = null;
        end
        if (!e.periodic && rfm_log_episode[i] == null) begin
          cnt_prd_rfm.remove(rfm_log_cycle[i]);
          cnt_rfm[e.charged].add(now, rfm_log_cycle[i]);
          rfm_log_episode[i] = e;
          demand_rfm(e, rfm_log_rank[i], rfm_log_cycle[i]);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // ALERT episodes
    // -------------------------------------------------------------------------
    // Called every cycle out of reset with the ALERT_n of the cycle, before the
    // commands of the cycle. A start, an end check and a hold end are decided
    // here from ALERT_n up to three cycles back and the commands up to the
    // cycle before. The end check of a demand episode is only known two cycles
    // after it, so its end and any episode that follows are placed in the past.
    function void on_alert(bit alert_n);
      // Kept for the longest settle time a hold end looks back over
      alert_low[now] = !alert_n;
      if (alert_low.exists(now - 300)) alert_low.delete(now - 300);
      heavy_at[now - 1] = heavy.charged();
      if (heavy_at.exists(now - 40)) heavy_at.delete(now - 40);

      follow_mode();
      if (episode_cur != null && !episode_cur.periodic) demand_end_check();
      if (episode_cur != null && episode_cur.periodic) hold_end_check();
      if (mode_pending && now >= mode_pending_at) take_mode();
      if (episode_cur == null && low_in(now - 3)) start_episode(now, null);
    endfunction

    local function bit low_in(longint signed at);
      return alert_low.exists(at) && alert_low[at];
    endfunction

    local function int unsigned tail_cycles();
      return rfm_cycles + abo_settle + 1;
    endfunction

    // End check e: every requested RFMab on the bus by e - S - N - 1 and no
    // other RFMab from e - S - N to e + 2
    local function void demand_end_check();
      tb_episode     e;
      longint signed check;
      e = episode_cur;
      if (e.converted >= 0) check_switch_bound(e);
      for (int r = 0; r < NUM_RANKS; r++) if (e.rank_seen[r] < e.requested / NUM_RANKS) return;
      check = e.last_rfm + tail_cycles();
      if (check < e.drain + 1) check = e.drain + 1;
      if (now < check + 3) return;
      e.stall_last = check;
      e.finish     = check + 1;
      e.open       = 0;
      episode_cur  = null;
      if (low_in(check - 2)) begin
        start_episode(check + 1, e);
        return;
      end
      for (longint signed c = check + 2; c <= now; c++) begin
        if (low_in(c - 3)) begin
          start_episode(c, null);
          return;
        end
      end
    endfunction

    // A periodic hold ends in g + 3 + S, g being the first cycle of the last
    // run of cycles with ALERT_n high. A hold still in force when demand mode
    // takes effect is left to take_mode.
    local function void hold_end_check();
      tb_episode e;
      e = episode_cur;
      if (mode_pending && !mode_pending_value && now > mode_pending_at) return;
      for (longint signed c = now - 3 - abo_settle; c <= now - 3; c++) begin
        if (!alert_low.exists(c) || alert_low[c]) return;
      end
      e.stall_last = now - 1;
      if (e.stall_last < e.stall_first) e.stall_last = e.stall_first - 1;
      e.finish = now;
      e.open = 0;
      episode_cur = null;
    endfunction

    local function void start_episode(longint signed at, tb_episode previous);
      tb_episode e;
      int        newest;
      e           = new();
      e.start     = at;
      e.follow    = (previous != null);
      e.fall      = e.follow ? -1 : at - 3;
      e.previous  = previous;
      e.periodic  = mode_at(at);
      e.open      = 1;
      e.seen      = 0;
      e.rfms      = 0;
      e.last_rfm  = -1;
      e.stall_last = -1;
      e.finish    = -1;
      e.converted = -1;
      e.demand_from = e.periodic ? -1 : at;
      for (int r = 0; r < NUM_RANKS; r++) begin
        e.rank_seen[r]  = 0;
        e.rank_first[r] = -1;
        e.rank_late[r]  = 0;
      end
      e.requested = e.periodic ? 0 : NUM_RANKS * rfm_count;
      if (e.follow) begin
        e.drain       = at + 1;
        e.stall_first = at;
      end else begin
        e.drain       = (stop_bound >= 2) ? at - 1 + stop_bound : at + 1;
        e.stall_first = at + stop_bound;
      end

      // Window: the eight newest ACTs up to at - 1
      e.window = '0;
      newest   = -1;
      e.detail = "ACTs of the window (cycle:domain:bank):";
      for (int i = act_hist_cycle.size() - 1, n = 0; i >= 0 && n < 8; i--) begin
        if (act_hist_cycle[i] > at - 1) continue;
        e.window[act_hist_dom[i]] = 1'b1;
        if (newest < 0) newest = act_hist_dom[i];
        e.detail = {e.detail, $sformatf(" %0d:%0d:%0d", act_hist_cycle[i], act_hist_dom[i],
                                        act_hist_bank[i])};
        n++;
      end

      // Charged domain from the tables after the commands up to at - 4
      if (e.follow) begin
        e.charged = previous.charged;
      end else begin
        e.charged = heavy_at.exists(at - 4) ? heavy_at[at - 4] : -1;
        if (e.charged < 0) e.charged = (newest >= 0) ? newest : 0;
      end

      cnt_episode.add(now, at);
      for (int d = 0; d < NUM_DOMAINS; d++) if (e.window[d]) cnt_alert[d].add(now, at);
      episodes.push_back(e);
      episode_cur = e;
    endfunction

    local function void on_rfm(logic [RANK_W-1:0] rank);
      tb_episode e;
      heavy.rfm(rank);
      e = episode_cur;
      if (e != null && (e.periodic || now < e.demand_from)) e = null;
      rfm_log_cycle.push_back(now);
      rfm_log_episode.push_back(e);
      rfm_log_rank.push_back(int'(rank));
      while (rfm_log_cycle.size() > 16) begin
        void'(rfm_log_cycle.pop_front());
        void'(rfm_log_episode.pop_front());
        void'(rfm_log_rank.pop_front());
      end
      if (e != null) begin
        demand_rfm(e, int'(rank), now);
        cnt_rfm[e.charged].add(now, now);
        return;
      end
      cnt_prd_rfm.add(now, now);
    endfunction

    local function void demand_rfm(tb_episode e, int rank, longint signed at);
      if (e.seen < e.requested) e.seen++;
      if (e.rank_seen[rank] < e.requested / NUM_RANKS) e.rank_seen[rank]++;
      if (e.rank_first[rank] < 0) e.rank_first[rank] = at;
      e.rfms++;
      e.last_rfm = at;
    endfunction

    // First RFMab of each rank after a hold became a demand episode, by the
    // per-rank bound counted from the first request in a = x + 1. A REFab
    // still in its tRFC1 at a, or a scheduled RFMab still in its tRFM at x,
    // moves the bound to one cycle after that window. Stop bounds above 34
    // are exempt.
    local function void check_switch_bound(tb_episode e);
      longint signed a;
      if (stop_bound > 34) return;
      a = e.converted;
      for (int r = 0; r < NUM_RANKS; r++) begin
        longint signed bound;
        longint signed seen;
        if (e.rank_late[r]) continue;
        bound = a + 60;
        foreach (refab_cycle[r][i]) begin
          longint signed t;
          t = refab_cycle[r][i];
          if (t >= 0 && t <= a + 2 && t + rfc_cycles > a && t + rfc_cycles + 1 > bound)
            bound = t + rfc_cycles + 1;
        end
        foreach (rfm_log_cycle[i]) begin
          longint signed t;
          t = rfm_log_cycle[i];
          if (rfm_log_rank[i] == r && t <= a - 1 && t + rfm_cycles > a - 1 &&
              t + rfm_cycles + 1 > bound)
            bound = t + rfm_cycles + 1;
        end
        seen = e.rank_first[r];
        if (seen >= 0 && seen <= bound) continue;
        if (seen < 0 && now <= bound) continue;
        e.rank_late[r] = 1;
        error($sformatf(
              "rank %0d: first RFMab of the hold turned demand episode in %0d expected by %0d, seen %0d",
              r, a, bound, seen));
      end
    endfunction

    // Activations stopped in cycle y keep every ACT off the bus in y + 3,
    // because the stop acts on stage 1 of the scheduler
    local function void check_act_stop(bank_idx_t bank);
      for (int i = episodes.size() - 1, n = 0; i >= 0 && n < 4; i--, n++) begin
        tb_episode e;
        e = episodes[i];
        if (now - 3 < e.stall_first) continue;
        if (!e.open && now - 3 > e.stall_last) continue;
        error($sformatf(
              "ACT to bank %0d while activations are stopped in cycle %0d by the %s of cycle %0d",
              bank, now - 3, e.periodic ? "periodic hold" : "episode", e.start));
        return;
      end
    endfunction

    // Stall cycles y of one domain with y + 1 in (cleared, at - 1]
    function longint unsigned stall_value(int domain, longint signed at);
      longint unsigned total;
      total = 0;
      foreach (episodes[i]) begin
        tb_episode     e;
        longint signed first;
        longint signed last;
        e = episodes[i];
        if (e.charged != domain) continue;
        first = e.stall_first;
        if (first < cleared_at[domain][2]) first = cleared_at[domain][2];
        last = (e.open || e.stall_last > at - 2) ? at - 2 : e.stall_last;
        if (last >= first) total += last - first + 1;
      end
      return total;
    endfunction

    function void dump_episodes();
      foreach (episodes[i]) begin
        tb_episode e;
        e = episodes[i];
        $display(
            "[model] episode %0d: %s start %0d (ALERT_n fell %0d), window %b, charged %0d, %0d RFMs, last %0d, stall %0d..%0d",
            i, e.periodic ? "periodic hold" : (e.converted >= 0 ? "hold turned demand" :
            (e.follow ? "follow-on" : "demand")), e.start, e.fall, e.window, e.charged, e.rfms,
            e.last_rfm, e.stall_first, e.stall_last);
        if (e.converted >= 0) begin
          $display("[model]   demand episode from cycle %0d, first RFMab per rank %p", e.converted,
                   e.rank_first);
        end
        $display("[model]   %s", e.detail);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Controller reset
    // -------------------------------------------------------------------------
    // Every queued write may or may not have reached DRAM, so each written
    // block collapses to one version that keeps only the bytes on which all
    // of its versions agree.
    function void on_reset();
      clear_controller_state();
      for (int i = 0; i < NUM_IDS; i++) begin
        rd_chain[i].delete();
        b_chain[i].delete();
      end
      w_wait.delete();
      b_order.delete();
      early_data.delete();
      early_strb.delete();
      early_last.delete();
      foreach (mem[block]) begin
        tb_block_hist h;
        strb_t agree;
        h = mem[block];
        if (h.latest() == 0) continue;
        agree = h.known[0];
        for (int v = 1; v <= h.latest(); v++) begin
          agree &= h.known[v];
          for (int i = 0; i < AXI_STRB_W; i++) begin
            if (h.data[v][i*8+:8] != h.data[0][i*8+:8]) agree[i] = 1'b0;
          end
        end
        h.data.push_back(h.data[h.latest()]);
        h.known.push_back(agree);
        h.committed = h.latest();
      end
    endfunction
  endclass

endpackage
