// =============================================================================
// tb_monitor.sv : command bus, ALERT and reset observers
// =============================================================================

package tb_monitor_pkg;

  import hz_pkg::*;
  import tb_pkg::*;

  class tb_monitor;
    longint signed   now;
    bit              in_reset;
    int unsigned     errors;
    string           messages          [        $];

    // Bank state seen on the command bus
    bit              open              [NUM_BANKS];
    int unsigned     open_count;
    bit              want_prea         [NUM_RANKS];
    longint signed   release_cycle;
    longint signed   first_prea        [NUM_RANKS];
    longint signed   first_ar;
    longint signed   first_aw;
    longint signed   first_apb;

    // Maintenance
    longint unsigned ref_count         [NUM_RANKS];
    longint unsigned rfm_count         [NUM_RANKS];
    longint unsigned prea_count        [NUM_RANKS];
    longint signed   last_ref_cycle;
    longint unsigned cmd_count;

    // ALERT to first RFM
    timing_cfg_t     alert_timing;
    int              alert_stop_bound;
    bit              alert_same_bank;
    bit              alert_prev;
    bit              alert_wait;
    longint signed   alert_fall;
    longint signed   alert_first;
    bit              alert_bounded;
    int unsigned     alert_unbounded;
    int unsigned     episodes;
    longint signed   max_alert_latency;
    longint signed   last_refab        [NUM_RANKS];
    longint signed   last_refsb        [NUM_RANKS];
    longint signed   last_rfm          [NUM_RANKS];
    bit              forced_ref        [NUM_RANKS];

    // Maintenance close behind scheduler commands to its banks
    longint signed   last_act          [NUM_BANKS];
    longint signed   last_wr           [NUM_BANKS];
    longint signed   last_rd           [NUM_BANKS];
    longint unsigned close_after_act;
    longint unsigned close_after_wr;
    longint unsigned close_after_rd;
    int unsigned     close_act_cycles;
    int unsigned     close_wr_cycles;
    int unsigned     close_rd_cycles;

    // Rank switches between column commands: index {earlier is write, later is write}
    longint signed   last_col_cycle;
    int unsigned     last_col_rank;
    bit              last_col_write;
    longint unsigned rank_switches     [4];
    longint signed   min_switch_gap    [4];

    // Throughput capture
    bit              capture;
    longint signed   col_cycles        [        $];
    longint signed   r_cycles          [        $];

    function new();
      errors = 0;
      now = 0;
      in_reset = 0;
      capture = 0;
      cmd_count = 0;
      episodes = 0;
      max_alert_latency = -1;
      alert_prev = 1;
      alert_wait = 0;
      alert_fall = 0;
      alert_first = 0;
      alert_bounded = 1;
      alert_unbounded = 0;
      set_alert_bound(TIMING_RESET, tb_dram_pkg::DEFAULT_STOP_BOUND, 0);
      last_ref_cycle = -1;
      release_cycle = 0;
      first_ar = -1;
      first_aw = -1;
      first_apb = -1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        last_act[b] = -1000;
        last_wr[b]  = -1000;
        last_rd[b]  = -1000;
      end
      close_after_act = 0;
      close_after_wr = 0;
      close_after_rd = 0;
      close_act_cycles = 14;
      close_wr_cycles = 20;
      close_rd_cycles = 6;
      last_col_cycle = -1000;
      last_col_rank = 0;
      last_col_write = 0;
      for (int i = 0; i < 4; i++) begin
        rank_switches[i]  = 0;
        min_switch_gap[i] = 1000;
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        ref_count[r]  = 0;
        rfm_count[r]  = 0;
        prea_count[r] = 0;
        want_prea[r]  = 0;
        first_prea[r] = -1;
        last_refab[r] = -1;
        last_refsb[r] = -1;
        last_rfm[r]   = -1;
        forced_ref[r] = 0;
      end
      clear_banks();
    endfunction

    // Settings of the first-RFM bound, taken at each fall
    function void set_alert_bound(timing_cfg_t t, int stop_bound, bit same_bank);
      alert_timing     = t;
      alert_stop_bound = stop_bound;
      alert_same_bank  = same_bank;
    endfunction

    function void error(string text);
      errors++;
      if (messages.size() < 16) messages.push_back($sformatf("cycle %0d: %s", now, text));
      if (errors <= 16) $display("[monitor] cycle %0d: %s", now, text);
    endfunction

    local function void clear_banks();
      for (int b = 0; b < NUM_BANKS; b++) open[b] = 0;
      open_count = 0;
    endfunction

    local function void close_bank(int unsigned bank);
      if (open[bank]) open_count--;
      open[bank] = 0;
    endfunction

    // Reset edges, as sampled at a rising clock edge
    function void reset_sample(bit rst_n);
      if (!rst_n && !in_reset) begin
        in_reset   = 1;
        alert_wait = 0;
      end else if (rst_n && in_reset) begin
        in_reset = 0;
        release_cycle = now;
        first_ar = -1;
        first_aw = -1;
        first_apb = -1;
        for (int r = 0; r < NUM_RANKS; r++) begin
          want_prea[r]  = 1;
          first_prea[r] = -1;
        end
      end
    endfunction

    function void command(int slot, cmd_e cmd, int unsigned rank, int unsigned bg, int unsigned ba);
      int unsigned bank;
      bank = (rank << 5) | (bg << 2) | ba;
      cmd_count++;

      if (want_prea[rank]) begin
        if (cmd != CMD_PREA) begin
          error($sformatf(
                "first command to rank %0d after reset: expected PREA, seen %s", rank, cmd.name()));
        end else begin
          first_prea[rank] = now;
        end
        want_prea[rank] = 0;
      end

      if (cmd == CMD_PREA || cmd == CMD_PRESB || cmd == CMD_RFMAB || cmd == CMD_REFAB ||
          cmd == CMD_REFSB) begin
        maint_gaps(cmd, rank, ba);
      end
      if (is_col_cmd(cmd)) column_switch(cmd, rank);
      case (cmd)
        CMD_ACT: last_act[bank] = now;
        CMD_RD, CMD_RDA: last_rd[bank] = now;
        CMD_WR, CMD_WRA: last_wr[bank] = now;
        default: ;
      endcase

      if (slot == 0 && !is_col_cmd(cmd)) error($sformatf("%s in slot 0", cmd.name()));
      if (slot == 1 && is_col_cmd(cmd)) error($sformatf("%s in slot 1", cmd.name()));

      case (cmd)
        CMD_ACT: begin
          if (!open[bank]) open_count++;
          open[bank] = 1;
        end
        CMD_PRE, CMD_RDA, CMD_WRA: close_bank(bank);
        CMD_PREA: begin
          for (int b = 0; b < BANKS_PER_RANK; b++) close_bank((rank << 5) | b);
          prea_count[rank]++;
        end
        CMD_PRESB: begin
          for (int g = 0; g < NUM_BG; g++) close_bank((rank << 5) | (g << 2) | ba);
        end
        CMD_REFAB, CMD_REFSB: begin
          ref_count[rank]++;
          last_ref_cycle = now;
          if (alert_wait && after_start()) forced_ref[rank] = 1;
          if (cmd == CMD_REFAB) last_refab[rank] = now;
          else last_refsb[rank] = now;
        end
        CMD_RFMAB: begin
          rfm_count[rank]++;
          if (alert_wait && after_start()) begin
            longint signed latency;
            longint signed limit;
            bit            checked;
            latency = now - alert_fall;
            limit   = alert_deadline(checked);
            if (latency > max_alert_latency) max_alert_latency = latency;
            if (alert_bounded && checked && now > limit) begin
              error($sformatf(
                    "first RFM %0d cycles after ALERT_n fell in cycle %0d: expected by cycle %0d",
                    latency,
                    alert_fall,
                    limit
                    ));
            end
            alert_wait = 0;
          end
          last_rfm[rank] = now;
        end
        default: ;
      endcase
      if (capture && is_read_cmd(cmd)) col_cycles.push_back(now);
    endfunction

    // An RFMab or refresh on the bus by a + 2 was decided before the episode
    local function bit after_start();
      return now > alert_fall + tb_dram_pkg::ALERT_DETECT + 2;
    endfunction

    // First RFM on the subchannel (Refresh, RFM and ALERT Back-Off, section 3.2)
    local function longint signed alert_deadline(output bit checked);
      longint signed start;
      longint        free_limit[NUM_RANKS];
      bit            in_refresh[NUM_RANKS];
      bit            in_rfm    [NUM_RANKS];
      int            rfm_cycles;
      rfm_cycles = tb_dram_pkg::nck_cycles(int'(alert_timing.t_rfm));
      start      = alert_fall + tb_dram_pkg::ALERT_DETECT;
      for (int r = 0; r < NUM_RANKS; r++) begin
        in_rfm[r] = last_rfm[r] >= 0 && last_rfm[r] <= start + 2 &&
            last_rfm[r] + rfm_cycles > start;
        free_limit[r] = alert_first;
        if (in_rfm[r] && last_rfm[r] + rfm_cycles + tb_dram_pkg::RFM_EXEMPT > alert_first) begin
          free_limit[r] = last_rfm[r] + rfm_cycles + tb_dram_pkg::RFM_EXEMPT;
        end
        in_refresh[r] = forced_ref[r] ||
            (last_refab[r] >= 0 && last_refab[r] <= start + 2 &&
             last_refab[r] + tb_dram_pkg::nck_cycles(int'(alert_timing.t_rfc1)) > start) ||
            (last_refsb[r] >= 0 && last_refsb[r] <= start + 2 &&
             last_refsb[r] + tb_dram_pkg::nck_cycles(int'(alert_timing.t_rfcsb)) > start);
      end
      return tb_dram_pkg::alert_subchannel_limit(alert_first, free_limit, in_refresh, in_rfm,
                                                 checked);
    endfunction

    // Tally a maintenance command that follows an ACT, WR or RD to one of its
    // banks within a few cycles of the closest legal spacing
    local function void maint_gaps(cmd_e cmd, int unsigned rank, int unsigned ba);
      longint signed act_gap;
      longint signed wr_gap;
      longint signed rd_gap;
      act_gap = 1000;
      wr_gap  = 1000;
      rd_gap  = 1000;
      for (int b = 0; b < BANKS_PER_RANK; b++) begin
        int unsigned bank;
        bank = (rank << 5) | b;
        if ((cmd == CMD_PRESB || cmd == CMD_REFSB) && (b % BANKS_PER_BG) != ba) continue;
        if (now - last_act[bank] < act_gap) act_gap = now - last_act[bank];
        if (now - last_wr[bank] < wr_gap) wr_gap = now - last_wr[bank];
        if (now - last_rd[bank] < rd_gap) rd_gap = now - last_rd[bank];
      end
      if (act_gap <= close_act_cycles) close_after_act++;
      if (wr_gap <= close_wr_cycles) close_after_wr++;
      if (rd_gap <= close_rd_cycles) close_after_rd++;
    endfunction

    local function void column_switch(cmd_e cmd, int unsigned rank);
      int unsigned kind;
      kind = {last_col_write, is_write_cmd(cmd)};
      if (rank != last_col_rank && now - last_col_cycle < 8) begin
        rank_switches[kind]++;
        if (now - last_col_cycle < min_switch_gap[kind]) min_switch_gap[kind] = now - last_col_cycle;
      end
      last_col_cycle = now;
      last_col_rank  = rank;
      last_col_write = is_write_cmd(cmd);
    endfunction

    function void alert_sample(bit alert_n);
      if (!in_reset && alert_prev && !alert_n && !alert_wait) begin
        alert_wait    = 1;
        alert_fall    = now;
        alert_first   = now + tb_dram_pkg::alert_total(alert_timing, alert_stop_bound,
                                                       alert_same_bank);
        alert_bounded = tb_dram_pkg::alert_bound_holds(alert_timing);
        if (!alert_bounded) alert_unbounded++;
        for (int r = 0; r < NUM_RANKS; r++) forced_ref[r] = 0;
        episodes++;
      end
      alert_prev = alert_n;
    endfunction

    // First transfers after a reset, for the first-cycle checks
    function void transfers(bit ar, bit aw, bit apb);
      if (ar && first_ar < 0) first_ar = now;
      if (aw && first_aw < 0) first_aw = now;
      if (apb && first_apb < 0) first_apb = now;
    endfunction

    function void r_beat();
      if (capture) r_cycles.push_back(now);
    endfunction
  endclass

endpackage
